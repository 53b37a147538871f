// =============================================================================
// oc_demod_sinks.svh : burst and report sinks with backpressure
// =============================================================================

// -----------------------------------------------------------------------------
// Ready pattern with random and long stalls
// -----------------------------------------------------------------------------
class oc_demod_ready_source;
  int unsigned     ready_percent = 100;
  int unsigned     stall_ppm     = 0;
  int unsigned     stall_max     = 1000;
  int unsigned     stall_left;
  longint unsigned stalls;
  longint unsigned stalled_cycles;
  longint unsigned held_cycles;

  // Holds the stream until the test releases it
  bit              held;

  // Keeps ready high through reset, which AXI allows
  bit              high_in_reset;

  function bit next();
    if (held) begin
      held_cycles++;
      return 1'b0;
    end
    if (stall_left > 0) begin
      stall_left--;
      stalled_cycles++;
      return 1'b0;
    end
    if (stall_ppm > 0 && ($urandom % 1_000_000) < stall_ppm) begin
      stall_left = urand_range(stall_max / 4, stall_max);
      stalls++;
      return 1'b0;
    end
    return ready_percent >= 100 || chance(ready_percent);
  endfunction

  function bit stalling();
    return held || stall_left > 0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Burst output sink
// -----------------------------------------------------------------------------
class oc_demod_burst_sink;

  virtual oc_demod_burst_tb_if vif;
  oc_demod_ready_source        ready;

  function new(virtual oc_demod_burst_tb_if vif);
    this.vif = vif;
    ready    = new();
  endfunction

  function void idle();
    vif.tready = 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      vif.tready <= (vif.rst_n || ready.high_in_reset) && ready.next();
    end
  endtask

endclass

// -----------------------------------------------------------------------------
// Report sink
// -----------------------------------------------------------------------------
class oc_demod_report_sink;

  virtual oc_demod_report_tb_if vif;
  oc_demod_ready_source         ready;

  function new(virtual oc_demod_report_tb_if vif);
    this.vif = vif;
    ready    = new();
  endfunction

  function void idle();
    vif.tready = 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      vif.tready <= (vif.rst_n || ready.high_in_reset) && ready.next();
    end
  endtask

endclass
