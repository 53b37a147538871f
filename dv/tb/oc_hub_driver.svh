// =============================================================================
// oc_hub_driver.svh : hub tick and superframe sync source
// =============================================================================

class oc_hub_driver;

  virtual oc_hub_tb_if vif;
  int unsigned         tick_cycles         = 40;
  bit                  running;
  sf_t                 current_sf;
  int unsigned         unit;
  int unsigned         countdown;
  bit                  first;
  longint unsigned     ticks;
  event                superframe_started;

  // One sync number is corrupted when this is set
  bit                  corrupt_next_sync;

  // A sync without a tick, carrying the next superframe's number, is sent
  // in the middle of the current superframe when this is set
  bit                  stray_sync;

  // Hub time moves by this many superframes at the next boundary
  int                  jump_next_sync;

  function new(virtual oc_hub_tb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.tick   = 1'b0;
    vif.sync   = 1'b0;
    vif.number = '0;
  endfunction

  // The first tick carries the sync of superframe first_sf
  function void start(sf_t first_sf, int unsigned tick_cycles);
    this.tick_cycles = tick_cycles;
    current_sf       = first_sf;
    unit             = 0;
    countdown        = 0;
    first            = 1'b1;
    running          = 1'b1;
  endfunction

  function void stop();
    running = 1'b0;
  endfunction

  // Cycles until the tick that starts the next superframe
  function longint unsigned cycles_to_boundary();
    return longint'(NumUnits - 1 - unit) * tick_cycles + countdown;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      vif.tick   <= 1'b0;
      vif.sync   <= 1'b0;
      vif.number <= sf_t'($urandom);
      if (!vif.rst_n) running = 1'b0;
      if (running) begin
        if (countdown == 0) begin
          countdown = tick_cycles - 1;
          ticks++;
          if (first) begin
            first = 1'b0;
          end else if (unit == NumUnits - 1) begin
            unit           = 0;
            current_sf     = current_sf + 1 + sf_t'(jump_next_sync);
            jump_next_sync = 0;
          end else begin
            unit++;
          end
          vif.tick <= 1'b1;
          if (unit == 0) begin
            vif.sync   <= 1'b1;
            vif.number <= corrupt_next_sync ? current_sf ^ 24'h400000 : current_sf;
            corrupt_next_sync = 1'b0;
            ->superframe_started;
          end
        end else begin
          countdown--;
          if (stray_sync && unit == NumUnits / 2 && countdown == tick_cycles / 2) begin
            vif.sync   <= 1'b1;
            vif.number <= current_sf + 1;
            stray_sync = 1'b0;
          end
        end
      end
    end
  endtask

endclass
