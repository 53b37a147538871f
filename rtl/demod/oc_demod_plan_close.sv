// =============================================================================
// oc_demod_plan_close.sv : bank close sweep
// =============================================================================

// Closes one table bank at a time (spec 5.2). For each carrier with a list in
// the bank, in carrier order, it reads the slots from the carrier's first slot
// not looked up to its last, one a cycle, with each slot's looked-up mark, and
// every record whose mark is clear leaves as a side burst with status GAP.
// When the last read has returned the bank is freed and its MODCOD reference
// is given back. The sweep waits while a list is still being written into the
// bank or a lookup of it is in flight.
module oc_demod_plan_close
  import oc_demod_pkg::*;
#(
    parameter  int unsigned Banks  = ListSuperframes,
    localparam int unsigned BankW  = $clog2(Banks),
    localparam int unsigned EntryW = 1 + TidW + ModcodW
) (
    input logic clk,
    input logic rst_n,

    // Banks to close, and banks that may not be swept yet
    input logic [Banks-1:0] bank_closing,
    input logic [Banks-1:0] bank_blocked,

    // The bank under sweep and its state. The carrier state is that of
    // read_carrier, the next carrier to sweep.
    output logic [     BankW-1:0] sweep_bank,
    output logic [  CarrierW-1:0] read_carrier,
    input  logic [  Carriers-1:0] bank_present,
    input  logic [    ClassW-1:0] car_class,
    input  logic [TableAddrW-1:0] car_base,
    input  logic [     SlotW-1:0] car_next,
    input  logic [       SfW-1:0] bank_sf,
    input  logic [    EpochW-1:0] bank_epoch,
    input  logic                  bank_mc_valid,
    input  logic                  bank_mc,

    // Table and marks reads of the swept bank at a slot's address. In the
    // next cycle data_addr holds that address, and the slot's entry and
    // whether a lookup marked it are returned.
    output logic                  rd_req,
    output logic [TableAddrW-1:0] rd_addr,
    output logic [TableAddrW-1:0] data_addr,
    input  logic [    EntryW-1:0] rd_entry,
    input  logic                  rd_looked,

    // GAP bursts, to the side output
    output logic                out_valid,
    input  logic                out_ready,
    output logic [CarrierW-1:0] out_carrier,
    output burst_t              out_burst,

    // Bank freed
    output logic             free_valid,
    output logic [BankW-1:0] free_bank,
    output logic             free_mc_valid,
    output logic             free_mc
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned SideW = CarrierW + $bits(burst_t);

  typedef enum logic [2:0] {
    StIdle,
    StSnap,
    StFind,
    StLoad,
    StRead,
    StDrain
  } state_e;

  state_e                  state;
  logic [  CarrierW-1:0]   sweep_carrier;
  logic [  Carriers-1:0]   carrier_left;
  logic [  Carriers-1:0]   next_one_hot;
  logic [    ClassW-1:0]   load_class;
  logic [TableAddrW-1:0]   load_base;
  logic [     SlotW-1:0]   load_next;
  logic [    ClassW-1:0]   sw_class;
  logic [     SlotW-1:0]   sw_slot;
  logic [     SlotW-1:0]   sw_end;
  logic [TableAddrW-1:0]   sw_addr;

  // Read in flight, data in the next cycle
  logic                    d_valid;
  logic [  CarrierW-1:0]   d_carrier;
  logic [    ClassW-1:0]   d_class;
  logic [     SlotW-1:0]   d_slot;
  logic [TableAddrW-1:0]   d_addr;

  // ---------------------------------------------------------------------------
  // Bank and carrier choice
  // ---------------------------------------------------------------------------
  // The bank's carriers are taken once at the start, and the next one to
  // sweep is kept in registers, one-hot and as an index, so that its list
  // state is read in the cycle before it is needed.
  logic [Banks-1:0] startable;
  logic [BankW-1:0] start_bank;

  assign startable = bank_closing & ~bank_blocked;

  always_comb begin
    start_bank = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      if (startable[b]) begin
        start_bank = BankW'(b);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------
  // One close takes a cycle per swept slot, two per carrier with a list and a
  // few to start and end: at most 4,096 + 2 x 64 + 5 = 4,229 cycles while the
  // side output takes a burst a cycle.
  logic [QueueCountW-1:0] queue_count;
  logic                   queue_room;

  // A read is issued only if its entry finds room in the queue.
  assign queue_room   = (queue_count + QueueCountW'(d_valid)) < QueueCountW'(QueueDepth);
  assign rd_req       = (state == StRead) && queue_room;
  assign rd_addr      = sw_addr;
  assign free_valid   = (state == StDrain) && !d_valid;
  assign free_bank    = sweep_bank;
  assign free_mc_valid = bank_mc_valid;
  assign free_mc      = bank_mc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= StIdle;
      sweep_bank    <= '0;
      sweep_carrier <= '0;
      read_carrier  <= '0;
      carrier_left  <= '0;
      next_one_hot  <= '0;
      load_class    <= '0;
      load_base     <= '0;
      load_next     <= '0;
      sw_class      <= '0;
      sw_slot       <= '0;
      sw_end        <= '0;
      sw_addr       <= '0;
    end else begin
      case (state)
        StIdle: begin
          if (|startable) begin
            sweep_bank <= start_bank;
            state      <= StSnap;
          end
        end

        StSnap: begin
          carrier_left <= bank_present;
          next_one_hot <= lowest_carrier(bank_present);
          read_carrier <= carrier_index(lowest_carrier(bank_present));
          state        <= StFind;
        end

        StFind: begin
          if (carrier_left != '0) begin
            sweep_carrier <= read_carrier;
            carrier_left  <= carrier_left & ~next_one_hot;
            next_one_hot  <= lowest_carrier(carrier_left & ~next_one_hot);
            read_carrier  <= carrier_index(lowest_carrier(carrier_left & ~next_one_hot));
            load_class    <= car_class;
            load_base     <= car_base;
            load_next     <= car_next;
            state         <= StLoad;
          end else begin
            state <= StDrain;
          end
        end

        StLoad: begin
          sw_class <= load_class;
          sw_slot  <= load_next;
          sw_end   <= class_slots(load_class);
          sw_addr  <= load_base + TableAddrW'(load_next);
          state    <= (load_next < class_slots(load_class)) ? StRead : StFind;
        end

        StRead: begin
          if (rd_req) begin
            sw_slot <= sw_slot + 1'b1;
            sw_addr <= sw_addr + 1'b1;
            if (sw_slot + 1'b1 == sw_end) begin
              state <= StFind;
            end
          end
        end

        StDrain: begin
          if (!d_valid) begin
            state <= StIdle;
          end
        end

        default: state <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid   <= 1'b0;
      d_carrier <= '0;
      d_class   <= '0;
      d_slot    <= '0;
      d_addr    <= '0;
    end else begin
      d_valid <= rd_req;
      if (rd_req) begin
        d_carrier <= sweep_carrier;
        d_class   <= sw_class;
        d_slot    <= sw_slot;
        d_addr    <= sw_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GAP bursts
  // ---------------------------------------------------------------------------
  logic                 push;
  burst_t               push_burst;
  logic [SideW-1:0]     queue_out;

  // A record leaves unless its slot was looked up.
  assign data_addr  = d_addr;
  assign push       = d_valid && rd_entry[EntryW-1] && !rd_looked;
  assign push_burst = '{
          tid: rd_entry[EntryW-2-:TidW],
          sf: bank_sf,
          start: StartW'(d_slot << d_class),
          modcod: rd_entry[ModcodW-1:0],
          epoch: bank_epoch,
          class_id: d_class,
          bank: bank_mc,
          status: StatusGap
      };

  // in_ready is always high by the read credit.
  /* verilator lint_off PINCONNECTEMPTY */
  oc_fifo #(
      .Width(SideW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (),
      .in_data  ({d_carrier, push_burst}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (queue_out),
      .count    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {out_carrier, out_burst} = queue_out;

endmodule
