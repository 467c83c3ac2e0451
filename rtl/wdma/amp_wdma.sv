// amp_wdma: write DMA. Writes the byte streams of NumReq requesters over the AXI4 AW/W/B
//   channels.
// Function: per requester a packer with capacity clip and burst builder (amp_wdma_pack) and
//   response tracking (amp_wdma_resp). Shared: one staging RAM with a region per requester
//   (amp_wdma_stage), round robin among requesters at burst granularity, AW through a register
//   slice, a W engine that streams each granted burst from its requester's region, and at most
//   max_wr_outstanding(Config) bursts awaiting B. Every burst of requester i carries AWID i, so
//   each requester's B return in its issue order.
// Latency: closing beat of a burst to awvalid 2 cycles and to its first wvalid 4 cycles; last B
//   of a command to done_valid 3 cycles.
// Handshakes: amp_wr_if (AXI-style); W never waits for AWREADY: a burst's W beats follow its
//   grant, in grant (AW) order, whether or not its AW has been accepted; bready is always high.
module amp_wdma #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    parameter int unsigned NumReq = amp_cfg_pkg::num_wr_requesters(Config)
) (
    // Clock and synchronous active-low reset
    input logic                 clk_i,
    input logic                 rst_ni,
    // Requesters: queue manager, compression encoders, inflate lanes, output mover, trace ring
          amp_wr_if.dma         wr    [NumReq],
    // AXI4 write channels
          amp_axi_wr_if.manager axi
);

  localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config);
  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned OffW = $clog2(DataBytes);
  localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW;
  localparam int unsigned IdW = amp_cfg_pkg::AxiIdW;
  localparam int unsigned LenW = 32;
  localparam int unsigned BeatAddrW = AddrW - OffW;
  localparam int unsigned BurstLenW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats);
  localparam int unsigned MaxOut = amp_cfg_pkg::max_wr_outstanding(Config);
  localparam int unsigned SeqW = 3;
  localparam int unsigned ReqIdxW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned AwW = IdW + AddrW + amp_cfg_pkg::AxiLenW;
  localparam int unsigned WcW = ReqIdxW + BurstLenW;
  localparam int unsigned WcDepth = 2;
  localparam logic [3:0] AwCache = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AwProt = 3'b000;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_wdma: unknown Config");
  end
  if (NumReq != amp_cfg_pkg::num_wr_requesters(Config) || NumReq > (1 << IdW)) begin : gen_check_req
    $fatal(1, "amp_wdma: NumReq must equal num_wr_requesters(Config)");
  end

  // Per-requester signals
  logic [           NumReq-1:0] cmd_room;
  logic [           NumReq-1:0] bf_valid;
  logic [           NumReq-1:0] bf_ready;
  logic [        BeatAddrW-1:0] bf_addr          [NumReq];
  logic [        BurstLenW-1:0] bf_nbm1          [NumReq];
  logic [           NumReq-1:0] bf_has;
  logic [           NumReq-1:0] bf_end;
  logic [           NumReq-1:0] res_valid;
  logic [           NumReq-1:0] res_ready;
  logic [             LenW-1:0] res_bytes        [NumReq];
  logic [             OffW-1:0] res_off          [NumReq];
  logic [           NumReq-1:0] res_ovf;
  logic [           NumReq-1:0] sg_valid;
  logic [           NumReq-1:0] sg_ready;
  logic [            DataW-1:0] sg_data          [NumReq];
  logic [        DataBytes-1:0] sg_strb          [NumReq];
  logic [           NumReq-1:0] err_drop;
  logic [             SeqW-1:0] err_seq          [NumReq];
  logic [           NumReq-1:0] rec_room;
  logic [           NumReq-1:0] end_only;
  logic [           NumReq-1:0] iss_burst;
  logic [           NumReq-1:0] iss_end;
  logic [           NumReq-1:0] b_hit;

  // Shared signals
  logic [           NumReq-1:0] aw_req;
  logic [           NumReq-1:0] aw_gnt;
  logic [          ReqIdxW-1:0] aw_gnt_idx;
  logic                         aw_gnt_valid;
  logic                         aw_in_ready;
  logic [              AwW-1:0] aw_in_data;
  logic [              AwW-1:0] aw_out_data;
  logic                         aw_out_valid;
  logic                         w_out_valid;
  logic                         wc_wr_ready;
  logic                         wc_valid;
  logic                         wc_pop;
  logic [              WcW-1:0] wc_data;
  logic [          ReqIdxW-1:0] wc_req;
  logic [        BurstLenW-1:0] wc_nbm1;
  logic [$clog2(WcDepth+1)-1:0] unused_wc_level;
  logic [        BurstLenW-1:0] w_cnt_q;
  logic                         w_last;
  logic                         w_fire;
  logic                         out_avail;
  logic [ $clog2(MaxOut+1)-1:0] unused_out_count;
  logic                         b_valid_q;
  logic [              IdW-1:0] b_id_q;
  logic [                  1:0] b_resp_q;

  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    amp_wdma_pack #(
        .Config(Config)
    ) u_pack (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cmd_valid_i(wr[r].cmd_valid),
        .cmd_ready_o(wr[r].cmd_ready),
        .cmd_addr_i (wr[r].cmd_addr),
        .cmd_cap_i  (wr[r].cmd_cap),
        .cmd_room_i (cmd_room[r]),
        .dat_valid_i(wr[r].dat_valid),
        .dat_ready_o(wr[r].dat_ready),
        .dat_data_i (wr[r].dat_data),
        .dat_bytes_i(wr[r].dat_bytes),
        .dat_last_i (wr[r].dat_last),
        .err_drop_i (err_drop[r]),
        .err_seq_i  (err_seq[r]),
        .bf_valid_o (bf_valid[r]),
        .bf_ready_i (bf_ready[r]),
        .bf_addr_o  (bf_addr[r]),
        .bf_nbm1_o  (bf_nbm1[r]),
        .bf_has_o   (bf_has[r]),
        .bf_end_o   (bf_end[r]),
        .res_valid_o(res_valid[r]),
        .res_ready_i(res_ready[r]),
        .res_bytes_o(res_bytes[r]),
        .res_off_o  (res_off[r]),
        .res_ovf_o  (res_ovf[r]),
        .sg_valid_o (sg_valid[r]),
        .sg_ready_i (sg_ready[r]),
        .sg_data_o  (sg_data[r]),
        .sg_strb_o  (sg_strb[r])
    );

    // A burst FIFO head with no burst only ends the command: retired here, without a grant
    always_comb begin
      end_only[r]  = bf_valid[r] && !bf_has[r] && rec_room[r];
      iss_burst[r] = aw_gnt[r] && aw_gnt_valid;
      iss_end[r]   = end_only[r] || (iss_burst[r] && bf_end[r]);
      bf_ready[r]  = end_only[r] || iss_burst[r];
      b_hit[r]     = b_valid_q && (b_id_q == IdW'(r));
    end

    amp_wdma_resp #(
        .Config(Config)
    ) u_resp (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cmd_fire_i  (wr[r].cmd_valid && wr[r].cmd_ready),
        .cmd_room_o  (cmd_room[r]),
        .iss_burst_i (iss_burst[r]),
        .iss_nbm1_i  (bf_nbm1[r]),
        .iss_end_i   (iss_end[r]),
        .rec_room_o  (rec_room[r]),
        .res_valid_i (res_valid[r]),
        .res_ready_o (res_ready[r]),
        .res_bytes_i (res_bytes[r]),
        .res_off_i   (res_off[r]),
        .res_ovf_i   (res_ovf[r]),
        .b_valid_i   (b_hit[r]),
        .b_resp_i    (b_resp_q),
        .err_drop_o  (err_drop[r]),
        .err_seq_o   (err_seq[r]),
        .done_valid_o(wr[r].done_valid),
        .done_ready_i(wr[r].done_ready),
        .done_err_o  (wr[r].done_err),
        .done_bytes_o(wr[r].done_bytes),
        .ack_beats_o (wr[r].ack_beats),
        .ack_err_o   (wr[r].ack_err)
    );
  end

  // Burst arbitration: AW slice and W command FIFO ready, an outstanding credit, and for a
  // command's last burst room for its record
  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      aw_req[r] = bf_valid[r] && bf_has[r] && (!bf_end[r] || rec_room[r]) && aw_in_ready &&
                  wc_wr_ready && out_avail;
    end
  end

  amp_arb_rr #(
      .N(NumReq)
  ) u_aw_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (aw_req),
      .grant_o      (aw_gnt),
      .grant_idx_o  (aw_gnt_idx),
      .grant_valid_o(aw_gnt_valid),
      .accept_i     (aw_gnt_valid)
  );

  always_comb begin
    aw_in_data = {
      IdW'(aw_gnt_idx),
      bf_addr[aw_gnt_idx],
      {OffW{1'b0}},
      amp_cfg_pkg::AxiLenW'(bf_nbm1[aw_gnt_idx])
    };
  end

  amp_reg_slice #(
      .Width(AwW)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_gnt_valid),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in_data),
      .out_valid_o(aw_out_valid),
      .out_ready_i(axi.awready),
      .out_data_o (aw_out_data)
  );

  // The bus valids are gated with the reset, whose assertion is asynchronous: no AWVALID or
  // WVALID is seen from the moment reset is asserted, not only from the next clock edge, so a
  // burst can never be taken while the block resets (AXI specification, reset).
  always_comb begin
    axi.awvalid = aw_out_valid && rst_ni;
    axi.wvalid  = w_out_valid && rst_ni;
  end

  always_comb begin
    axi.awid    = aw_out_data[AwW-1-:IdW];
    axi.awaddr  = aw_out_data[amp_cfg_pkg::AxiLenW+:AddrW];
    axi.awlen   = aw_out_data[amp_cfg_pkg::AxiLenW-1:0];
    axi.awsize  = 3'(OffW);
    axi.awburst = amp_pkg::AxiBurstIncr;
    axi.awcache = AwCache;
    axi.awprot  = AwProt;
  end

  amp_credit_cnt #(
      .MaxCredits(MaxOut)
  ) u_out_crd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (aw_gnt_valid),
      .give_i (b_valid_q),
      .avail_o(out_avail),
      .count_o(unused_out_count)
  );

  // W engine: the granted bursts in grant order, each read beat by beat from its requester's
  // staging region. The W command is written at the grant, in the cycle the AW enters the AW
  // slice, so W follows AW order and never waits for AWREADY (a subordinate may hold AWREADY
  // until it sees WVALID). W can lead AW on the bus by the bursts the AW slice holds (2) and no
  // more: a grant needs room in the AW slice. Each W beat belongs to a burst that holds an
  // outstanding credit. Every beat of a granted burst was taken by the staging RAM at or before
  // the cycle its burst record entered the burst FIFO, so a granted burst's beats arrive in its
  // region within two cycles and the read never waits on its requester's packer.
  amp_fifo_sync #(
      .Width(WcW),
      .Depth(WcDepth)
  ) u_wc_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(aw_gnt_valid),
      .wr_ready_o(wc_wr_ready),
      .wr_data_i ({aw_gnt_idx, bf_nbm1[aw_gnt_idx]}),
      .rd_valid_o(wc_valid),
      .rd_ready_i(wc_pop),
      .rd_data_o (wc_data),
      .level_o   (unused_wc_level)
  );

  always_comb begin
    wc_req  = wc_data[WcW-1-:ReqIdxW];
    wc_nbm1 = wc_data[BurstLenW-1:0];
    w_last  = (w_cnt_q == wc_nbm1);
    wc_pop  = w_fire && w_last;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_cnt_q <= '0;
    end else if (w_fire) begin
      w_cnt_q <= w_last ? '0 : w_cnt_q + BurstLenW'(1);
    end
  end

  amp_wdma_stage #(
      .Config(Config),
      .NumReq(NumReq)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sg_valid),
      .in_ready_o (sg_ready),
      .in_data_i  (sg_data),
      .in_strb_i  (sg_strb),
      .rd_valid_i (wc_valid),
      .rd_req_i   (wc_req),
      .rd_last_i  (w_last),
      .rd_take_o  (w_fire),
      .out_valid_o(w_out_valid),
      .out_ready_i(axi.wready),
      .out_data_o (axi.wdata),
      .out_strb_o (axi.wstrb),
      .out_last_o (axi.wlast)
  );

  assign axi.bready = 1'b1;

  // B input register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi.bvalid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi.bvalid) begin
      b_id_q   <= axi.bid;
      b_resp_q <= axi.bresp;
    end
  end

endmodule
