// =============================================================================
// oc_fifo.sv : first-word fall-through flop FIFO
// =============================================================================

module oc_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          Width-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          Width-1:0] out_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  logic [Width-1:0] storage   [Depth];
  logic [ PtrW-1:0] write_ptr;
  logic [ PtrW-1:0] read_ptr;
  logic             push;
  logic             pop;

  assign in_ready  = (count != Full);
  assign out_valid = (count != '0);
  assign out_data  = storage[read_ptr];

  assign push      = in_valid & in_ready;
  assign pop       = out_valid & out_ready;

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LastPtr) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LastPtr) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

endmodule
