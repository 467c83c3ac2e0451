// amp_axi4_mgr_chk: AXI4 protocol checker of the amp_cde_top manager port (m_axi_*), bound by
// module name. Manager side: valid held until ready and payload stable while stalled on AW, W
// and AR; INCR bursts of 1 to 8 beats of the full bus width that never cross 4 KiB; AxLOCK
// never set, and with FixedAttr the AxCACHE and AxPROT defaults of the integration guide (the
// DMAs alone; at the top they follow AXI_ATTR, held stable with the payload); WLAST on the
// last beat of each burst and only there (W beats per burst equal to AWLEN + 1, W may lead
// AW); reads and writes outstanding within the configuration's limits; no valid while reset is
// held. Subordinate side: R and B only for IDs in flight, RLAST on the last beat of the oldest
// burst of its ID, valid held and payload stable on R and B. Read IDs: the read DMA takes each
// AR's ID from a free list, so no AR carries an ID whose previous burst has not had its last
// beat. Inputs only.
module amp_axi4_mgr_chk #(
    parameter  int unsigned Config    = amp_cfg_pkg::ConfigServer,
    // 1: AxCACHE and AxPROT must be the integration guide's defaults (0011, 000)
    parameter  bit          FixedAttr = 1'b1,
    localparam int unsigned DataW     = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW     = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned IdW       = amp_cfg_pkg::AxiIdW,
    localparam int unsigned MaxRd     = amp_cfg_pkg::max_rd_outstanding(Config),
    localparam int unsigned MaxWr     = amp_cfg_pkg::max_wr_outstanding(Config),
    localparam int unsigned MaxBeats  = amp_cfg_pkg::AxiMaxBurstBeats
) (
    input logic               clk_i,
    input logic               rst_ni,
    // Write address channel
    input logic [    IdW-1:0] m_axi_awid,
    input logic [  AddrW-1:0] m_axi_awaddr,
    input logic [        7:0] m_axi_awlen,
    input logic [        2:0] m_axi_awsize,
    input logic [        1:0] m_axi_awburst,
    input logic               m_axi_awlock,
    input logic [        3:0] m_axi_awcache,
    input logic [        2:0] m_axi_awprot,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    // Write data channel
    input logic [  DataW-1:0] m_axi_wdata,
    input logic [DataW/8-1:0] m_axi_wstrb,
    input logic               m_axi_wlast,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    // Write response channel
    input logic [    IdW-1:0] m_axi_bid,
    input logic [        1:0] m_axi_bresp,
    input logic               m_axi_bvalid,
    input logic               m_axi_bready,
    // Read address channel
    input logic [    IdW-1:0] m_axi_arid,
    input logic [  AddrW-1:0] m_axi_araddr,
    input logic [        7:0] m_axi_arlen,
    input logic [        2:0] m_axi_arsize,
    input logic [        1:0] m_axi_arburst,
    input logic               m_axi_arlock,
    input logic [        3:0] m_axi_arcache,
    input logic [        2:0] m_axi_arprot,
    input logic               m_axi_arvalid,
    input logic               m_axi_arready,
    // Read data channel
    input logic [    IdW-1:0] m_axi_rid,
    input logic [  DataW-1:0] m_axi_rdata,
    input logic [        1:0] m_axi_rresp,
    input logic               m_axi_rlast,
    input logic               m_axi_rvalid,
    input logic               m_axi_rready
);

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned BusBytes = DataW / 8;
  localparam logic [2:0] BusSize = 3'($clog2(BusBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam int unsigned CntW = 16;
  // Bursts of one ID that the checker tracks in order (at most all reads outstanding).
  localparam int unsigned IdFifoDepth = MaxRd;
  localparam int unsigned IdPtrW = $clog2(IdFifoDepth);
  // W bursts whose AW has not been seen, or AWs whose W has not completed.
  localparam int unsigned WFifoDepth = 64;
  localparam int unsigned WPtrW = $clog2(WFifoDepth);

  if (DataW % 8 != 0 || BusBytes < 2) begin : gen_param_check
    initial $fatal(1, "amp_axi4_mgr_chk: data width %0d not supported", DataW);
  end

  // Handshakes
  // Checker reset: the port reset, taken asynchronously as the design's reset synchronizer
  // takes it, released at the first clock edge after the port reset; every reference counter
  // uses it. Out of random initial state this register, and the port reset before the
  // testbench drives it, may read high at the first clock edge, so the checks also wait for
  // the armed flag: the port reset seen low at a clock edge (the one synchronous use of the
  // port reset here; verification code only, and the one value set by an initial block).
  // The checks are off while any of the three says reset.
  logic chk_rst_n;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_rst_n <= 1'b0;
    else chk_rst_n <= 1'b1;
  end

  logic chk_armed_q;
  initial chk_armed_q = 1'b0;
  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !chk_rst_n || !rst_ni || !chk_armed_q;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // Bytes from the aligned start of a burst to the end of its 4 KiB page, against its length.
  function automatic logic crosses_4k(logic [11:0] addr, logic [7:0] len);
    logic [12:0] start;
    logic [13:0] stop;
    start = {1'b0, addr} & ~13'(BusBytes - 1);
    stop  = 14'(start) + (14'(len) + 14'd1) * 14'(BusBytes);
    return stop > 14'd4096;
  endfunction

  // Outstanding reads (AR to last R beat) and writes (AW to B), in all and per ID
  logic [CntW-1:0] rd_out_q;
  logic [CntW-1:0] wr_out_q;
  logic [CntW-1:0] rd_id_cnt_q[NumIds];
  logic [CntW-1:0] wr_id_cnt_q[NumIds];

  always_ff @(posedge clk_i) begin
    if (!chk_rst_n) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      for (int i = 0; i < NumIds; i++) begin
        rd_id_cnt_q[i] <= '0;
        wr_id_cnt_q[i] <= '0;
      end
    end else begin
      rd_out_q <= rd_out_q + CntW'(ar_fire) - CntW'(r_fire && m_axi_rlast);
      wr_out_q <= wr_out_q + CntW'(aw_fire) - CntW'(b_fire);
      for (int i = 0; i < NumIds; i++) begin
        rd_id_cnt_q[i] <= rd_id_cnt_q[i] + CntW'(ar_fire && 32'(m_axi_arid) == i)
            - CntW'(r_fire && m_axi_rlast && 32'(m_axi_rid) == i);
        wr_id_cnt_q[i] <= wr_id_cnt_q[i] + CntW'(aw_fire && 32'(m_axi_awid) == i)
            - CntW'(b_fire && 32'(m_axi_bid) == i);
      end
    end
  end

  // Burst lengths of each ID in AR order, and the beat count of each ID's oldest burst
  logic [7:0] rd_len_q[NumIds][IdFifoDepth];
  logic [IdPtrW-1:0] rd_wr_ptr_q[NumIds];
  logic [IdPtrW-1:0] rd_rd_ptr_q[NumIds];
  logic [7:0] rd_beat_q[NumIds];
  logic [7:0] rd_head_len;
  logic [7:0] rd_head_beat;

  assign rd_head_len  = rd_len_q[m_axi_rid][rd_rd_ptr_q[m_axi_rid]];
  assign rd_head_beat = rd_beat_q[m_axi_rid];

  always_ff @(posedge clk_i) begin
    if (!chk_rst_n) begin
      for (int i = 0; i < NumIds; i++) begin
        rd_wr_ptr_q[i] <= '0;
        rd_rd_ptr_q[i] <= '0;
        rd_beat_q[i]   <= '0;
      end
    end else begin
      if (ar_fire) begin
        rd_wr_ptr_q[m_axi_arid] <= rd_wr_ptr_q[m_axi_arid] + 1'b1;
      end
      if (r_fire) begin
        if (m_axi_rlast) begin
          rd_beat_q[m_axi_rid]   <= '0;
          rd_rd_ptr_q[m_axi_rid] <= rd_rd_ptr_q[m_axi_rid] + 1'b1;
        end else begin
          rd_beat_q[m_axi_rid] <= rd_beat_q[m_axi_rid] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) rd_len_q[m_axi_arid][rd_wr_ptr_q[m_axi_arid]] <= m_axi_arlen;
  end

  // W bursts against AW lengths: AW lengths and completed W burst lengths in two FIFOs,
  // compared when both hold an entry (W data may lead its AW).
  logic [      7:0] aw_len_q       [WFifoDepth];
  logic [      7:0] wb_len_q       [WFifoDepth];
  logic [WPtrW-1:0] aw_wr_ptr_q;
  logic [WPtrW-1:0] aw_rd_ptr_q;
  logic [WPtrW-1:0] wb_wr_ptr_q;
  logic [WPtrW-1:0] wb_rd_ptr_q;
  logic [  WPtrW:0] aw_level_q;
  logic [  WPtrW:0] wb_level_q;
  logic [      8:0] w_beat_q;
  logic             w_pair;
  logic             w_len_mismatch;
  logic [      7:0] w_cur_len;
  logic             w_cur_known;
  logic             w_last_wrong;

  assign w_pair = (aw_level_q != '0) && (wb_level_q != '0);
  assign w_len_mismatch = w_pair && (aw_len_q[aw_rd_ptr_q] != wb_len_q[wb_rd_ptr_q]);
  // Completed W bursts still queued pair with the oldest AWs; the burst in progress pairs
  // with the AW after them.
  assign w_cur_known = aw_level_q > wb_level_q;
  assign w_cur_len = aw_len_q[aw_rd_ptr_q+WPtrW'(wb_level_q)];
  assign w_last_wrong = w_fire && w_cur_known && (m_axi_wlast != (w_beat_q == {1'b0, w_cur_len}));

  always_ff @(posedge clk_i) begin
    if (!chk_rst_n) begin
      aw_wr_ptr_q <= '0;
      aw_rd_ptr_q <= '0;
      wb_wr_ptr_q <= '0;
      wb_rd_ptr_q <= '0;
      aw_level_q  <= '0;
      wb_level_q  <= '0;
      w_beat_q    <= '0;
    end else begin
      if (aw_fire) aw_wr_ptr_q <= aw_wr_ptr_q + 1'b1;
      if (w_fire && m_axi_wlast) wb_wr_ptr_q <= wb_wr_ptr_q + 1'b1;
      if (w_pair) begin
        aw_rd_ptr_q <= aw_rd_ptr_q + 1'b1;
        wb_rd_ptr_q <= wb_rd_ptr_q + 1'b1;
      end
      aw_level_q <= aw_level_q + (WPtrW + 1)'(aw_fire) - (WPtrW + 1)'(w_pair);
      wb_level_q <= wb_level_q + (WPtrW + 1)'(w_fire && m_axi_wlast) - (WPtrW + 1)'(w_pair);
      if (w_fire) w_beat_q <= m_axi_wlast ? 9'd0 : w_beat_q + 9'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) aw_len_q[aw_wr_ptr_q] <= m_axi_awlen;
    if (w_fire && m_axi_wlast) wb_len_q[wb_wr_ptr_q] <= w_beat_q[7:0];
  end

  // ---------------------------------------------------------------------------------------
  // Manager side: handshakes
  // ---------------------------------------------------------------------------------------
  AwValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);
  AwStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_awvalid && !m_axi_awready |=> $stable(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      }
  ));
  WValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);
  WStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  ArValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid);
  ArStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_arvalid && !m_axi_arready |=> $stable(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      }
  ));

  // Manager side: burst shape
  AwIncr_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_awvalid |-> m_axi_awburst == BurstIncr);
  ArIncr_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_arvalid |-> m_axi_arburst == BurstIncr);
  AwLen_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_awvalid |-> 32'(m_axi_awlen) < MaxBeats);
  ArLen_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_arvalid |-> 32'(m_axi_arlen) < MaxBeats);
  AwSize_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_awvalid |-> m_axi_awsize == BusSize);
  ArSize_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_arvalid |-> m_axi_arsize == BusSize);
  Aw4k_A :
  assert property (@(posedge clk_i) disable iff (chk_off) m_axi_awvalid |-> !crosses_4k(
      m_axi_awaddr[11:0], m_axi_awlen
  ));
  Ar4k_A :
  assert property (@(posedge clk_i) disable iff (chk_off) m_axi_arvalid |-> !crosses_4k(
      m_axi_araddr[11:0], m_axi_arlen
  ));
  AwAttr_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_awvalid |-> !m_axi_awlock &&
                      (!FixedAttr || (m_axi_awcache == CacheNormal && m_axi_awprot == 3'b000)));
  ArAttr_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_arvalid |-> !m_axi_arlock &&
                      (!FixedAttr || (m_axi_arcache == CacheNormal && m_axi_arprot == 3'b000)));

  // Manager side: W bursts
  WLastPlace_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !w_last_wrong);
  WBeats_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !w_len_mismatch);
  WRunLen_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    w_fire && !m_axi_wlast |-> 32'(w_beat_q) < MaxBeats - 1);
  WFifoRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    32'(aw_level_q) < WFifoDepth && 32'(wb_level_q) < WFifoDepth);

  // Manager side: outstanding transactions
  ArIdFree_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ar_fire |-> rd_id_cnt_q[m_axi_arid] == '0);
  RdOutstanding_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(rd_out_q) <= MaxRd);
  WrOutstanding_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(wr_out_q) <= MaxWr);

  // Manager side: idle in reset, no unknown valid out of reset
  IdleInReset_A :
  assert property (@(posedge clk_i) disable iff (!chk_armed_q) (!chk_rst_n) [* 3] |->
    !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);
  ValidKnown_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready}
  ));

  // ---------------------------------------------------------------------------------------
  // Subordinate side
  // ---------------------------------------------------------------------------------------
  RIdInFlight_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_rvalid |-> rd_id_cnt_q[m_axi_rid] != '0);
  BIdInFlight_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_bvalid |-> wr_id_cnt_q[m_axi_bid] != '0);
  RLastPlace_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    r_fire |-> m_axi_rlast == (rd_head_beat == rd_head_len));
  RValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid);
  RStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) m_axi_rvalid && !m_axi_rready |=> $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));
  BValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid);
  BStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) m_axi_bvalid && !m_axi_bready |=> $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // Cover points: a stalled burst of each channel, a full burst, both counts at their limits
  ArStall_C :
  cover property (@(posedge clk_i) disable iff (chk_off) m_axi_arvalid && !m_axi_arready);
  AwStall_C :
  cover property (@(posedge clk_i) disable iff (chk_off) m_axi_awvalid && !m_axi_awready);
  WStall_C :
  cover property (@(posedge clk_i) disable iff (chk_off) m_axi_wvalid && !m_axi_wready);
  ArFull_C :
  cover property (@(posedge clk_i) disable iff (chk_off) ar_fire && 32'(m_axi_arlen) == 7);
  RdLimit_C :
  cover property (@(posedge clk_i) disable iff (chk_off) 32'(rd_out_q) == MaxRd);
  WrLimit_C :
  cover property (@(posedge clk_i) disable iff (chk_off) 32'(wr_out_q) == MaxWr);

endmodule
