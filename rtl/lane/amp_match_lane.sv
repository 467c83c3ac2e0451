// amp_match_lane: match-search lane and match selector of one compression lane.
// Function: takes a segment's P + S bytes, one window of W bytes a beat, and emits its LZ77
//   tokens as doc/compressed_output.rst defines them: hash of every position (amp_lane_hash),
//   per-bank owner selection, shared reads and bank-indexed steering (amp_lane_bank_arb),
//   bucket RAMs read and written in one cycle (amp_lane_table), candidate compare
//   (amp_lane_compare), selection with lazy evaluation and extension through the history
//   (amp_match_sel, amp_lane_history). A segment's first window starts its table epoch.
// Latency: window k's tokens are on tok 16 cycles after the beat of window k+2 is taken; the
//   last window's tokens 18 cycles after the last beat is taken (three drain steps); two
//   cycles more where the output FIFO is in RAM (server lanes).
// Throughput: one window a cycle. Handshakes: seg, strm and tok are AXI-style. The pipeline
//   never stalls: a window leaves the input register only with a credit of the output FIFO,
//   which holds a beat for every window in flight, so tok.ready only delays the tokens. seg is
//   taken once the previous segment has left the input register. win_hash reads the hash
//   table in cycles when no window uses its read port (amp_dbg_win_if).
module amp_match_lane #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned DropW = $clog2(W + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Segment command
           amp_seg_if.dst                 seg,
    // Input bytes, one window a beat (priming bytes first)
           amp_strm_if.dst                strm,
    // Selected tokens
           amp_tok_if.src                 tok,
    // Bank-conflict drops: a cycle's count and the running count that includes it (both
    // registered; the running count wraps and is cleared by reset only)
    output logic              [DropW-1:0] drop_count_o,
    output logic              [     31:0] bank_drops_o,
    // A segment is open or tokens are still in the lane
    output logic                          busy_o,
    // Search-stage stall: an input window waits and the lane has no output credit for it
    output logic                          stall_o,
    // Debug window: hash-table words (layout in doc/units/match_search_lane.rst)
           amp_dbg_win_if.tgt             win_hash
);

  localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config);
  localparam int unsigned HE = amp_cfg_pkg::hash_entries(Config);
  localparam int unsigned Win = amp_cfg_pkg::window_bytes(Config);
  localparam int unsigned BankW = $clog2(NB);
  localparam int unsigned RowW = $clog2(HE) - BankW;
  localparam int unsigned PosW = amp_pkg::LanePosW;
  localparam int unsigned OffW = $clog2(W);
  localparam int unsigned WordW = $clog2(Win / W);
  localparam int unsigned LenW = $clog2(W + 1);
  localparam int unsigned SlotBytes = W + 1;
  localparam int unsigned MlenW = $clog2(SlotBytes + 1);
  localparam int unsigned DistW = amp_pkg::TokDistW;
  localparam int unsigned CountW = $clog2(W + 1);
  localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1);
  localparam int unsigned BeatW = W * amp_pkg::TokW + CountW + InBytesW + 1;
  // Credit loop of the output FIFO, in cycles from the shift that makes a window a job to the
  // cycle its returned credit can be taken again: the credit register (1), job register to
  // the selector's input (H1, H2, A, B, C1, C2, C3: 7, and the compare's output register: 1),
  // the selector's wait for the next window (1), S0 to S5 (5), the FIFO from write to read
  // (FifoLatency) and the credit register again (1). A FIFO of that depth takes one window
  // every cycle. Storage past amp_pkg::FlopArrayMaxBits goes into a RAM (amp_fifo_ram, three
  // cycles from write to read, server lanes); below it the FIFO is flops (one cycle).
  localparam int unsigned FifoLoopCycles = 1 + 7 + 1 + 1 + 5 + 1;
  localparam bit FifoInRam = ((FifoLoopCycles + 3) * BeatW > amp_pkg::FlopArrayMaxBits);
  localparam int unsigned FifoLatency = FifoInRam ? 3 : 1;
  localparam int unsigned FifoDepth = FifoLoopCycles + FifoLatency;
  localparam int unsigned FifoLevelW = $clog2(FifoDepth + 1);
  localparam int unsigned SlotW = 1 + PosW + SlotBytes * 8;
  // Segments in flight at once: one in the input register, the others in the pipeline behind
  // it (a segment spends at least four cycles in the input register)
  localparam int unsigned SegsMax = 7;
  localparam int unsigned SegCntW = $clog2(SegsMax + 1);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_match_lane: unknown Config");
  end
  if ((W & (W - 1)) != 0 || W < 4) begin : gen_check_w
    $fatal(1, "amp_match_lane: W must be a power of two of at least 4");
  end
  if (strm.Bytes != W || tok.N != W) begin : gen_check_if
    $fatal(1, "amp_match_lane: strm must carry W bytes a beat and tok W tokens a beat");
  end
  // Positions run from 0 to the end of the last window of the longest segment with the most
  // priming, rounded up to a whole window.
  localparam longint unsigned PosSpan =
      64'(amp_pkg::SegBytesMax) + 64'(amp_pkg::MaxPrimeBytes) + 64'(W);
  if ((64'(1) << PosW) < PosSpan) begin : gen_check_pos
    $fatal(1, "amp_match_lane: LanePosW too small for the longest segment and its priming");
  end

  // ---------------------------------------------------------------------------------------
  // Output FIFO and its credits. Every window that becomes a job takes a credit and pushes
  // exactly one beat at S5 (one with no token too); the FIFO's read side drops the beats with
  // no token except the segment's last. So the FIFO never overflows and no stage waits.
  // ---------------------------------------------------------------------------------------
  logic                               beat_valid;
  amp_pkg::amp_tok_t [         W-1:0] beat_tok;
  logic              [    CountW-1:0] beat_count;
  logic              [  InBytesW-1:0] beat_in_bytes;
  logic                               beat_last;
  logic              [     BeatW-1:0] fifo_rd_data;
  logic                               fifo_rd_valid;
  logic                               fifo_rd_ready;
  logic                               fifo_wr_ready;
  logic              [FifoLevelW-1:0] fifo_level;
  logic                               head_empty;
  logic                               credit_take;
  logic                               credit_give;
  logic                               credit_avail;
  logic              [FifoLevelW-1:0] credit_count;

  if (FifoInRam) begin : gen_fifo_ram
    amp_fifo_ram #(
        .Width(BeatW),
        .Depth(FifoDepth)
    ) u_out_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .wr_valid_i(beat_valid),
        .wr_ready_o(fifo_wr_ready),
        .wr_data_i ({beat_last, beat_in_bytes, beat_count, beat_tok}),
        .rd_valid_o(fifo_rd_valid),
        .rd_ready_i(fifo_rd_ready),
        .rd_data_o (fifo_rd_data),
        .level_o   (fifo_level)
    );
  end else begin : gen_fifo_flop
    amp_fifo_sync #(
        .Width(BeatW),
        .Depth(FifoDepth)
    ) u_out_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .wr_valid_i(beat_valid),
        .wr_ready_o(fifo_wr_ready),
        .wr_data_i ({beat_last, beat_in_bytes, beat_count, beat_tok}),
        .rd_valid_o(fifo_rd_valid),
        .rd_ready_i(fifo_rd_ready),
        .rd_data_o (fifo_rd_data),
        .level_o   (fifo_level)
    );
  end

  assign {tok.last, tok.in_bytes, tok.count, tok.tok} = fifo_rd_data;

  always_comb begin
    head_empty    = (tok.count == '0) && !tok.last;
    tok.valid     = fifo_rd_valid && !head_empty;
    fifo_rd_ready = tok.ready || head_empty;
    credit_give   = fifo_rd_valid && fifo_rd_ready;
  end

  amp_credit_cnt #(
      .MaxCredits(FifoDepth)
  ) u_out_credits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (credit_take),
      .give_i (credit_give),
      .avail_o(credit_avail),
      .count_o(credit_count)
  );

  // ---------------------------------------------------------------------------------------
  // Segment control
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StDrain
  } lane_state_e;

  lane_state_e               state_q;
  lane_state_e               state_d;
  logic        [        1:0] drain_q;
  logic        [        1:0] drain_d;
  logic                      seg_fire;
  logic                      beat_fire;
  logic                      shift;
  logic                      shift_ok;
  logic                      drain_step;
  logic        [SegCntW-1:0] seg_cnt_q;
  logic        [SegCntW-1:0] seg_cnt_d;
  logic                      dflt_q;
  logic        [       15:0] prime_q;
  logic                      drain_end;
  logic                      lane_idle;
  logic                      table_ready;

  // A window exists even when it holds no byte (an empty last beat); the end marker does not.
  // fw_exists_q[1] set: the next shift makes window k+1 a job, which needs an output credit.
  logic        [        2:0] fw_exists_q;
  logic        [        2:0] fw_exists_d;

  // A segment is taken as soon as the previous one has left the input register (its last
  // windows follow it down the pipeline); the segment count limits how many are in flight.
  always_comb begin
    lane_idle   = (state_q == StIdle) && (seg_cnt_q == '0);
    seg.ready   = (state_q == StIdle) && table_ready && (seg_cnt_q != SegCntW'(SegsMax));
    seg_fire    = seg.valid && seg.ready;
    shift_ok    = !fw_exists_q[1] || credit_avail;
    strm.ready  = (state_q == StRun) && shift_ok;
    beat_fire   = strm.valid && strm.ready;
    drain_step  = (state_q == StDrain) && shift_ok;
    shift       = beat_fire || drain_step;
    drain_end   = drain_step && (drain_q == 2'd2);
    credit_take = shift && fw_exists_q[1];
    stall_o     = strm.valid && (state_q == StRun) && !shift_ok;
  end

  always_comb begin
    state_d = state_q;
    drain_d = drain_q;
    unique case (state_q)
      // Waiting for a segment command; the previous segment has left the input register
      StIdle: begin
        if (seg_fire) state_d = StRun;
      end
      // Taking beats until the one with last
      StRun: begin
        drain_d = '0;
        if (beat_fire && strm.last) state_d = StDrain;
      end
      // Three shifts without input: the last windows become jobs, then the end marker
      StDrain: begin
        if (drain_step) begin
          drain_d = drain_q + 1'b1;
          if (drain_end) state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  // Segments in the lane: from the segment command to the push of the segment's last beat
  always_comb begin
    seg_cnt_d = seg_cnt_q + SegCntW'(seg_fire) - SegCntW'(beat_valid && beat_last);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      drain_q   <= '0;
      seg_cnt_q <= '0;
    end else begin
      state_q   <= state_d;
      drain_q   <= drain_d;
      seg_cnt_q <= seg_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_fire) begin
      dflt_q  <= (seg.seg.level == amp_pkg::LevelDefault);
      prime_q <= seg.seg.prime_len;
    end
  end

  assign busy_o = (state_q != StIdle) || (seg_cnt_q != '0) || (fifo_level != '0);

  // ---------------------------------------------------------------------------------------
  // F: three-window shift register (index 0 = window k, 1 = k+1, 2 = k+2)
  // ---------------------------------------------------------------------------------------
  logic [     2:0][W-1:0][7:0] fw_bytes_q;
  logic [     2:0][W-1:0][7:0] fw_bytes_d;
  logic [     2:0][W-1:0]      fw_bvalid_q;
  logic [     2:0][W-1:0]      fw_bvalid_d;
  logic [   W-1:0][  7:0]      beat_bytes;
  logic [   W-1:0]             beat_bvalid;
  logic                        job_v_q;
  logic                        job_v_d;
  logic                        job_end_q;
  logic [PosW-1:0]             job_pos_q;
  logic                        job_first_q;
  logic [    15:0]             job_prime_q;
  logic                        job_dflt_q;
  logic [PosW-1:0]             next_pos_q;
  logic [PosW-1:0]             next_pos_d;

  always_comb begin
    fw_exists_d = {beat_fire, fw_exists_q[2], fw_exists_q[1]};
  end

  // Bytes at or past E are invalid and stored as 0x00.
  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      beat_bvalid[i] = beat_fire && (CountW'(i) < strm.bytes);
      beat_bytes[i]  = beat_bvalid[i] ? strm.data[i*8+:8] : 8'h00;
    end
    fw_bytes_d  = {beat_bytes, fw_bytes_q[2], fw_bytes_q[1]};
    fw_bvalid_d = {beat_bvalid, fw_bvalid_q[2], fw_bvalid_q[1]};
    job_v_d     = shift && (fw_exists_q[1] || drain_end);
    next_pos_d  = next_pos_q + ((job_v_d && !drain_end) ? PosW'(W) : '0);
  end

  // The previous segment's end marker may still be in job_v_q when the next segment command
  // is taken; it leaves in that cycle, as every job does.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fw_exists_q <= '0;
      job_v_q     <= 1'b0;
      next_pos_q  <= '0;
    end else begin
      if (seg_fire) begin
        fw_exists_q <= '0;
        next_pos_q  <= '0;
      end else begin
        if (shift) fw_exists_q <= fw_exists_d;
        next_pos_q <= next_pos_d;
      end
      job_v_q <= job_v_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fw_bvalid_q <= '0;
    end else if (seg_fire) begin
      fw_bvalid_q <= '0;
    end else if (shift) begin
      fw_bvalid_q <= fw_bvalid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) fw_bytes_q <= fw_bytes_d;
  end

  always_ff @(posedge clk_i) begin
    if (job_v_d) begin
      job_end_q   <= drain_end;
      job_pos_q   <= next_pos_q;
      job_first_q <= (next_pos_q == '0) && !drain_end;
      job_prime_q <= prime_q;
      job_dflt_q  <= dflt_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Window context beside the search stages. Index 0 = H1, 1 = H2, 2 = A, 3 = B (bank
  // request registers), 4 = C1 (read data), 5 = C2, 6 = C3, 7 = the compare's output
  // (selector input). Each index loads when its window arrives (its valid bit's set), so no
  // enable reaches more than one stage. The bytes of windows k .. k+2 and the position travel
  // to C1; from C2 on only window k's bytes.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CtxStages = 8;
  localparam int unsigned CtxC1 = 4;
  localparam int unsigned CtxNarrow = CtxStages - CtxC1 - 1;

  logic [CtxStages-1:0]                sv_q;
  logic [CtxStages-1:0]                sv_load;
  logic [      CtxC1:0][ 3*W-1:0][7:0] cx_bytes_q;
  logic [      CtxC1:0][ 3*W-1:0]      cx_bvalid_q;
  logic [      CtxC1:0][PosW-1:0]      cx_pos_q;
  logic [CtxNarrow-1:0][   W-1:0][7:0] nx_bytes_q;
  logic [CtxNarrow-1:0][   W-1:0]      nx_bvalid_q;
  logic [CtxStages-1:0]                sx_end_q;
  logic [CtxStages-1:0]                sx_first_q;
  logic [CtxStages-1:0][    15:0]      sx_prime_q;
  logic [CtxStages-1:0]                sx_dflt_q;

  assign sv_load = {sv_q[CtxStages-2:0], job_v_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sv_q <= '0;
    end else begin
      sv_q <= sv_load;
    end
  end

  for (genvar i = 0; i < CtxStages; i++) begin : gen_ctx
    always_ff @(posedge clk_i) begin
      if (sv_load[i]) begin
        sx_end_q[i]   <= (i == 0) ? job_end_q : sx_end_q[i-1];
        sx_first_q[i] <= (i == 0) ? job_first_q : sx_first_q[i-1];
        sx_prime_q[i] <= (i == 0) ? job_prime_q : sx_prime_q[i-1];
        sx_dflt_q[i]  <= (i == 0) ? job_dflt_q : sx_dflt_q[i-1];
      end
    end
    if (i == 0) begin : gen_wide_first
      always_ff @(posedge clk_i) begin
        if (sv_load[i]) begin
          cx_bytes_q[i]  <= fw_bytes_q;
          cx_bvalid_q[i] <= fw_bvalid_q;
          cx_pos_q[i]    <= job_pos_q;
        end
      end
    end else if (i <= CtxC1) begin : gen_wide
      always_ff @(posedge clk_i) begin
        if (sv_load[i]) begin
          cx_bytes_q[i]  <= cx_bytes_q[i-1];
          cx_bvalid_q[i] <= cx_bvalid_q[i-1];
          cx_pos_q[i]    <= cx_pos_q[i-1];
        end
      end
    end else if (i == CtxC1 + 1) begin : gen_narrow_first
      always_ff @(posedge clk_i) begin
        if (sv_load[i]) begin
          nx_bytes_q[i-CtxC1-1]  <= cx_bytes_q[CtxC1][W-1:0];
          nx_bvalid_q[i-CtxC1-1] <= cx_bvalid_q[CtxC1][W-1:0];
        end
      end
    end else begin : gen_narrow
      always_ff @(posedge clk_i) begin
        if (sv_load[i]) begin
          nx_bytes_q[i-CtxC1-1]  <= nx_bytes_q[i-CtxC1-2];
          nx_bvalid_q[i-CtxC1-1] <= nx_bvalid_q[i-CtxC1-2];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // H1, H2: hash
  // ---------------------------------------------------------------------------------------
  logic                    h2_v;
  logic [W-1:0]            h2_hashed;
  logic [W-1:0][BankW-1:0] h2_bank;
  logic [W-1:0][ RowW-1:0] h2_row;

  // Hashed positions: q + 4 <= E at level default (four-byte hash), q + 3 <= E at level fast
  // (three-byte hash), that is the position's fourth or third byte is valid.
  logic [W-1:0]            hash_ok;

  assign hash_ok = job_dflt_q ? {fw_bvalid_q[1][2:0], fw_bvalid_q[0][W-1:3]} :
                                {fw_bvalid_q[1][1:0], fw_bvalid_q[0][W-1:2]};

  amp_lane_hash #(
      .Config(Config)
  ) u_hash (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(job_v_q),
      .four_i     (job_dflt_q),
      .bytes_i    ({fw_bytes_q[1][2:0], fw_bytes_q[0]}),
      .hashed_i   (hash_ok),
      .job_valid_o(h2_v),
      .hashed_o   (h2_hashed),
      .bank_o     (h2_bank),
      .row_o      (h2_row)
  );

  // ---------------------------------------------------------------------------------------
  // A: owner selection and bank-indexed steering
  // ---------------------------------------------------------------------------------------
  logic [   NB-1:0]            a_req;
  logic [   NB-1:0][ RowW-1:0] a_row;
  logic [   NB-1:0][ OffW-1:0] a_off;
  logic [    W-1:0]            a_lookup;
  logic [    W-1:0][BankW-1:0] a_lookup_bank;
  logic [DropW-1:0]            a_drop;

  amp_lane_bank_arb #(
      .Config(Config)
  ) u_bank_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (h2_v),
      .hashed_i     (h2_hashed),
      .bank_i       (h2_bank),
      .row_i        (h2_row),
      .req_o        (a_req),
      .req_row_o    (a_row),
      .req_off_o    (a_off),
      .lookup_o     (a_lookup),
      .lookup_bank_o(a_lookup_bank),
      .drop_count_o (a_drop)
  );

  // ---------------------------------------------------------------------------------------
  // B: bank request registers (in the table, beside each bank's RAM); the RAMs read in B.
  // C1-C3: compare. The look-up fields of the positions travel from A to C1.
  // ---------------------------------------------------------------------------------------
  logic [   1:0][W-1:0]            lk_lookup_q;
  logic [   1:0][W-1:0][BankW-1:0] lk_bank_q;
  logic [NB-1:0]                   t_req;
  logic [NB-1:0][  1:0][SlotW-1:0] t_slot;

  amp_lane_table #(
      .Config(Config)
  ) u_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .idle_i     (lane_idle),
      .ready_o    (table_ready),
      .seg_start_i(seg_fire),
      .first_i    (sv_q[3] && sx_first_q[3]),
      .req_i      (a_req),
      .req_row_i  (a_row),
      .req_off_i  (a_off),
      .win_pos_i  (cx_pos_q[CtxC1]),
      .win_bytes_i(cx_bytes_q[CtxC1]),
      .rd_req_o   (t_req),
      .rd_slot_o  (t_slot),
      .win        (win_hash)
  );

  always_ff @(posedge clk_i) begin
    if (sv_q[2]) begin
      lk_lookup_q[0] <= a_lookup;
      lk_bank_q[0]   <= a_lookup_bank;
    end
    if (sv_q[3]) begin
      lk_lookup_q[1] <= lk_lookup_q[0];
      lk_bank_q[1]   <= lk_bank_q[0];
    end
  end

  logic [W-1:0][ LenW-1:0] c3_len;
  logic [W-1:0][MlenW-1:0] c3_mlen;
  logic [W-1:0]            c3_ext;
  logic [W-1:0][DistW-1:0] c3_dist;

  amp_lane_compare #(
      .Config(Config)
  ) u_compare (
      .clk_i        (clk_i),
      .valid_i      (sv_q[CtxC1]),
      .c2_valid_i   (sv_q[CtxC1+1]),
      .c3_valid_i   (sv_q[CtxC1+2]),
      .rd_req_i     (t_req),
      .rd_slot_i    (t_slot),
      .base_pos_i   (cx_pos_q[CtxC1]),
      .ctx_i        (cx_bytes_q[CtxC1]),
      .ctx_valid_i  (cx_bvalid_q[CtxC1]),
      .lookup_i     (lk_lookup_q[1]),
      .lookup_bank_i(lk_bank_q[1]),
      .len_o        (c3_len),
      .mlen_o       (c3_mlen),
      .ext_o        (c3_ext),
      .dist_o       (c3_dist)
  );

  // ---------------------------------------------------------------------------------------
  // Selector and history
  // ---------------------------------------------------------------------------------------
  logic                  hist_wr_en;
  logic [WordW-1:0]      hist_wr_word;
  logic [    W-1:0][7:0] hist_wr_data;
  logic                  hist_rd_en;
  logic [WordW-1:0]      hist_rd_word;
  logic [  2*W-1:0][7:0] hist_pair;

  amp_match_sel #(
      .Config(Config)
  ) u_sel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .win_valid_i    (sv_q[CtxStages-1]),
      .win_end_i      (sx_end_q[CtxStages-1]),
      .win_first_i    (sx_first_q[CtxStages-1]),
      .win_prime_i    (sx_prime_q[CtxStages-1]),
      .win_dflt_i     (sx_dflt_q[CtxStages-1]),
      .win_len_i      (c3_len),
      .win_mlen_i     (c3_mlen),
      .win_ext_i      (c3_ext),
      .win_dist_i     (c3_dist),
      .win_bytes_i    (nx_bytes_q[CtxNarrow-1]),
      .win_bvalid_i   (nx_bvalid_q[CtxNarrow-1]),
      .hist_wr_en_o   (hist_wr_en),
      .hist_wr_word_o (hist_wr_word),
      .hist_wr_data_o (hist_wr_data),
      .hist_rd_en_o   (hist_rd_en),
      .hist_rd_word_o (hist_rd_word),
      .hist_pair_i    (hist_pair),
      .beat_valid_o   (beat_valid),
      .beat_tok_o     (beat_tok),
      .beat_count_o   (beat_count),
      .beat_in_bytes_o(beat_in_bytes),
      .beat_last_o    (beat_last)
  );

  amp_lane_history #(
      .Config(Config)
  ) u_history (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (hist_wr_en),
      .wr_word_i(hist_wr_word),
      .wr_data_i(hist_wr_data),
      .rd_en_i  (hist_rd_en),
      .rd_word_i(hist_rd_word),
      .rd_pair_o(hist_pair)
  );

  // ---------------------------------------------------------------------------------------
  // Bank-drop counters
  // ---------------------------------------------------------------------------------------
  // Both outputs are registered from the same count (0 in a cycle without a window), so in
  // every cycle bank_drops_o already holds the drop_count_o of that cycle.
  logic [DropW-1:0] drop_count_q;
  logic [     31:0] bank_drops_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
      bank_drops_q <= '0;
    end else begin
      drop_count_q <= a_drop;
      bank_drops_q <= bank_drops_q + 32'(a_drop);
    end
  end

  assign drop_count_o = drop_count_q;
  assign bank_drops_o = bank_drops_q;

  // Fields of the segment command and stream that this unit does not use: the lane counts
  // positions itself (so strm.user is redundant) and takes E from the stream. The FIFO's
  // write ready is always high when a beat is pushed (the credits guarantee room); the
  // credit count is only for the checker.
  logic unused_inputs;
  assign unused_inputs = ^{
    fifo_wr_ready,
    credit_count,
    fw_exists_q[0],
    seg.seg.tag,
    seg.seg.format,
    seg.seg.huff,
    seg.seg.first,
    seg.seg.last,
    seg.seg.seg_len,
    seg.seg.src_addr,
    seg.seg.dst_addr,
    seg.seg.dst_cap,
    strm.user
  };

endmodule
