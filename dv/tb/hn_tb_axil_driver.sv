// AXI4-Lite driver class, included in the environment package

class hn_tb_axil_driver;
  virtual hn_tb_axil_if vif;
  int errors;

  // Clock edges of the last write's address and data acceptance and of its response
  longint write_accept_edge;
  longint write_response_edge;

  function new(virtual hn_tb_axil_if axil);
    vif = axil;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awprot  <= 3'b000;
    vif.arprot  <= 3'b000;
    vif.wstrb   <= 4'hF;
  endfunction

  // Requests are driven after a rising edge and handshakes are sampled at the falling edge
  task write(bit [AXIL_ADDR_W-1:0] address, bit [31:0] data, output bit [1:0] resp);
    bit aw_done;
    bit w_done;
    bit aw_seen;
    bit w_seen;
    @(posedge vif.clk);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= address;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(negedge vif.clk);
      aw_seen = vif.awvalid && vif.awready;
      w_seen  = vif.wvalid && vif.wready;
      @(posedge vif.clk);
      if (aw_seen) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (w_seen) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
    end
    write_accept_edge = hn_tb_edge();
    vif.bready <= 1'b1;
    do begin
      @(negedge vif.clk);
      resp = vif.bresp;
    end while (!vif.bvalid);
    write_response_edge = hn_tb_edge();
    @(posedge vif.clk);
    vif.bready <= 1'b0;
  endtask

  task read(bit [AXIL_ADDR_W-1:0] address, output bit [31:0] data, output bit [1:0] resp);
    bit seen;
    @(posedge vif.clk);
    vif.arvalid <= 1'b1;
    vif.araddr  <= address;
    do begin
      @(negedge vif.clk);
      seen = vif.arvalid && vif.arready;
      @(posedge vif.clk);
    end while (!seen);
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b1;
    do begin
      @(negedge vif.clk);
      data = vif.rdata;
      resp = vif.rresp;
    end while (!vif.rvalid);
    @(posedge vif.clk);
    vif.rready <= 1'b0;
  endtask

  // Checked accesses
  task write_ok(bit [AXIL_ADDR_W-1:0] address, bit [31:0] data);
    bit [1:0] resp;
    write(address, data, resp);
    if (resp != 2'b00) begin
      errors++;
      $display("AXIL ERROR: write %h = %h answered %0d", address, data, resp);
    end
  endtask

  task read_ok(bit [AXIL_ADDR_W-1:0] address, output bit [31:0] data);
    bit [1:0] resp;
    read(address, data, resp);
    if (resp != 2'b00) begin
      errors++;
      $display("AXIL ERROR: read %h answered %0d", address, resp);
    end
  endtask

  task expect_read(bit [AXIL_ADDR_W-1:0] address, bit [31:0] mask, bit [31:0] expected,
                   string what);
    bit [31:0] data;
    read_ok(address, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $display("AXIL ERROR: %s: read %h expected %h seen %h (mask %h)", what, address, expected,
               data, mask);
    end
  endtask
endclass
