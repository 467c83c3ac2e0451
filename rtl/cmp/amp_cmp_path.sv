// amp_cmp_path: compression path: segment scheduler, NumLanes compression lanes, each of
//   feeder (with CRC-32/Adler-32), match-search lane, token buffer and encoder, and the
//   Huffman table builder that the lanes share (histograms from the token buffers, code-table
//   results to the encoders).
// Function: takes compress jobs on `job_qm`, reads each segment's source through the lane's
//   read requester rd_dma[l], re-reads the source of blocks stored under huff=auto through
//   reread_dma[l] (each through a gather translator, doc/units/gather.rst) and writes its
//   compressed stream through the lane's output hold (amp_seg_hold: a held segment's stream
//   waits on chip for its final address) to the write requester wr[l]; the scheduler moves
//   spilled segment output through rd_move and wr_move (doc/units/segment_scheduler.rst). Results:
//   err_code (abort, read error, bad gather list, write error or ErrUnsupported), consumed
//   (src_len unless aborted or a read failed), produced (final stream length), checksum
//   (Adler-32 for zlib, CRC-32 otherwise). bank_drops_o[l]: lane l's hash-bank drops.
// Latency: doorbell-independent; job to first read request 2 cycles; see the unit pages.
// Handshakes: job per amp_job_if (abort: the lane's feeder cancels its reads, waits for the
//   read DMA's idle and ends the segment early; the job reports ErrAborted); rd and wr per
//   amp_rd_if and amp_wr_if.
module amp_cmp_path #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config)
) (
    // Clock and synchronous active-low reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Jobs from the queue manager
           amp_job_if.engine                           job_qm,
    // Read-DMA requesters, one per lane (AXI data width): the feeders' source reads
           amp_rd_if.requester                         rd_dma      [NumLanes],
    // Read-DMA requesters, one per lane: the encoders' source re-read (stored under auto)
           amp_rd_if.requester                         reread_dma  [NumLanes],
    // Write-DMA requesters, one per lane (AXI data width)
           amp_wr_if.requester                         wr          [NumLanes],
    // Read-DMA and write-DMA requesters of the scheduler's output mover
           amp_rd_if.requester                         rd_move,
           amp_wr_if.requester                         wr_move,
    // Hash-bank drop counts per lane (running, wrap)
    output logic                  [NumLanes-1:0][31:0] bank_drops_o,
    // A job is in the path
    output logic                                       busy_o,
    // Debug and performance unit: per-lane events, registered (lanes past NumLanes are 0)
    output amp_pkg::amp_cmp_evt_t                      dbg_evt_o,
    // Debug window targets per lane: hash table, histograms, code tables
           amp_dbg_win_if.tgt                          win_hash    [NumLanes],
           amp_dbg_win_if.tgt                          win_hist    [NumLanes],
           amp_dbg_win_if.tgt                          win_codes   [NumLanes],
    // Block-boundary hold and step per lane
           amp_dbg_blk_if.lane                         blk         [NumLanes]
);

  import amp_pkg::*;

  localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config);
  localparam int unsigned NumUnits = 4;
  localparam int unsigned UnitFeeder = 0;
  localparam int unsigned UnitLane = 1;
  localparam int unsigned UnitTokBuf = 2;
  localparam int unsigned UnitEncoder = 3;
  localparam int unsigned CountW = $clog2(W + 1);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_cmp_path: unknown Config");
  end
  if (NumLanes > EvtCmpLanes || W >= (1 << EvtTokW)) begin : gen_check_evt
    $fatal(1, "amp_cmp_path: lanes or lane width exceed the debug event structure");
  end

  // MATCH_LEN_BIN bin of a match length: 3, 4, 5-8, 9-16, 17-32, 33-64, 65-128, 129-258.
  function automatic logic [2:0] len_bin(input logic [TokLenW-1:0] len);
    logic [2:0] bin;
    bin = 3'd7;
    if (len <= TokLenW'(128)) bin = 3'd6;
    if (len <= TokLenW'(64)) bin = 3'd5;
    if (len <= TokLenW'(32)) bin = 3'd4;
    if (len <= TokLenW'(16)) bin = 3'd3;
    if (len <= TokLenW'(8)) bin = 3'd2;
    if (len <= TokLenW'(4)) bin = 3'd1;
    if (len <= TokLenW'(3)) bin = 3'd0;
    return bin;
  endfunction

  // Tokens of a beat that are set in v, as a balanced adder tree (log2(W) levels), not a
  // chain of W conditional increments.
  localparam int unsigned PopLeaves = 1 << $clog2(W);

  function automatic logic [EvtTokW-1:0] popcount(input logic [W-1:0] v);
    logic [2*PopLeaves-1:1][EvtTokW-1:0] node;
    for (int unsigned i = 0; i < PopLeaves; i++) begin
      node[PopLeaves+i] = (i < W) ? EvtTokW'(v[i]) : '0;
    end
    for (int unsigned i = PopLeaves - 1; i >= 1; i--) begin
      node[i] = node[2*i] + node[2*i+1];
    end
    return node[1];
  endfunction

  logic     [             NumLanes-1:0][NumUnits-1:0] seg_valid;
  logic     [             NumLanes-1:0][NumUnits-1:0] seg_ready;
  amp_seg_t [             NumLanes-1:0]               seg_cmd;
  logic     [             NumLanes-1:0]               lane_abort;
  logic     [             NumLanes-1:0]               enc_done_valid;
  logic     [             NumLanes-1:0]               enc_done_ready;
  amp_err_e [             NumLanes-1:0]               enc_done_err;
  logic     [             NumLanes-1:0][        31:0] enc_done_bytes;
  logic     [             NumLanes-1:0]               fd_done;
  amp_err_e [             NumLanes-1:0]               fd_err;
  logic     [             NumLanes-1:0][        31:0] fd_crc;
  logic     [             NumLanes-1:0][        31:0] fd_adler;
  logic     [             NumLanes-1:0][        31:0] fd_bytes;
  logic     [             NumLanes-1:0]               trl_valid;
  logic     [             NumLanes-1:0][        31:0] trl_checksum;
  logic     [             NumLanes-1:0][        31:0] trl_isize;
  logic                                               sched_busy;
  logic     [             NumLanes-1:0]               hold;
  logic     [             NumLanes-1:0]               rel_valid;
  logic     [             NumLanes-1:0]               rel_ready;
  logic     [amp_cfg_pkg::AxiAddrW-1:0]               rel_addr;
  logic     [                     31:0]               rel_cap;

  // Source gather (doc/units/gather.rst): the jobs past the gather table, and the feeders' and
  // encoders' read ports before their gather translators.
  localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config);
  // Output hold per lane (doc/units/segment_scheduler.rst, "Output hold"): 128 KiB (4096 beats
  // of 256 bits) server, 16 KiB (1024 beats of 128 bits) bring-up.
  localparam int unsigned HoldBeats = (Config == amp_cfg_pkg::ConfigServer) ? 4096 : 1024;

  amp_job_if job (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_rd_if #(
      .DataW(DataW)
  ) rd[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_rd_if #(
      .DataW(DataW)
  ) rd_reread[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_seg_sched #(
      .Config(Config)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job             (job),
      .seg_valid_o     (seg_valid),
      .seg_ready_i     (seg_ready),
      .seg_o           (seg_cmd),
      .abort_o         (lane_abort),
      .enc_done_valid_i(enc_done_valid),
      .enc_done_ready_o(enc_done_ready),
      .enc_done_err_i  (enc_done_err),
      .enc_done_bytes_i(enc_done_bytes),
      .fd_done_i       (fd_done),
      .fd_err_i        (fd_err),
      .fd_crc_i        (fd_crc),
      .fd_adler_i      (fd_adler),
      .fd_bytes_i      (fd_bytes),
      .trl_valid_o     (trl_valid),
      .trl_checksum_o  (trl_checksum),
      .trl_isize_o     (trl_isize),
      .hold_o          (hold),
      .rel_valid_o     (rel_valid),
      .rel_ready_i     (rel_ready),
      .rel_addr_o      (rel_addr),
      .rel_cap_o       (rel_cap),
      .mv_rd           (rd_move),
      .mv_wr           (wr_move),
      .busy_o          (sched_busy)
  );

  // Huffman table builder, shared by the lanes: histograms from the token buffers, code-table
  // results to the encoders.
  localparam int unsigned K = amp_cfg_pkg::hist_bins_per_beat(Config);

  amp_hist_if #(
      .K(K)
  ) hist[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_htab_if #(
      .K(K)
  ) htab[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  logic huff_busy;

  amp_huff_builder #(
      .Config(Config)
  ) u_huff (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hist  (hist),
      .htab  (htab),
      .busy_o(huff_busy)
  );

  assign busy_o = sched_busy || huff_busy;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    amp_seg_if seg_fd (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    amp_seg_if seg_ln (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    amp_seg_if seg_tb (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    amp_seg_if seg_enc (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    amp_strm_if #(
        .Bytes(W),
        .UserW(1)
    ) lane_in (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    amp_tok_if #(
        .N(W)
    ) lane_tok (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );

    // Literal tokens of a stored segment, feeder to token buffer.
    amp_tok_if #(
        .N(W)
    ) lit_tok (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    // Token rows and block records, token buffer to encoder.
    amp_tok_row_if #(
        .N(W)
    ) tb_rows (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );

    // Command fork: one copy of the lane's command per unit.
    assign seg_fd.valid              = seg_valid[l][UnitFeeder];
    assign seg_fd.seg                = seg_cmd[l];
    assign seg_ready[l][UnitFeeder]  = seg_fd.ready;
    assign seg_ln.valid              = seg_valid[l][UnitLane];
    assign seg_ln.seg                = seg_cmd[l];
    assign seg_ready[l][UnitLane]    = seg_ln.ready;
    assign seg_tb.valid              = seg_valid[l][UnitTokBuf];
    assign seg_tb.seg                = seg_cmd[l];
    assign seg_ready[l][UnitTokBuf]  = seg_tb.ready;
    assign seg_enc.valid             = seg_valid[l][UnitEncoder];
    assign seg_enc.seg               = seg_cmd[l];
    assign seg_ready[l][UnitEncoder] = seg_enc.ready;

    logic              fd_busy;
    logic              lane_busy;
    logic              tb_busy;
    logic              enc_busy;
    logic [CountW-1:0] lane_drops;
    logic              lane_stall;
    logic              unused_lane_status;

    // Unit status outputs kept for the debug unit; not used in the path itself.
    assign unused_lane_status = ^{fd_busy, lane_busy, tb_busy, enc_busy};

    // The encoder's write requester, before the output hold.
    amp_wr_if #(
        .DataW(DataW)
    ) enc_wr (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    logic hold_held;
    logic hold_spill;

    // Block-boundary hold of the lane. The token buffer stops at the boundary; the lane reads
    // held only once its encoder has also finished every block it has taken (idle, or waiting
    // for the next block's record or a stored segment's first row): otherwise HALTED would
    // rise while the encoder still codes and writes the block before the boundary, and after
    // the step of a job's last block before its result is reported. The token buffer keeps its
    // own held for its step gate, histogram window and checker; busy is the token buffer's.
    amp_dbg_blk_if tb_blk (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
    );
    logic enc_blk_wait;

    assign tb_blk.hold = blk[l].hold;
    assign tb_blk.step = blk[l].step;
    assign blk[l].held = tb_blk.held && enc_blk_wait;
    assign blk[l].busy = tb_blk.busy;

    amp_feeder #(
        .Config(Config)
    ) u_feeder (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .seg       (seg_fd),
        .abort_i   (lane_abort[l]),
        .rd        (rd[l]),
        .strm      (lane_in),
        .lit       (lit_tok),
        .done_o    (fd_done[l]),
        .done_err_o(fd_err[l]),
        .crc_o     (fd_crc[l]),
        .adler_o   (fd_adler[l]),
        .bytes_o   (fd_bytes[l]),
        .busy_o    (fd_busy)
    );

    amp_match_lane #(
        .Config(Config)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .seg         (seg_ln),
        .strm        (lane_in),
        .tok         (lane_tok),
        .drop_count_o(lane_drops),
        .bank_drops_o(bank_drops_o[l]),
        .busy_o      (lane_busy),
        .stall_o     (lane_stall),
        .win_hash    (win_hash[l])
    );

    amp_tok_buf #(
        .Config(Config)
    ) u_tok_buf (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .seg     (seg_tb),
        .tok     (lane_tok),
        .lit     (lit_tok),
        .rows    (tb_rows),
        .hist    (hist[l]),
        .dbg_blk (tb_blk),
        .win_hist(win_hist[l]),
        .busy_o  (tb_busy)
    );

    // Trailer: the scheduler's values for the lane (the feeder's checksums for a whole job,
    // the combined ones for a job's last segment); a segment's tokens exist only after the
    // feeder took the segment, so the encoder never sees the previous segment's values.
    amp_encoder #(
        .Config(Config)
    ) u_encoder (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .seg           (seg_enc),
        .rows          (tb_rows),
        .htab          (htab[l]),
        .rd            (rd_reread[l]),
        .trl_valid_i   (trl_valid[l]),
        .trl_checksum_i(trl_checksum[l]),
        .trl_isize_i   (trl_isize[l]),
        .wr            (enc_wr),
        .done_valid_o  (enc_done_valid[l]),
        .done_ready_i  (enc_done_ready[l]),
        .done_err_o    (enc_done_err[l]),
        .done_bytes_o  (enc_done_bytes[l]),
        .busy_o        (enc_busy),
        .blk_wait_o    (enc_blk_wait),
        .win           (win_codes[l])
    );

    // Output hold (doc/units/segment_scheduler.rst, "Output hold"): a segment whose offset is
    // not yet known keeps its stream on chip until the release. A read error of the lane's own
    // segment spills it at once, so that the segment ends and the job layer stops the job's
    // other lanes without waiting for the release.
    logic unused_hold_status;
    logic hold_abort;

    assign hold_abort = lane_abort[l] || (fd_done[l] && (fd_err[l] != ErrNone));

    amp_seg_hold #(
        .DataW(DataW),
        .Depth(HoldBeats)
    ) u_hold (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .up         (enc_wr),
        .dn         (wr[l]),
        .hold_i     (hold[l]),
        .abort_i    (hold_abort),
        .rel_valid_i(rel_valid[l]),
        .rel_ready_o(rel_ready[l]),
        .rel_addr_i (rel_addr),
        .rel_cap_i  (rel_cap),
        .held_o     (hold_held),
        .spill_o    (hold_spill)
    );

    assign unused_hold_status = ^{hold_held, hold_spill};

    // Debug events of the lane, from the handshakes between its units (debug_perf.rst).
    amp_cmp_lane_evt_t evt_d;
    amp_cmp_lane_evt_t evt_q;

    // Per token of the beat: taken, a match, and the match's length bin (one-hot); each count
    // is a popcount of one of these vectors.
    logic [W-1:0] tok_take;
    logic [W-1:0] tok_is_match;
    logic [W-1:0] tok_is_lit;
    logic [EvtLenBins-1:0][W-1:0] tok_in_bin;

    always_comb begin
      tok_in_bin = '0;
      for (int unsigned t = 0; t < W; t++) begin
        tok_take[t] = lane_tok.valid && lane_tok.ready && (CountW'(t) < lane_tok.count);
        tok_is_match[t] = tok_take[t] && lane_tok.tok[t].is_match;
        tok_is_lit[t] = tok_take[t] && !lane_tok.tok[t].is_match;
        tok_in_bin[len_bin(lane_tok.tok[t].len_lit)][t] = tok_is_match[t];
      end
    end

    always_comb begin
      evt_d = '0;
      if (lane_in.valid && lane_in.ready && !lane_in.user[0]) begin
        evt_d.bytes_in = EvtBytesW'(lane_in.bytes);
      end
      if (wr[l].dat_valid && wr[l].dat_ready) evt_d.bytes_out = EvtBytesW'(wr[l].dat_bytes);
      evt_d.tok_match = popcount(tok_is_match);
      evt_d.tok_lit   = popcount(tok_is_lit);
      for (int unsigned b = 0; b < EvtLenBins; b++) begin
        evt_d.len_bin[b] = popcount(tok_in_bin[b]);
      end
      evt_d.bank_drops = EvtTokW'(lane_drops);
      if (htab[l].valid && htab[l].ready && htab[l].kind == HtabInfo) begin
        evt_d.blk_stored  = (htab[l].choice == HuffStored);
        evt_d.blk_fixed   = (htab[l].choice == HuffFixed);
        evt_d.blk_dynamic = (htab[l].choice == HuffDynamic);
      end
      evt_d.stall[0] = lane_in.valid && !lane_in.ready;
      evt_d.stall[1] = lane_stall;
      evt_d.stall[2] = lane_tok.valid && !lane_tok.ready;
      evt_d.stall[3] = tb_rows.row_valid && !tb_rows.row_ready;
      evt_d.stall[4] = htab[l].valid && !htab[l].ready;
      evt_d.stall[5] = wr[l].dat_valid && !wr[l].dat_ready;
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        evt_q <= '0;
      end else begin
        evt_q <= evt_d;
      end
    end

    assign dbg_evt_o[l] = evt_q;
  end

  for (genvar l = NumLanes; l < EvtCmpLanes; l++) begin : gen_no_lane_evt
    assign dbg_evt_o[l] = '0;
  end

  // -------------------------------------------------------------------------------------------
  // Source gather: one translator per feeder and per encoder re-read, loaded with the job's
  // gather information when the unit takes the segment command.
  // -------------------------------------------------------------------------------------------
  logic                            [2*NumLanes-1:0]                          gth_take;
  logic                            [2*NumLanes-1:0][amp_pkg::CacheSlotW-1:0] gth_slot;
  amp_gather_pkg::amp_gather_cfg_t [2*NumLanes-1:0]                          gth_cfg;
  logic                            [2*NumLanes-1:0]                          gth_err;

  amp_gather_jobs #(
      .NumReq(2 * NumLanes)
  ) u_gather_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .job_in (job_qm),
      .job_out(job),
      .take_i (gth_take),
      .slot_i (gth_slot),
      .cfg_o  (gth_cfg),
      .gerr_i (gth_err)
  );

  for (genvar l = 0; l < NumLanes; l++) begin : gen_gather
    assign gth_take[l] = seg_valid[l][UnitFeeder] && seg_ready[l][UnitFeeder];
    assign gth_take[NumLanes+l] = seg_valid[l][UnitEncoder] && seg_ready[l][UnitEncoder];
    assign gth_slot[l] = seg_cmd[l].tag.slot;
    assign gth_slot[NumLanes+l] = seg_cmd[l].tag.slot;

    amp_gather #(
        .DataW(DataW)
    ) u_gather_fd (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_load_i  (gth_take[l]),
        .cfg_i       (gth_cfg[l]),
        .up          (rd[l]),
        .dn          (rd_dma[l]),
        .gather_err_o(gth_err[l])
    );

    amp_gather #(
        .DataW(DataW)
    ) u_gather_rr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_load_i  (gth_take[NumLanes+l]),
        .cfg_i       (gth_cfg[NumLanes+l]),
        .up          (rd_reread[l]),
        .dn          (reread_dma[l]),
        .gather_err_o(gth_err[NumLanes+l])
    );
  end

endmodule
