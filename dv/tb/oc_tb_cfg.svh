// =============================================================================
// oc_tb_cfg.svh : test knobs and their plusargs
// =============================================================================

class oc_tb_cfg;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int unsigned terminals;
  int unsigned tick_cycles      = 40;
  int unsigned superframes      = 4;
  int unsigned lead             = 4;
  int unsigned min_lead         = 2;
  sf_t         first_sf         = 24'h000100;

  // Backpressure in percent ready, stalls per million cycles and their length
  int unsigned plan_ready       = 70;
  int unsigned list_ready       = 60;
  int unsigned stall_ppm        = 100;
  int unsigned stall_max        = 3000;
  int unsigned ingest_gap       = 30;
  int unsigned axi_delay        = 2;

  // Stimulus in the quiet window of every superframe
  int unsigned window_last_unit = 300;
  int unsigned max_commands     = 12;
  int unsigned max_messages     = 60;
  int unsigned commit_percent   = 15;

  function new(int unsigned terminals);
    this.terminals = terminals;
  endfunction

  // ---------------------------------------------------------------------------
  // Plusargs override the test's defaults
  // ---------------------------------------------------------------------------
  function void load_plusargs();
    int unsigned value;
    if ($value$plusargs("TICK=%d", value)) tick_cycles = value;
    if ($value$plusargs("SF=%d", value)) superframes = value;
    if ($value$plusargs("LEAD=%d", value)) lead = value;
    if ($value$plusargs("MIN_LEAD=%d", value)) min_lead = value;
    if ($value$plusargs("FIRST_SF=%h", value)) first_sf = sf_t'(value);
    if ($value$plusargs("PLAN_READY=%d", value)) plan_ready = value;
    if ($value$plusargs("LIST_READY=%d", value)) list_ready = value;
    if ($value$plusargs("STALL_PPM=%d", value)) stall_ppm = value;
    if ($value$plusargs("STALL_MAX=%d", value)) stall_max = value;
    if ($value$plusargs("INGEST_GAP=%d", value)) ingest_gap = value;
    if ($value$plusargs("AXI_DELAY=%d", value)) axi_delay = value;
    if ($value$plusargs("COMMANDS=%d", value)) max_commands = value;
    if ($value$plusargs("MESSAGES=%d", value)) max_messages = value;
  endfunction

  function string describe();
    return $sformatf(
        "terminals %0d tick %0d sf %0d lead %0d ready %0d/%0d stall %0dppm<=%0d gap %0d",
        terminals,
        tick_cycles,
        superframes,
        lead,
        plan_ready,
        list_ready,
        stall_ppm,
        stall_max,
        ingest_gap
    );
  endfunction

endclass
