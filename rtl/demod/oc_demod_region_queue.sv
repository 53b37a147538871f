// =============================================================================
// oc_demod_region_queue.sv : class-priority UW region queue
// =============================================================================

module oc_demod_region_queue
  import oc_demod_pkg::*;
#(
    parameter  int unsigned NumCarriers = oc_demod_pkg::Carriers,
    localparam int unsigned Lists    = 2 ** ClassW,
    localparam int unsigned IndexW   = $clog2(NumCarriers)
) (
    input logic clk,
    input logic rst_n,

    // Regions whose last beat is stored
    input logic              push,
    input logic [IndexW-1:0] push_carrier,
    input logic [ClassW-1:0] push_class,

    // Region presented to the UW engine
    output logic              pop,
    output logic [IndexW-1:0] pop_carrier,
    output logic [ClassW-1:0] pop_class,
    output logic              out_valid,
    input  logic              out_ready
);

  // ---------------------------------------------------------------------------
  // Class lists
  // ---------------------------------------------------------------------------
  // One linked list per class through a next pointer per carrier. The
  // fastest class is served first, each list in push order. Every class
  // code has a list, so that no class read from the table can index past
  // the last one.
  logic [ Lists-1:0] list_any;
  logic [IndexW-1:0] list_head   [      Lists];
  logic [IndexW-1:0] list_tail   [      Lists];
  logic [IndexW-1:0] next_carrier[NumCarriers];
  logic              pop_any;

  always_comb begin
    pop_any   = 1'b0;
    pop_class = '0;
    for (int k = Lists - 1; k >= 0; k--) begin
      if (list_any[k]) begin
        pop_any   = 1'b1;
        pop_class = ClassW'(k);
      end
    end
  end

  assign pop         = pop_any && (!out_valid || out_ready);
  assign pop_carrier = list_head[pop_class];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_any <= '0;
    end else begin
      for (int k = 0; k < Lists; k++) begin
        logic push_here;
        logic pop_here;
        logic last;

        push_here = push && (push_class == ClassW'(k));
        pop_here  = pop && (pop_class == ClassW'(k));
        last      = (list_head[k] == list_tail[k]);

        if (push_here && (!list_any[k] || (pop_here && last))) begin
          list_any[k]  <= 1'b1;
          list_head[k] <= push_carrier;
          list_tail[k] <= push_carrier;
        end else begin
          if (push_here) begin
            list_tail[k] <= push_carrier;
          end
          if (pop_here) begin
            list_head[k] <= next_carrier[list_head[k]];
            if (last) begin
              list_any[k] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && list_any[push_class]) begin
      next_carrier[list_tail[push_class]] <= push_carrier;
    end
  end

  // ---------------------------------------------------------------------------
  // Presented region
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (pop) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

endmodule
