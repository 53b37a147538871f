// =============================================================================
// oc_ingest_driver.svh : ingest stream source with random gaps
// =============================================================================

class oc_ingest_driver;

  virtual oc_ingest_tb_if vif;
  int unsigned            gap_percent = 30;
  int unsigned            sent;

  function new(virtual oc_ingest_tb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
  endfunction

  static function logic [IngestW-1:0] message(msg_type_e kind, int unsigned tid,
                                              logic [31:0] value);
    ingest_msg_t msg;
    msg          = '0;
    msg.msg_type = kind;
    msg.tid      = tid_t'(tid);
    msg.value    = value;
    return msg;
  endfunction

  // Valid is dropped after every transfer. A send in the same time step
  // overrides the drop, so messages still go back to back unless a gap is
  // drawn, and a caller that waits after its last send repeats nothing.
  task send(input logic [IngestW-1:0] data, output bit aborted);
    if (chance(gap_percent)) begin
      stop();
      repeat (urand_range(1, 4)) @(posedge vif.clk);
    end
    vif.tdata  <= data;
    vif.tvalid <= 1'b1;
    do @(posedge vif.clk); while (vif.rst_n && !vif.tready);
    aborted = !vif.rst_n;
    vif.tvalid <= 1'b0;
    if (!aborted) sent++;
  endtask

  function void stop();
    vif.tvalid <= 1'b0;
    vif.tdata  <= {$urandom, $urandom};
  endfunction

endclass
