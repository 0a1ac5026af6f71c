// AXI4-Lite master for register accesses from test code
class ldw_axil_bfm;
  virtual ldw_tb_axil_if vif;
  semaphore              write_lock;
  semaphore              read_lock;
  int                    max_skew         = 2;
  int                    timeout_cycles   = 2000;
  time                   last_write_time;
  time                   last_read_time;

  function new(virtual ldw_tb_axil_if vif);
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  function void idle();
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.awvalid = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
  endfunction

  // Address and data are offered with an independent random skew because
  // the slave must take either channel first.
  task automatic write(input bit [15:0] address, input bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strobe = 4'hf);
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    int waited;

    write_lock.get();
    aw_delay = $urandom_range(max_skew);
    w_delay  = $urandom_range(max_skew);
    aw_done  = 1'b0;
    w_done   = 1'b0;
    waited   = 0;
    @(negedge vif.clk);
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0) begin
        vif.awaddr  = address;
        vif.awprot  = 3'($urandom);
        vif.awvalid = 1'b1;
      end
      if (!w_done && w_delay == 0) begin
        vif.wdata  = data;
        vif.wstrb  = strobe;
        vif.wvalid = 1'b1;
      end
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) w_done = 1'b1;
      if (aw_done && w_done) last_write_time = $time;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      @(negedge vif.clk);
      if (aw_done) vif.awvalid = 1'b0;
      if (w_done) vif.wvalid = 1'b0;
      waited++;
      if (waited > timeout_cycles) $fatal(1, "axil write 0x%04h: no handshake", address);
    end

    vif.bready = 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > timeout_cycles) $fatal(1, "axil write 0x%04h: no response", address);
    end while (!vif.bvalid);
    resp = vif.bresp;
    @(negedge vif.clk);
    vif.bready = 1'b0;
    write_lock.put();
  endtask

  task automatic read(input bit [15:0] address, output bit [31:0] data, output bit [1:0] resp);
    int waited;

    read_lock.get();
    waited = 0;
    @(negedge vif.clk);
    vif.araddr  = address;
    vif.arprot  = 3'($urandom);
    vif.arvalid = 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > timeout_cycles) $fatal(1, "axil read 0x%04h: no handshake", address);
    end while (!vif.arready);
    last_read_time = $time;
    @(negedge vif.clk);
    vif.arvalid = 1'b0;
    vif.rready  = 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > timeout_cycles) $fatal(1, "axil read 0x%04h: no response", address);
    end while (!vif.rvalid);
    data = vif.rdata;
    resp = vif.rresp;
    @(negedge vif.clk);
    vif.rready = 1'b0;
    read_lock.put();
  endtask
endclass
