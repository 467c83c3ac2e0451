// tb_axi4_mgr_chk_fault: planted-fault harness of amp_axi4_mgr_chk.
// Function: drives the checker's inputs directly with one scenario chosen by +fault=<name>:
//   "none" is legal traffic (bursts of 1 to 8 beats, stalls, reads interleaved across IDs,
//   reads and writes at their outstanding limits) and must end with CHK_CLEAN; every other
//   name breaks exactly one rule, which the checker must report (Verilator stops the run).
// Latency: none. Handshakes: inputs change after the falling edge, the checker samples at the
//   rising edge.
module tb_axi4_mgr_chk_fault #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigBringup,
    localparam int unsigned DataW  = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW  = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned IdW    = amp_cfg_pkg::AxiIdW,
    localparam int unsigned MaxRd  = amp_cfg_pkg::max_rd_outstanding(Config),
    localparam int unsigned MaxWr  = amp_cfg_pkg::max_wr_outstanding(Config)
);

  localparam int unsigned BusBytes = DataW / 8;
  localparam logic [2:0] BusSize = 3'($clog2(BusBytes));

  logic                clk;
  logic                rst_n;
  logic  [    IdW-1:0] awid;
  logic  [  AddrW-1:0] awaddr;
  logic  [        7:0] awlen;
  logic  [        2:0] awsize;
  logic  [        1:0] awburst;
  logic  [        3:0] awcache;
  logic  [        2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic  [  DataW-1:0] wdata;
  logic  [DataW/8-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic  [    IdW-1:0] bid;
  logic  [        1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic  [    IdW-1:0] arid;
  logic  [  AddrW-1:0] araddr;
  logic  [        7:0] arlen;
  logic  [        2:0] arsize;
  logic  [        1:0] arburst;
  logic  [        3:0] arcache;
  logic  [        2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic  [    IdW-1:0] rid;
  logic  [  DataW-1:0] rdata;
  logic  [        1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
  string               fault;

  amp_axi4_mgr_chk #(
      .Config(Config)
  ) u_chk (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (1'b0),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (1'b0),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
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

  // One AR, held for `stall` cycles without arready, then taken.
  task automatic ar_send(int id, longint addr, int len, int stall = 0);
    arid    = IdW'(id);
    araddr  = AddrW'(addr);
    arlen   = 8'(len);
    arvalid = 1'b1;
    arready = 1'b0;
    step(stall);
    arready = 1'b1;
    step();
    arvalid = 1'b0;
    arready = 1'b0;
  endtask

  // Beats of one read burst; RLAST on beat `last_at`.
  task automatic r_send(int id, int beats, int last_at);
    for (int k = 0; k < beats; k++) begin
      rid    = IdW'(id);
      rdata  = DataW'(k);
      rlast  = (k == last_at);
      rvalid = 1'b1;
      step();
    end
    rvalid = 1'b0;
    rlast  = 1'b0;
  endtask

  task automatic aw_send(int id, longint addr, int len, int stall = 0);
    awid    = IdW'(id);
    awaddr  = AddrW'(addr);
    awlen   = 8'(len);
    awvalid = 1'b1;
    awready = 1'b0;
    step(stall);
    awready = 1'b1;
    step();
    awvalid = 1'b0;
    awready = 1'b0;
  endtask

  // Beats of one write burst; WLAST on beat `last_at`.
  task automatic w_send(int beats, int last_at);
    for (int k = 0; k < beats; k++) begin
      wdata  = DataW'(k + 1);
      wlast  = (k == last_at);
      wvalid = 1'b1;
      wready = 1'b1;
      step();
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
  endtask

  task automatic b_send(int id);
    bid    = IdW'(id);
    bresp  = 2'b00;
    bvalid = 1'b1;
    step();
    bvalid = 1'b0;
  endtask

  task automatic legal_traffic();
    // Reads: a stalled 8-beat AR and its beats; two 4-beat bursts of two IDs with their beats
    // interleaved; a 1-beat burst whose beat waits one cycle for rready.
    ar_send(0, 'h1000, 7, 3);
    r_send(0, 8, 7);
    ar_send(1, 'h2000 - 4 * BusBytes, 3);
    ar_send(2, 'h3000, 3);
    for (int k = 0; k < 8; k++) begin
      rid    = IdW'(1 + k % 2);
      rlast  = (k >= 6);
      rvalid = 1'b1;
      step();
    end
    rvalid = 1'b0;
    rlast  = 1'b0;
    ar_send(3, 'h3100, 0);
    rready = 1'b0;
    rid    = 6'd3;
    rlast  = 1'b1;
    rvalid = 1'b1;
    step();
    rready = 1'b1;
    step();
    rvalid = 1'b0;
    rlast  = 1'b0;
    // Reads at the outstanding limit, then all answered.
    for (int i = 0; i < MaxRd; i++) ar_send(8 + i, 'h10000 + 'h100 * i, 1);
    for (int i = 0; i < MaxRd; i++) r_send(8 + i, 2, 1);
    // Writes: W before AW, AW before W, a stalled AW, writes at the outstanding limit.
    w_send(2, 1);
    aw_send(1, 'h5000, 1, 2);
    aw_send(1, 'h5100, 7);
    w_send(8, 7);
    b_send(1);
    b_send(1);
    for (int i = 0; i < MaxWr; i++) begin
      aw_send(i, 'h6000 + 'h100 * i, 0);
      w_send(1, 0);
    end
    for (int i = 0; i < MaxWr; i++) b_send(i);
  endtask

  initial begin
    if (!$value$plusargs("fault=%s", fault)) fault = "none";
    rst_n   = 1'b0;
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    awsize  = BusSize;
    awburst = 2'b01;
    awcache = 4'b0011;
    awprot  = '0;
    awvalid = 1'b0;
    awready = 1'b0;
    wdata   = '0;
    wstrb   = '1;
    wlast   = 1'b0;
    wvalid  = 1'b0;
    wready  = 1'b0;
    bid     = '0;
    bresp   = '0;
    bvalid  = 1'b0;
    bready  = 1'b1;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = BusSize;
    arburst = 2'b01;
    arcache = 4'b0011;
    arprot  = '0;
    arvalid = 1'b0;
    arready = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
    rvalid  = 1'b0;
    rready  = 1'b1;
    if (fault == "valid_in_reset") begin
      step(2);
      arvalid = 1'b1;
    end
    step(6);
    rst_n = 1'b1;
    step(2);
    case (fault)
      "none": legal_traffic();
      "valid_in_reset": ;
      "ar_drop": begin
        arvalid = 1'b1;
        step();
        arvalid = 1'b0;
      end
      "ar_change": begin
        araddr  = 'h1000;
        arvalid = 1'b1;
        step();
        araddr = 'h1000 + BusBytes;
      end
      "ar_len9": ar_send(0, 'h1000, 8);
      "ar_4k": ar_send(0, 'h1000 - 2 * BusBytes, 7);
      "ar_wrap": begin
        arburst = 2'b10;
        ar_send(0, 'h1000, 3);
      end
      "ar_size": begin
        arsize = BusSize - 3'd1;
        ar_send(0, 'h1000, 3);
      end
      "ar_cache": begin
        arcache = 4'b0000;
        ar_send(0, 'h1000, 3);
      end
      "rd_over": for (int i = 0; i <= MaxRd; i++) ar_send(i, 'h1000 + 'h100 * i, 0);
      "ar_id_busy": begin
        ar_send(3, 'h1000, 1);
        ar_send(3, 'h1100, 1);
      end
      "r_stray": r_send(5, 1, 0);
      "r_last_early": begin
        ar_send(4, 'h1000, 3);
        r_send(4, 2, 1);
      end
      "r_last_missing": begin
        ar_send(4, 'h1000, 1);
        r_send(4, 2, 9);
      end
      "r_change": begin
        ar_send(4, 'h1000, 0);
        rready = 1'b0;
        rvalid = 1'b1;
        rlast  = 1'b1;
        rid    = 6'd4;
        rdata  = 'h55;
        step();
        rdata = 'h66;
      end
      "aw_drop": begin
        awvalid = 1'b1;
        step();
        awvalid = 1'b0;
      end
      "aw_len9": aw_send(0, 'h1000, 8);
      "aw_4k": aw_send(0, 'h2000 - BusBytes, 1);
      "w_change": begin
        wvalid = 1'b1;
        wready = 1'b0;
        wdata  = 'h1;
        step();
        wdata = 'h2;
      end
      "wlast_early": begin
        aw_send(0, 'h1000, 3);
        w_send(2, 1);
      end
      "wlast_missing": begin
        aw_send(0, 'h1000, 1);
        w_send(3, 2);
      end
      "wr_over": begin
        for (int i = 0; i <= MaxWr; i++) begin
          aw_send(i, 'h1000 + 'h100 * i, 0);
          w_send(1, 0);
        end
      end
      "w_beats": begin
        w_send(2, 1);
        aw_send(0, 'h1000, 3);
      end
      "b_stray": b_send(7);
      default: $fatal(1, "unknown fault %s", fault);
    endcase
    step(4);
    $display("CHK_CLEAN %s", fault);
    $finish;
  end

endmodule
