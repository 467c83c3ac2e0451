// amp_rdma: read DMA. Serves byte-range reads of NumReq requesters over the AXI4 AR/R channels.
// Function: per requester a request queue and burst splitter (amp_rdma_split), issue-order
//   logic (amp_rdma_order) and a replay ring with the realigner (amp_rdma_align); shared: one
//   AR a cycle by round robin with IDs from a free list, an ID-keyed reorder buffer
//   (amp_rdma_rob) read one beat a cycle by round robin among requesters that can take it:
//   the grant is registered before the RAM read, and the read data is rotated to the range's
//   byte offset on the shared path before it lands in the requester's realigner; a beat the
//   realigner cannot take is read again (replay), so no requester keeps a landing buffer.
//   Each requester holds at most IdCap IDs and is guaranteed IdMin of them (amp_rdma_rob).
//   Bursts are INCR, at most 8 beats, bus-aligned, inside one 8-beat aligned block (so never
//   across 4 KiB). abort (registered where it enters) drains a requester: queued ranges
//   dropped, bursts in flight drained; idle follows.
// Latency: req_valid to arvalid 4 cycles; rvalid to rsp_valid 5 cycles (aligned range).
// Handshakes: amp_rd_if (AXI-style; req_ready and rsp_valid from registers); AR through an
//   amp_reg_slice; rready is always high.
module amp_rdma #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    parameter int unsigned NumReq = amp_cfg_pkg::num_rd_requesters(Config)
) (
    // Clock and synchronous active-low reset
    input logic                 clk_i,
    input logic                 rst_ni,
    // Requesters: queue manager, compression feeders, inflate lanes, encoder re-reads, mover
          amp_rd_if.dma         rd    [NumReq],
    // AXI4 read channels
          amp_axi_rd_if.manager axi
);

  localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config);
  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned OffW = $clog2(DataBytes);
  localparam int unsigned TailW = OffW + 1;
  localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW;
  localparam int unsigned IdW = amp_cfg_pkg::AxiIdW;
  localparam int unsigned MaxOut = amp_cfg_pkg::max_rd_outstanding(Config);
  localparam int unsigned IdxW = $clog2(MaxOut);
  localparam int unsigned BurstBeats = amp_cfg_pkg::AxiMaxBurstBeats;
  localparam int unsigned BurstLenW = $clog2(BurstBeats);
  localparam int unsigned CntW = $clog2(BurstBeats + 1);
  localparam int unsigned RobAddrW = IdxW + BurstLenW;
  localparam int unsigned BeatAddrW = AddrW - OffW;
  localparam int unsigned SeqW = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned ReqIdxW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned ArW = IdW + AddrW + amp_cfg_pkg::AxiLenW;
  localparam logic [3:0] ArCache = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] ArProt = 3'b000;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_rdma: unknown Config");
  end
  if (NumReq != amp_cfg_pkg::num_rd_requesters(Config)) begin : gen_check_req
    $fatal(1, "amp_rdma: NumReq must equal num_rd_requesters(Config)");
  end

  // Per-requester signals
  logic [   NumReq-1:0] flush;
  logic [   NumReq-1:0] abort_q;
  logic [   NumReq-1:0] drain_q;
  logic [   NumReq-1:0] idle_q;
  logic [   NumReq-1:0] bst_valid;
  logic [   NumReq-1:0] bst_grant;
  logic [BeatAddrW-1:0] bst_addr      [NumReq];
  logic [BurstLenW-1:0] bst_nbm1      [NumReq];
  logic [   NumReq-1:0] bst_last;
  logic [     SeqW-1:0] bst_seq       [NumReq];
  logic [   NumReq-1:0] head_valid;
  logic [     IdxW-1:0] head_id       [NumReq];
  logic [BurstLenW-1:0] head_nbm1     [NumReq];
  logic [     SeqW-1:0] head_seq      [NumReq];
  logic [   NumReq-1:0] head_last;
  logic [   NumReq-1:0] head_pop;
  logic [   NumReq-1:0] cancel;
  logic [     SeqW-1:0] cancel_seq    [NumReq];
  logic [   NumReq-1:0] rng_valid;
  logic [   NumReq-1:0] rng_ready;
  logic [     OffW-1:0] rng_off       [NumReq];
  logic [    TailW-1:0] rng_tail      [NumReq];
  logic [   NumReq-1:0] rng_spill;
  logic [   NumReq-1:0] new_req;
  logic [   NumReq-1:0] new_grant;
  logic [ RobAddrW-1:0] new_addr      [NumReq];
  logic [   NumReq-1:0] new_first;
  logic [   NumReq-1:0] new_last;
  logic [          1:0] new_err       [NumReq];
  logic [     OffW-1:0] new_off       [NumReq];
  logic [    TailW-1:0] new_tail      [NumReq];
  logic [   NumReq-1:0] new_spill;
  logic [   NumReq-1:0] new_eob;
  logic [   NumReq-1:0] new_ok;
  logic [   NumReq-1:0] rd_req;
  logic [   NumReq-1:0] rd_grant;
  logic [ RobAddrW-1:0] rd_addr       [NumReq];
  logic [   NumReq-1:0] beat_first;
  logic [   NumReq-1:0] beat_last;
  logic [          1:0] beat_err      [NumReq];
  logic [     OffW-1:0] beat_off      [NumReq];
  logic [    TailW-1:0] beat_tail     [NumReq];
  logic [   NumReq-1:0] beat_spill;
  logic [   NumReq-1:0] beat_eob;
  logic [    SlotW-1:0] beat_slot     [NumReq];
  logic [   NumReq-1:0] rel;
  logic [     IdxW-1:0] rel_id        [NumReq];
  logic [   NumReq-1:0] rel_hold;
  logic [   NumReq-1:0] drop;
  logic [     IdxW-1:0] drop_id       [NumReq];
  logic [   NumReq-1:0] pop;
  logic [     IdxW-1:0] pop_id        [NumReq];
  logic [   NumReq-1:0] in_flight;
  logic [   NumReq-1:0] split_empty;
  logic [   NumReq-1:0] order_empty;
  logic [   NumReq-1:0] align_empty;
  logic [   NumReq-1:0] held_zero;
  logic [   NumReq-1:0] abort;
  logic [   NumReq-1:0] all_empty;

  // Shared signals
  logic [   NumReq-1:0] alloc_ok;
  logic [     IdxW-1:0] alloc_id;
  logic [   NumReq-1:0] ar_req;
  logic [   NumReq-1:0] ar_gnt;
  logic [  ReqIdxW-1:0] ar_gnt_idx;
  logic                 ar_gnt_valid;
  logic                 ar_in_ready;
  logic [      ArW-1:0] ar_in_data;
  logic [      ArW-1:0] ar_out_data;
  logic                 ar_out_valid;
  logic [   NumReq-1:0] rob_gnt;
  logic [  ReqIdxW-1:0] rob_gnt_idx;
  logic                 rob_gnt_valid;
  logic [    DataW-1:0] rob_rd_data;
  // Reorder-buffer read path: D0 grant, D1 RAM read (registered grant), D2 RAM data rotated
  // and landed in the granted requester's realigner.
  typedef struct packed {
    logic             first;
    logic             last;
    logic [1:0]       err;
    logic [OffW-1:0]  off;
    logic [TailW-1:0] tail;
    logic             spill;
    logic             eob;
    logic [SlotW-1:0] slot;
  } rd_meta_t;

  rd_meta_t                 gnt_meta;
  logic     [ RobAddrW-1:0] gnt_addr;
  logic                     rd1_valid_q;
  logic     [ RobAddrW-1:0] rd1_addr_q;
  logic     [  ReqIdxW-1:0] rd1_idx_q;
  rd_meta_t                 rd1_meta_q;
  logic                     rd2_valid_q;
  logic     [  ReqIdxW-1:0] rd2_idx_q;
  rd_meta_t                 rd2_meta_q;
  logic     [     IdxW-1:0] rd2_id_q;
  logic     [    DataW-1:0] rd2_rot;
  logic     [     CntW-1:0] rcv_cnt     [MaxOut];
  logic     [          1:0] err_resp    [MaxOut];
  logic     [BurstLenW-1:0] err_beat    [MaxOut];

  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    // Abort state: registered where the pulse enters, then held until everything of the
    // requester has drained. Nothing of the requester depends on the pulse in its own cycle:
    // a request taken then is dropped with the queued ones, a beat taken then is delivered.
    assign abort[r] = rd[r].abort;
    assign flush[r] = drain_q[r] || abort_q[r];
    assign in_flight[r] = (rd1_valid_q && (rd1_idx_q == ReqIdxW'(r))) ||
                          (rd2_valid_q && (rd2_idx_q == ReqIdxW'(r)));
    assign all_empty[r] = split_empty[r] && order_empty[r] && align_empty[r] && held_zero[r] &&
                          !in_flight[r];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        abort_q[r] <= 1'b0;
      end else begin
        abort_q[r] <= abort[r];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        drain_q[r] <= 1'b0;
      end else if (abort_q[r] || all_empty[r]) begin
        drain_q[r] <= abort_q[r];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        idle_q[r] <= 1'b1;
      end else begin
        idle_q[r] <= all_empty[r] && !abort[r] && !abort_q[r];
      end
    end

    // ID release port of the requester: the realigner's (a burst's last beat taken) first,
    // the order logic's drops wait for a cycle without it
    assign pop[r]    = rel[r] || drop[r];
    assign pop_id[r] = rel[r] ? rel_id[r] : drop_id[r];

    assign rd[r].idle = idle_q[r];

    amp_rdma_split #(
        .Config(Config)
    ) u_split (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush[r]),
        .req_valid_i (rd[r].req_valid),
        .req_ready_o (rd[r].req_ready),
        .req_addr_i  (rd[r].req_addr),
        .req_len_i   (rd[r].req_len),
        .bst_valid_o (bst_valid[r]),
        .bst_grant_i (bst_grant[r]),
        .bst_addr_o  (bst_addr[r]),
        .bst_nbm1_o  (bst_nbm1[r]),
        .bst_last_o  (bst_last[r]),
        .bst_seq_o   (bst_seq[r]),
        .cancel_i    (cancel[r]),
        .cancel_seq_i(cancel_seq[r]),
        .rng_valid_o (rng_valid[r]),
        .rng_ready_i (rng_ready[r]),
        .rng_off_o   (rng_off[r]),
        .rng_tail_o  (rng_tail[r]),
        .rng_spill_o (rng_spill[r]),
        .empty_o     (split_empty[r])
    );

    amp_rdma_order #(
        .Config(Config)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush[r]),
        .head_valid_i(head_valid[r]),
        .head_id_i   (head_id[r]),
        .head_nbm1_i (head_nbm1[r]),
        .head_seq_i  (head_seq[r]),
        .head_last_i (head_last[r]),
        .head_pop_o  (head_pop[r]),
        .rng_valid_i (rng_valid[r]),
        .rng_ready_o (rng_ready[r]),
        .rng_off_i   (rng_off[r]),
        .rng_tail_i  (rng_tail[r]),
        .rng_spill_i (rng_spill[r]),
        .rcv_cnt_i   (rcv_cnt),
        .err_resp_i  (err_resp),
        .err_beat_i  (err_beat),
        .land_ok_i   (new_ok[r]),
        .rd_req_o    (new_req[r]),
        .rd_grant_i  (new_grant[r]),
        .rd_addr_o   (new_addr[r]),
        .beat_first_o(new_first[r]),
        .beat_last_o (new_last[r]),
        .beat_err_o  (new_err[r]),
        .beat_off_o  (new_off[r]),
        .beat_tail_o (new_tail[r]),
        .beat_spill_o(new_spill[r]),
        .beat_eob_o  (new_eob[r]),
        .drop_hold_i (rel_hold[r]),
        .pop_o       (drop[r]),
        .pop_id_o    (drop_id[r]),
        .cancel_o    (cancel[r]),
        .cancel_seq_o(cancel_seq[r]),
        .empty_o     (order_empty[r])
    );

    amp_rdma_align #(
        .Config(Config)
    ) u_align (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush[r]),
        .new_ok_o    (new_ok[r]),
        .new_req_i   (new_req[r]),
        .new_grant_o (new_grant[r]),
        .new_addr_i  (new_addr[r]),
        .new_first_i (new_first[r]),
        .new_last_i  (new_last[r]),
        .new_err_i   (new_err[r]),
        .new_off_i   (new_off[r]),
        .new_tail_i  (new_tail[r]),
        .new_spill_i (new_spill[r]),
        .new_eob_i   (new_eob[r]),
        .rd_req_o    (rd_req[r]),
        .rd_grant_i  (rd_grant[r]),
        .rd_addr_o   (rd_addr[r]),
        .rd_first_o  (beat_first[r]),
        .rd_last_o   (beat_last[r]),
        .rd_err_o    (beat_err[r]),
        .rd_off_o    (beat_off[r]),
        .rd_tail_o   (beat_tail[r]),
        .rd_spill_o  (beat_spill[r]),
        .rd_eob_o    (beat_eob[r]),
        .rd_slot_o   (beat_slot[r]),
        .land_valid_i(rd2_valid_q && (rd2_idx_q == ReqIdxW'(r))),
        .land_slot_i (rd2_meta_q.slot),
        .land_id_i   (rd2_id_q),
        .land_first_i(rd2_meta_q.first),
        .land_last_i (rd2_meta_q.last),
        .land_err_i  (rd2_meta_q.err),
        .land_off_i  (rd2_meta_q.off),
        .land_tail_i (rd2_meta_q.tail),
        .land_spill_i(rd2_meta_q.spill),
        .land_eob_i  (rd2_meta_q.eob),
        .land_data_i (rd2_rot),
        .rel_o       (rel[r]),
        .rel_id_o    (rel_id[r]),
        .rel_hold_o  (rel_hold[r]),
        .rsp_valid_o (rd[r].rsp_valid),
        .rsp_ready_i (rd[r].rsp_ready),
        .rsp_data_o  (rd[r].rsp_data),
        .rsp_bytes_o (rd[r].rsp_bytes),
        .rsp_last_o  (rd[r].rsp_last),
        .rsp_err_o   (rd[r].rsp_err),
        .empty_o     (align_empty[r])
    );
  end

  // AR issue: one burst a cycle among requesters with a burst and an ID (under the
  // per-requester cap, requesters short of their minimum first, amp_rdma_rob). The issue-order
  // lists have room for every ID, so they never hold a grant back.
  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      ar_req[r] = bst_valid[r] && alloc_ok[r] && ar_in_ready;
    end
    bst_grant = ar_gnt & {NumReq{ar_gnt_valid}};
  end

  amp_arb_rr #(
      .N(NumReq)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .grant_o      (ar_gnt),
      .grant_idx_o  (ar_gnt_idx),
      .grant_valid_o(ar_gnt_valid),
      .accept_i     (ar_gnt_valid)
  );

  // The granted burst, selected by the one-hot grant (an AND-OR, no index decode after the
  // arbiter)
  logic [BeatAddrW-1:0] ar_addr_sel;
  logic [BurstLenW-1:0] ar_nbm1_sel;
  logic [     SeqW-1:0] ar_seq_sel;
  logic                 ar_last_sel;

  always_comb begin
    ar_addr_sel = '0;
    ar_nbm1_sel = '0;
    ar_seq_sel  = '0;
    ar_last_sel = 1'b0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      ar_addr_sel = ar_addr_sel | (bst_addr[r] & {BeatAddrW{ar_gnt[r]}});
      ar_nbm1_sel = ar_nbm1_sel | (bst_nbm1[r] & {BurstLenW{ar_gnt[r]}});
      ar_seq_sel  = ar_seq_sel | (bst_seq[r] & {SeqW{ar_gnt[r]}});
      ar_last_sel = ar_last_sel | (bst_last[r] && ar_gnt[r]);
    end
    ar_in_data = {IdW'(alloc_id), ar_addr_sel, {OffW{1'b0}}, amp_cfg_pkg::AxiLenW'(ar_nbm1_sel)};
  end

  // Issue order: the granted burst joins its requester's list
  amp_rdma_list #(
      .Config(Config),
      .NumReq(NumReq)
  ) u_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (bst_grant),
      .push_id_i   (alloc_id),
      .push_nbm1_i (ar_nbm1_sel),
      .push_seq_i  (ar_seq_sel),
      .push_last_i (ar_last_sel),
      .head_valid_o(head_valid),
      .head_id_o   (head_id),
      .head_nbm1_o (head_nbm1),
      .head_seq_o  (head_seq),
      .head_last_o (head_last),
      .pop_i       (head_pop)
  );

  amp_reg_slice #(
      .Width(ArW)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_gnt_valid),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in_data),
      .out_valid_o(ar_out_valid),
      .out_ready_i(axi.arready),
      .out_data_o (ar_out_data)
  );

  // ARVALID is gated with the reset, whose assertion is asynchronous: no burst can be taken
  // from the moment reset is asserted (AXI specification, reset).
  always_comb begin
    axi.arvalid = ar_out_valid && rst_ni;
    axi.arid    = ar_out_data[ArW-1-:IdW];
    axi.araddr  = ar_out_data[amp_cfg_pkg::AxiLenW+:AddrW];
    axi.arlen   = ar_out_data[amp_cfg_pkg::AxiLenW-1:0];
    axi.arsize  = 3'(OffW);
    axi.arburst = amp_pkg::AxiBurstIncr;
    axi.arcache = ArCache;
    axi.arprot  = ArProt;
    axi.rready  = 1'b1;
  end

  // Reorder buffer and its read arbitration
  amp_arb_rr #(
      .N(NumReq)
  ) u_rob_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rd_req),
      .grant_o      (rob_gnt),
      .grant_idx_o  (rob_gnt_idx),
      .grant_valid_o(rob_gnt_valid),
      .accept_i     (rob_gnt_valid)
  );

  assign rd_grant = rob_gnt & {NumReq{rob_gnt_valid}};

  // D0 -> D1: the grant, its RAM address and the beat's record are registered, so the
  // requesters' order logic and the read arbiter do not reach the address pins of the RAM
  // macros in one cycle. The read follows its grant by one cycle: the burst's ID, whose order
  // logic finished with it at the grant, is released at the earliest in the cycle after and
  // reused by a new burst whose beats arrive cycles later, so the RAM read always precedes
  // the next write at that address.
  always_comb begin
    gnt_meta = '0;
    gnt_addr = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (rob_gnt[r]) begin
        gnt_meta.first = gnt_meta.first | beat_first[r];
        gnt_meta.last  = gnt_meta.last | beat_last[r];
        gnt_meta.err   = gnt_meta.err | beat_err[r];
        gnt_meta.off   = gnt_meta.off | beat_off[r];
        gnt_meta.tail  = gnt_meta.tail | beat_tail[r];
        gnt_meta.spill = gnt_meta.spill | beat_spill[r];
        gnt_meta.eob   = gnt_meta.eob | beat_eob[r];
        gnt_meta.slot  = gnt_meta.slot | beat_slot[r];
        gnt_addr       = gnt_addr | rd_addr[r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
    end else begin
      rd1_valid_q <= rob_gnt_valid;
      rd2_valid_q <= rd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_gnt_valid) begin
      rd1_addr_q <= gnt_addr;
      rd1_idx_q  <= rob_gnt_idx;
      rd1_meta_q <= gnt_meta;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd1_valid_q) begin
      rd2_idx_q  <= rd1_idx_q;
      rd2_meta_q <= rd1_meta_q;
      rd2_id_q   <= rd1_addr_q[RobAddrW-1-:IdxW];
    end
  end

  // D2: byte rotation right by the range's offset (one level per offset bit), shared by all
  // requesters; each realigner merges rotated beats.
  always_comb begin
    rd2_rot = rob_rd_data;
    for (int unsigned k = 0; k < OffW; k++) begin
      if (rd2_meta_q.off[k]) begin
        rd2_rot = (rd2_rot >> (8 * (1 << k))) | (rd2_rot << (DataW - 8 * (1 << k)));
      end
    end
  end

  amp_rdma_rob #(
      .Config(Config),
      .NumReq(NumReq)
  ) u_rob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rvalid_i   (axi.rvalid),
      .rid_i      (axi.rid),
      .rdata_i    (axi.rdata),
      .rresp_i    (axi.rresp),
      .rlast_i    (axi.rlast),
      .alloc_i    (ar_gnt_valid),
      .alloc_req_i(ar_gnt_idx),
      .wait_i     (bst_valid),
      .alloc_id_o (alloc_id),
      .alloc_ok_o (alloc_ok),
      .pop_i      (pop),
      .pop_id_i   (pop_id),
      .rcv_cnt_o  (rcv_cnt),
      .err_resp_o (err_resp),
      .err_beat_o (err_beat),
      .rd_en_i    (rd1_valid_q),
      .rd_addr_i  (rd1_addr_q),
      .rd_data_o  (rob_rd_data),
      .held_zero_o(held_zero)
  );

endmodule
