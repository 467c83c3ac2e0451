// tb_axil_sub_chk_fault: planted-fault harness of amp_axil_sub_chk.
// Function: drives the checker's inputs directly with one scenario chosen by +fault=<name>:
//   "none" is legal register traffic (writes with AW and W in either order, stalled requests
//   and responses, reads) and must end with CHK_CLEAN; every other name breaks exactly one
//   rule, which the checker must report (Verilator stops the run).
// Latency: none. Handshakes: inputs change after the falling edge, the checker samples at the
//   rising edge.
module tb_axil_sub_chk_fault #(
    localparam int unsigned AddrW = amp_cfg_pkg::AxilAddrW,
    localparam int unsigned DataW = amp_cfg_pkg::AxilDataW
);

  logic                clk;
  logic                rst_n;
  logic  [  AddrW-1:0] awaddr;
  logic                awvalid;
  logic                awready;
  logic  [  DataW-1:0] wdata;
  logic  [DataW/8-1:0] wstrb;
  logic                wvalid;
  logic                wready;
  logic  [        1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic  [  AddrW-1:0] araddr;
  logic                arvalid;
  logic                arready;
  logic  [  DataW-1:0] rdata;
  logic  [        1:0] rresp;
  logic                rvalid;
  logic                rready;
  string               fault;

  amp_axil_sub_chk u_chk (
      .reg_clk_i     (clk),
      .reg_rst_ni    (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog: every scenario ends long before this.
  initial begin
    repeat (2000) @(posedge clk);
    $fatal(1, "watchdog: 2000 cycles");
  end

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic aw_send(int addr, int stall = 0);
    awaddr  = AddrW'(addr);
    awvalid = 1'b1;
    awready = 1'b0;
    step(stall);
    awready = 1'b1;
    step();
    awvalid = 1'b0;
    awready = 1'b0;
  endtask

  task automatic w_send(int data, int stall = 0);
    wdata  = DataW'(data);
    wvalid = 1'b1;
    wready = 1'b0;
    step(stall);
    wready = 1'b1;
    step();
    wvalid = 1'b0;
    wready = 1'b0;
  endtask

  // A response held for `stall` cycles without ready, then taken.
  task automatic b_send(int stall = 0);
    bresp  = 2'b00;
    bvalid = 1'b1;
    bready = 1'b0;
    step(stall);
    bready = 1'b1;
    step();
    bvalid = 1'b0;
  endtask

  task automatic ar_send(int addr, int stall = 0);
    araddr  = AddrW'(addr);
    arvalid = 1'b1;
    arready = 1'b0;
    step(stall);
    arready = 1'b1;
    step();
    arvalid = 1'b0;
    arready = 1'b0;
  endtask

  task automatic r_send(int data, int resp = 0, int stall = 0);
    rdata  = DataW'(data);
    rresp  = 2'(resp);
    rvalid = 1'b1;
    rready = 1'b0;
    step(stall);
    rready = 1'b1;
    step();
    rvalid = 1'b0;
  endtask

  task automatic legal_traffic();
    aw_send('h10, 2);
    w_send('h1234, 1);
    b_send(2);
    w_send('h5678);
    aw_send('h14);
    b_send();
    ar_send('h10, 3);
    r_send('h1234, 0, 2);
    ar_send('h20);
    r_send('h0, 2);
  endtask

  initial begin
    if (!$value$plusargs("fault=%s", fault)) fault = "none";
    rst_n   = 1'b0;
    awaddr  = '0;
    awvalid = 1'b0;
    awready = 1'b0;
    wdata   = '0;
    wstrb   = '1;
    wvalid  = 1'b0;
    wready  = 1'b0;
    bresp   = '0;
    bvalid  = 1'b0;
    bready  = 1'b1;
    araddr  = '0;
    arvalid = 1'b0;
    arready = 1'b0;
    rdata   = '0;
    rresp   = '0;
    rvalid  = 1'b0;
    rready  = 1'b1;
    if (fault == "valid_in_reset") begin
      step(2);
      rvalid = 1'b1;
    end
    step(6);
    rst_n = 1'b1;
    step(2);
    case (fault)
      "none": legal_traffic();
      "valid_in_reset": ;
      "aw_drop": begin
        awvalid = 1'b1;
        step();
        awvalid = 1'b0;
      end
      "w_change": begin
        wvalid = 1'b1;
        wdata  = 'h1;
        step();
        wdata = 'h2;
      end
      "ar_change": begin
        arvalid = 1'b1;
        araddr  = 'h10;
        step();
        araddr = 'h14;
      end
      "b_early": begin
        aw_send('h10);
        b_send();
      end
      "r_stray": r_send('h1);
      "two_reads": begin
        ar_send('h10);
        ar_send('h14);
      end
      "two_writes": begin
        aw_send('h10);
        w_send('h1);
        aw_send('h14);
      end
      "r_decerr": begin
        ar_send('h10);
        r_send('h0, 3);
      end
      "b_change": begin
        aw_send('h10);
        w_send('h1);
        bvalid = 1'b1;
        bready = 1'b0;
        bresp  = 2'b00;
        step();
        bresp = 2'b10;
      end
      "r_drop": begin
        ar_send('h10);
        rvalid = 1'b1;
        rready = 1'b0;
        step();
        rvalid = 1'b0;
      end
      default: $fatal(1, "unknown fault %s", fault);
    endcase
    step(4);
    $display("CHK_CLEAN %s", fault);
    $finish;
  end

endmodule
