// =============================================================================
// oc_demod_axil_master.svh : AXI4-Lite master with random channel delays
// =============================================================================

class oc_demod_axil_master;

  virtual oc_demod_axil_tb_if vif;
  int unsigned                max_delay     = 2;
  int unsigned                ready_percent = 80;
  semaphore                   write_lock;
  semaphore                   read_lock;
  int unsigned                writes;
  int unsigned                reads;

  function new(virtual oc_demod_axil_tb_if vif);
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  function void idle();
    vif.awaddr  = '0;
    vif.awvalid = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.araddr  = '0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  // With at_once set the request goes out in the calling time step with no
  // delay, also on the edge that releases reset.
  task write(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] data,
             output logic [1:0] resp, output bit aborted, input bit at_once = 1'b0);
    bit address_aborted;
    bit data_aborted;

    write_lock.get(1);
    resp    = 2'b00;
    aborted = !vif.rst_n && !at_once;
    if (!aborted) begin
      fork
        send_address(addr, at_once, address_aborted);
        send_data(data, at_once, data_aborted);
      join
      aborted = address_aborted || data_aborted;
      if (!aborted) take_response(resp, aborted);
      writes++;
    end
    write_lock.put(1);
  endtask

  task send_address(input logic [AxiAddrW-1:0] addr, input bit at_once, output bit aborted);
    if (!at_once) repeat (urand_range(0, max_delay)) @(posedge vif.clk);
    vif.awaddr  <= addr;
    vif.awvalid <= 1'b1;
    do @(posedge vif.clk); while (vif.rst_n && !vif.awready);
    aborted = !vif.rst_n;
    vif.awvalid <= 1'b0;
  endtask

  task send_data(input logic [AxiDataW-1:0] data, input bit at_once, output bit aborted);
    if (!at_once) repeat (urand_range(0, max_delay)) @(posedge vif.clk);
    vif.wdata  <= data;
    vif.wstrb  <= 4'($urandom);
    vif.wvalid <= 1'b1;
    do @(posedge vif.clk); while (vif.rst_n && !vif.wready);
    aborted = !vif.rst_n;
    vif.wvalid <= 1'b0;
  endtask

  task take_response(output logic [1:0] resp, output bit aborted);
    forever begin
      vif.bready <= chance(ready_percent);
      @(posedge vif.clk);
      if (!vif.rst_n || (vif.bvalid && vif.bready)) break;
    end
    aborted = !vif.rst_n;
    resp    = vif.bresp;
    vif.bready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task read(input logic [AxiAddrW-1:0] addr, output logic [AxiDataW-1:0] data,
            output logic [1:0] resp, output bit aborted, input bit at_once = 1'b0);
    read_lock.get(1);
    data    = '0;
    resp    = 2'b00;
    aborted = !vif.rst_n && !at_once;
    if (!aborted) begin
      if (!at_once) repeat (urand_range(0, max_delay)) @(posedge vif.clk);
      vif.araddr  <= addr;
      vif.arvalid <= 1'b1;
      do @(posedge vif.clk); while (vif.rst_n && !vif.arready);
      vif.arvalid <= 1'b0;
      if (vif.rst_n) begin
        forever begin
          vif.rready <= chance(ready_percent);
          @(posedge vif.clk);
          if (!vif.rst_n || (vif.rvalid && vif.rready)) break;
        end
        data = vif.rdata;
        resp = vif.rresp;
        vif.rready <= 1'b0;
      end
      aborted = !vif.rst_n;
      reads++;
    end
    read_lock.put(1);
  endtask

endclass
