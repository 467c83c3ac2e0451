// amp_seg_job: one entry of the segment scheduler's job table: one multi-segment compress job
//   (doc/units/segment_scheduler.rst, "Job table", "Job layer" and "Output placement").
// Function: splits the job (amp_seg_split: count, then each segment's start one ahead of its
//   dispatch), offers its segments in order to the lane layer (at most L lanes of the job at
//   once, NumLanes segments between the oldest one not yet final and the next), writes a
//   segment in place when its predecessors are final and otherwise holds it in its lane's
//   output hold (seg_hold_o), releases a held segment at its final address once every
//   segment before it is final (rel_*), moves a segment that spilled from its hold down behind
//   its predecessor (mv_*: commands to the shared mover), combines the checksums in segment
//   order (amp_cksum_comb) for the trailer, and reports the job's result. An error, a feeder's
//   read error (rd_err_i) or an abort stops the job's lanes (stop_o) and waits until they and
//   its moves are idle.
// Latency: job to first segment offer 6 + 38 + 65 + 4 cycles (split, start of segment 1, its
//   staging base, prepared-segment FIFO, command register); later segments are prepared ahead
//   (the successor's offer 3 cycles after a dispatch); a new job in the cycle after the result.
// Handshakes: new_*, seg_*, rel_*, mv_cmd_*, mv_done_*, res_* are AXI-style (rel_valid_o
//   falls without a take when the held segment ends, spilled); fin_valid_i is always taken;
//   lane inputs, trl_* levels.
module amp_seg_job #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned SlotW    = (NumLanes > 1) ? $clog2(NumLanes) : 1,
    localparam int unsigned AddrW    = amp_cfg_pkg::AxiAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // Multi-segment job intake
    input  logic                                                         new_valid_i,
    output logic                                                         new_ready_o,
    input  amp_pkg::amp_job_tag_t                                        new_tag_i,
    input  amp_pkg::amp_desc_t                                           new_desc_i,
    input  logic                     [                   7:0]            new_lanes_i,
    // Queue abort
    input  logic                                                         abort_valid_i,
    input  logic                     [amp_pkg::QueueIdxW-1:0]            abort_queue_i,
    // Segment offer (taken by a free lane) and the slot it occupies
    output logic                                                         seg_valid_o,
    input  logic                                                         seg_ready_i,
    output amp_pkg::amp_seg_t                                            seg_o,
    output logic                     [             SlotW-1:0]            seg_slot_o,
    output logic                                                         seg_hold_o,
    // The job has a segment to dispatch and room for it (want; soon: within a few cycles,
    // waiting only for its predecessors' placement)
    output logic                                                         seg_want_o,
    output logic                                                         seg_soon_o,
    // Lane status: lane runs a segment of the job (its feeder took the command), slot, feeder
    input  logic                     [          NumLanes-1:0]            lane_job_i,
    input  logic                     [          NumLanes-1:0][SlotW-1:0] lane_slot_i,
    input  logic                     [          NumLanes-1:0]            fd_done_i,
    input  logic                     [          NumLanes-1:0][     31:0] fd_crc_i,
    input  logic                     [          NumLanes-1:0][     31:0] fd_adler_i,
    // A lane running one of the job's segments has a feeder read error (registered level)
    input  logic                                                         rd_err_i,
    // Segment end: slot, the segment's own error, bytes written
    input  logic                                                         fin_valid_i,
    input  logic                     [             SlotW-1:0]            fin_slot_i,
    input  amp_pkg::amp_err_e                                            fin_err_i,
    input  logic                     [                  31:0]            fin_bytes_i,
    // Release of a held segment: its slot, final address and capacity
    output logic                                                         rel_valid_o,
    input  logic                                                         rel_ready_i,
    output logic                     [             SlotW-1:0]            rel_slot_o,
    output logic                     [             AddrW-1:0]            rel_addr_o,
    output logic                     [                  31:0]            rel_cap_o,
    // Stop of the job's lanes (level)
    output logic                                                         stop_o,
    // Trailer values for the last segment (level once final)
    output logic                                                         trl_valid_o,
    output logic                     [                  31:0]            trl_checksum_o,
    output logic                     [                  31:0]            trl_isize_o,
    // Job result
    output logic                                                         res_valid_o,
    input  logic                                                         res_ready_i,
    output amp_pkg::amp_job_tag_t                                        res_tag_o,
    output amp_pkg::amp_job_result_t                                     res_o,
    // Moves to the shared output mover: command, and its result in this entry's command order
    output logic                                                         mv_cmd_valid_o,
    input  logic                                                         mv_cmd_ready_i,
    output logic                     [             AddrW-1:0]            mv_cmd_src_o,
    output logic                     [             AddrW-1:0]            mv_cmd_dst_o,
    output logic                     [                  31:0]            mv_cmd_len_o,
    input  logic                                                         mv_done_valid_i,
    output logic                                                         mv_done_ready_o,
    input  amp_pkg::amp_err_e                                            mv_done_err_i,
    input  logic                     [                  31:0]            mv_done_bytes_i,
    // Status
    output logic                                                         busy_o
);

  import amp_pkg::*;

  localparam int unsigned IdxW = 14;
  localparam int unsigned LanesW = $clog2(NumLanes + 1);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_seg_job: unknown Config");
  end
  if ((NumLanes & (NumLanes - 1)) != 0 || NumLanes < 2) begin : gen_check_lanes
    $fatal(1, "amp_seg_job: the lane count must be a power of two, at least 2");
  end

  typedef enum logic [1:0] {
    JbIdle,
    JbSplit,
    JbRun,
    JbDone
  } amp_jb_state_e;

  amp_jb_state_e              state_q;
  amp_jb_state_e              state_d;
  amp_job_tag_t               tag_q;
  amp_format_e                fmt_q;
  amp_level_e                 level_q;
  amp_huff_e                  huff_q;
  logic          [ AddrW-1:0] src_q;
  logic          [      31:0] len_q;
  logic          [ AddrW-1:0] dst_q;
  logic          [      31:0] cap_q;
  logic          [      15:0] prime_q;
  logic          [LanesW-1:0] lanes_q;
  logic                       new_fire;
  logic                       split_start;
  logic                       split_busy;
  logic                       split_done;
  logic          [  IdxW-1:0] count;
  logic                       run_start;
  logic                       split_started_q;
  logic                       job_end;

  // ---------------------------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    new_ready_o = (state_q == JbIdle);
    new_fire    = new_valid_i && new_ready_o;
    split_start = (state_q == JbSplit) && !split_started_q;
    run_start   = (state_q == JbSplit) && split_started_q && split_done && !split_busy;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      JbIdle:  if (new_fire) state_d = JbSplit;
      JbSplit: if (run_start) state_d = JbRun;
      JbRun:   if (job_end) state_d = JbDone;
      JbDone:  if (res_ready_i) state_d = JbIdle;
      default: state_d = JbIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= JbIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_fire) begin
      tag_q   <= new_tag_i;
      fmt_q   <= new_desc_i.format;
      level_q <= new_desc_i.level;
      huff_q  <= new_desc_i.huff;
      src_q   <= new_desc_i.src_addr[AddrW-1:0];
      len_q   <= new_desc_i.src_len;
      dst_q   <= new_desc_i.dst_addr[AddrW-1:0];
      cap_q   <= new_desc_i.dst_cap;
      prime_q <= new_desc_i.prime_len;
      lanes_q <= LanesW'(new_lanes_i);
    end
  end

  // The split is started once; its done flag is cleared by that start.

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      split_started_q <= 1'b0;
    end else if (new_fire) begin
      split_started_q <= 1'b0;
    end else if (split_start) begin
      split_started_q <= 1'b1;
    end
  end

  logic        st_pend_q;
  logic        st_wait_q;
  logic [13:0] pr_idx_q;
  logic        start_req_ready;
  logic        start_valid;
  logic [31:0] start_value;
  logic        place_req_valid;
  logic        place_req_ready;
  logic [31:0] place_start;
  logic        place_valid;
  logic [31:0] place_offset;

  amp_seg_split #(
      .MaxLanes(NumLanes)
  ) u_split (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .split_start_i    (split_start),
      .split_len_i      (len_q),
      .split_lanes_i    (lanes_q),
      .split_prime_i    (prime_q),
      .split_busy_o     (split_busy),
      .split_done_o     (split_done),
      .split_count_o    (count),
      .start_req_valid_i(st_pend_q),
      .start_req_ready_o(start_req_ready),
      .start_idx_i      (pr_idx_q),
      .start_valid_o    (start_valid),
      .start_o          (start_value),
      .place_req_valid_i(place_req_valid),
      .place_req_ready_o(place_req_ready),
      .place_start_i    (place_start),
      .place_cap_i      (cap_q),
      .place_len_i      (len_q),
      .place_valid_o    (place_valid),
      .place_offset_o   (place_offset)
  );

  // ---------------------------------------------------------------------------------------------
  // Stop: a queue abort, a feeder's read error or the first error of a segment or a move. A
  // feeder's read error stops the job's lanes in the next cycle, not at its segment's end; its
  // code and segment index are taken at that end, as every segment's error (err_new).
  // ---------------------------------------------------------------------------------------------
  logic                aborted_q;
  logic                err_seen_q;
  logic                rd_stop_q;
  amp_err_e            err_q;
  logic     [IdxW-1:0] err_idx_q;
  logic                err_new;
  amp_err_e            err_new_code;
  logic     [IdxW-1:0] err_new_idx;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aborted_q  <= 1'b0;
      err_seen_q <= 1'b0;
      rd_stop_q  <= 1'b0;
    end else if (new_fire) begin
      aborted_q  <= 1'b0;
      err_seen_q <= 1'b0;
      rd_stop_q  <= 1'b0;
    end else begin
      if (abort_valid_i && (state_q == JbSplit || state_q == JbRun) &&
          (tag_q.queue == abort_queue_i)) begin
        aborted_q <= 1'b1;
      end
      if (err_new) err_seen_q <= 1'b1;
      if (rd_err_i && (state_q == JbRun)) rd_stop_q <= 1'b1;
    end
  end

  // The error of the lowest segment index is kept (stream order).
  always_ff @(posedge clk_i) begin
    if (err_new && (!err_seen_q || (err_new_idx < err_idx_q))) begin
      err_q     <= err_new_code;
      err_idx_q <= err_new_idx;
    end
  end

  assign stop_o = aborted_q || err_seen_q || rd_stop_q;

  // ---------------------------------------------------------------------------------------------
  // Dispatch: segment disp_idx starts at disp_start; its staging base is base_q and its write
  // limit lim_q (offsets from dst), the staging base of the segment after it (lim_*), which is
  // loaded from the prepared-segment FIFO. The segments' starts and bases are computed ahead
  // of their dispatch, in order, into that FIFO (below), so a segment's successor is ready
  // when it is dispatched.
  // ---------------------------------------------------------------------------------------------
  logic     [  IdxW-1:0] disp_idx_q;
  logic     [      31:0] disp_start_q;
  logic     [      31:0] lim_start_q;
  logic     [      31:0] base_q;
  logic     [      31:0] lim_q;
  logic                  lim_valid_q;
  logic                  place_pend_q;
  logic                  place_wait_q;
  logic     [LanesW-1:0] active_q;
  logic     [  IdxW-1:0] fin_idx_q;
  logic     [  IdxW-1:0] plc_idx_q;
  logic     [      31:0] plc_off_q;
  logic     [  IdxW-1:0] comb_idx_q;
  logic                  seg_fire;
  logic                  seg_offer;
  logic                  seg_change;
  logic                  seg_cur_q;
  amp_seg_t              seg_d;
  amp_seg_t              seg_q;
  logic                  plc_step;
  logic                  fin_step;
  logic                  disp_first;
  logic                  disp_last;
  logic                  disp_in_place;
  logic     [  IdxW-1:0] retire_idx;
  logic                  st_capture;
  logic                  lim_load;
  logic     [      31:0] pr_start_q;
  logic     [      15:0] disp_prime_q;
  logic     [ AddrW-1:0] disp_src_q;
  logic     [      15:0] lim_prime_q;
  logic     [ AddrW-1:0] lim_src_q;
  logic     [      31:0] disp_size;
  logic                  place_capture;
  logic                  lane_end;
  logic                  fin_wait_mv;
  logic                  place_wait;

  always_comb begin
    retire_idx = (fin_idx_q < comb_idx_q) ? fin_idx_q : comb_idx_q;
    disp_first = (disp_idx_q == '0);
    disp_last = (disp_idx_q == count - 1'b1);
    disp_in_place = (disp_idx_q == fin_idx_q);
    // Size of a segment that is not the last: up to the next segment's start.
    disp_size = disp_last ? len_q - disp_start_q : lim_start_q - disp_start_q;
    // With every dispatched segment ended (sequential segments, or a segment that found no
    // free lane before its predecessors ended), the next one waits the few cycles until they
    // are placed and final, so that it is written in place rather than held; it does not wait
    // for a move (it is held and released behind the move instead).
    place_wait = (active_q == '0) && !disp_in_place && !fin_wait_mv;
    seg_want_o = (state_q == JbRun) && !stop_o && (disp_idx_q < count) &&
                 (active_q < lanes_q) && (disp_idx_q < retire_idx + IdxW'(NumLanes));
    seg_soon_o = seg_want_o && lim_valid_q && place_wait;
    seg_offer = seg_want_o && lim_valid_q && !place_wait;
    seg_valid_o = seg_offer && seg_cur_q;
    seg_fire = seg_valid_o && seg_ready_i;
    seg_slot_o = disp_idx_q[SlotW-1:0];
    seg_hold_o = !disp_in_place;
    place_req_valid = place_pend_q;
    place_start = pr_start_q;
    st_capture = st_wait_q && !st_pend_q && start_valid;
    place_capture = place_wait_q && !st_wait_q && !place_pend_q && place_valid;
    lane_end = fin_valid_i;
  end

  // The command is registered (its address adds stay out of the lane layer's fork register):
  // seg_q is loaded in every cycle it may be stale, that is after any change of the registers
  // that seg_d depends on, and the offer waits for a current seg_q.
  // Write limit: it must not depend on whether the segment is in place, which depends on
  // the lanes' timing. Segment 0, and every segment of a one-lane job (each one waits until
  // its predecessors are final, so it is always in place), may write up to B_{i+1}: capacity
  // B_{i+1} - F_i. Any other segment gets the size of its staging slot, B_{i+1} - B_i,
  // whether it is written in place, held or spilled.
  always_comb begin
    seg_d           = '0;
    seg_d.tag       = tag_q;
    seg_d.format    = fmt_q;
    seg_d.level     = level_q;
    seg_d.huff      = huff_q;
    seg_d.first     = disp_first;
    seg_d.last      = disp_last;
    seg_d.prime_len = disp_prime_q;
    seg_d.seg_len   = disp_size;
    seg_d.src_addr  = 64'(disp_src_q);
    if (disp_in_place) begin
      seg_d.dst_addr = 64'(dst_q) + 64'(plc_off_q);
    end else begin
      seg_d.dst_addr = 64'(dst_q) + 64'(base_q);
    end
    if (disp_first || (lanes_q == LanesW'(1))) begin
      seg_d.dst_cap = lim_q - plc_off_q;
    end else begin
      seg_d.dst_cap = lim_q - base_q;
    end
  end

  assign seg_change = new_fire || run_start || seg_fire || lim_load || plc_step || fin_step;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_cur_q <= 1'b0;
    end else begin
      seg_cur_q <= !seg_change;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!seg_cur_q) seg_q <= seg_d;
  end

  assign seg_o = seg_q;

  // Prepared segments: pr_idx's start (amp_seg_split), then its priming P = min(p, start) and
  // first source byte src + start - P in two stages (a 32-bit compare and subtract, then a
  // 48-bit add), beside its staging base; the four values enter the FIFO together, and the
  // next segment's computation starts once they have. The FIFO holds NumLanes - 1 segments
  // beyond lim_*, so every segment of a side-by-side job is prepared while the job waits for
  // lanes. Whatever a stopped job left in it is drained outside Run, before the next job's
  // first push (the split alone takes longer than the FIFO's depth).
  localparam int unsigned PrepDepth = NumLanes - 1;
  localparam int unsigned PrepW = 32 + 16 + AddrW + 32;

  logic                           pr_full_q;
  logic                           pr_push;
  logic [                   15:0] pr_prime_q;
  logic [                   31:0] pr_off_q;
  logic [              AddrW-1:0] pr_src_q;
  logic [                   31:0] pr_base_q;
  logic                           pr_off_en_q;
  logic                           pr_src_en_q;
  logic                           pf_wr_ready;
  logic                           pf_rd_valid;
  logic                           pf_pop;
  logic [              PrepW-1:0] pf_rd_data;
  logic [$clog2(PrepDepth+1)-1:0] pf_level;

  always_comb begin
    pr_push  = (state_q == JbRun) && pr_full_q && pf_wr_ready;
    lim_load = (state_q == JbRun) && !lim_valid_q && pf_rd_valid;
    pf_pop   = lim_load || ((state_q != JbRun) && pf_rd_valid);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_pend_q    <= 1'b0;
      st_wait_q    <= 1'b0;
      place_pend_q <= 1'b0;
      place_wait_q <= 1'b0;
      pr_full_q    <= 1'b0;
    end else if (run_start) begin
      // Segment 0's limit is the staging base of segment 1, at segment 1's start.
      st_pend_q    <= 1'b1;
      st_wait_q    <= 1'b1;
      place_pend_q <= 1'b0;
      place_wait_q <= 1'b1;
      pr_full_q    <= 1'b0;
    end else begin
      if (st_pend_q && start_req_ready) st_pend_q <= 1'b0;
      if (st_capture) begin
        st_wait_q    <= 1'b0;
        place_pend_q <= 1'b1;
      end
      if (place_req_valid && place_req_ready) place_pend_q <= 1'b0;
      if (place_capture) begin
        place_wait_q <= 1'b0;
        pr_full_q    <= 1'b1;
      end
      if (pr_push) begin
        pr_full_q <= 1'b0;
        if (pr_idx_q + IdxW'(1) < count) begin
          st_pend_q    <= 1'b1;
          st_wait_q    <= 1'b1;
          place_wait_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_start) begin
      pr_idx_q <= 14'd1;
    end else if (pr_push) begin
      pr_idx_q <= pr_idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_capture) pr_start_q <= start_value;
    if (place_capture) pr_base_q <= place_offset;
  end

  // The base is ready at least 65 cycles after the start, so the two stages of the priming
  // and source address are done by then.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pr_off_en_q <= 1'b0;
      pr_src_en_q <= 1'b0;
    end else begin
      pr_off_en_q <= st_capture;
      pr_src_en_q <= pr_off_en_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pr_off_en_q) begin
      pr_prime_q <= (32'(prime_q) < pr_start_q) ? prime_q : pr_start_q[15:0];
      pr_off_q   <= pr_start_q - ((32'(prime_q) < pr_start_q) ? 32'(prime_q) : pr_start_q);
    end
    if (pr_src_en_q) pr_src_q <= src_q + AddrW'(pr_off_q);
  end

  amp_fifo_sync #(
      .Width(PrepW),
      .Depth(PrepDepth)
  ) u_prep_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(pr_push),
      .wr_ready_o(pf_wr_ready),
      .wr_data_i ({pr_start_q, pr_prime_q, pr_src_q, pr_base_q}),
      .rd_valid_o(pf_rd_valid),
      .rd_ready_i(pf_pop),
      .rd_data_o (pf_rd_data),
      .level_o   (pf_level)
  );

  // The segment after disp_idx: loaded from the FIFO, or the job's end after the last one.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lim_valid_q <= 1'b0;
      active_q    <= '0;
    end else if (run_start) begin
      lim_valid_q <= 1'b0;
      active_q    <= '0;
    end else begin
      active_q <= active_q + LanesW'(seg_fire) - LanesW'(lane_end);
      if (lim_load) lim_valid_q <= 1'b1;
      if (seg_fire) lim_valid_q <= !(disp_idx_q + IdxW'(2) < count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_start) begin
      disp_idx_q   <= '0;
      disp_start_q <= '0;
      disp_prime_q <= '0;
      disp_src_q   <= src_q;
      base_q       <= '0;
    end else begin
      if (lim_load) {lim_start_q, lim_prime_q, lim_src_q, lim_q} <= pf_rd_data;
      if (seg_fire) begin
        disp_idx_q   <= disp_idx_q + 1'b1;
        disp_start_q <= lim_start_q;
        disp_prime_q <= lim_prime_q;
        disp_src_q   <= lim_src_q;
        base_q       <= lim_q;
        if (!(disp_idx_q + IdxW'(2) < count)) lim_q <= cap_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Segment slots: segment i uses slot i mod NumLanes from its dispatch until it is final and
  // its checksum combined (retire_idx passes it)
  // ---------------------------------------------------------------------------------------------
  logic [NumLanes-1:0]            sl_staged_q;
  logic [NumLanes-1:0]            sl_rel_q;
  logic [NumLanes-1:0][AddrW-1:0] sl_saddr_q;
  logic [NumLanes-1:0][     31:0] sl_cap_q;
  logic [NumLanes-1:0][     31:0] sl_len_q;
  logic [NumLanes-1:0]            sl_done_q;
  logic [NumLanes-1:0][     31:0] sl_bytes_q;
  logic [NumLanes-1:0]            sl_ck_q;
  logic [NumLanes-1:0][     31:0] sl_crc_q;
  logic [NumLanes-1:0][     31:0] sl_adler_q;
  logic [NumLanes-1:0][ IdxW-1:0] sl_idx_q;
  logic [NumLanes-1:0]            sl_ck_take;
  logic [NumLanes-1:0][     31:0] sl_ck_crc;
  logic [NumLanes-1:0][     31:0] sl_ck_adler;

  // Checksum capture: the lane running the slot's segment has its feeder done level.
  always_comb begin
    for (int unsigned s = 0; s < NumLanes; s++) begin
      sl_ck_take[s]  = 1'b0;
      sl_ck_crc[s]   = '0;
      sl_ck_adler[s] = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_job_i[l] && (lane_slot_i[l] == SlotW'(s)) && fd_done_i[l]) begin
          sl_ck_take[s]  = !sl_ck_q[s];
          sl_ck_crc[s]   = fd_crc_i[l];
          sl_ck_adler[s] = fd_adler_i[l];
        end
      end
    end
  end

  for (genvar s = 0; s < NumLanes; s++) begin : gen_slot
    logic disp_here;
    logic fin_here;
    logic rel_here;

    assign disp_here = seg_fire && (seg_slot_o == SlotW'(s));
    assign rel_here  = rel_valid_o && rel_ready_i && (rel_slot_o == SlotW'(s));
    assign fin_here  = fin_valid_i && (fin_slot_i == SlotW'(s));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        sl_done_q[s] <= 1'b0;
        sl_ck_q[s]   <= 1'b0;
        sl_rel_q[s]  <= 1'b0;
      end else if (disp_here) begin
        sl_done_q[s] <= 1'b0;
        sl_ck_q[s]   <= 1'b0;
        sl_rel_q[s]  <= 1'b0;
      end else begin
        if (fin_here) sl_done_q[s] <= 1'b1;
        if (rel_here) sl_rel_q[s] <= 1'b1;
        if (sl_ck_take[s]) sl_ck_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (disp_here) begin
        sl_staged_q[s] <= !disp_in_place;
        sl_saddr_q[s]  <= seg_q.dst_addr[AddrW-1:0];
        sl_cap_q[s]    <= seg_q.dst_cap;
        sl_len_q[s]    <= disp_size;
        sl_idx_q[s]    <= disp_idx_q;
      end
      if (fin_here) sl_bytes_q[s] <= fin_bytes_i;
      if (sl_ck_take[s]) begin
        sl_crc_q[s]   <= sl_ck_crc[s];
        sl_adler_q[s] <= sl_ck_adler[s];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checksum combine in segment order
  // ---------------------------------------------------------------------------------------------
  logic [SlotW-1:0] comb_slot;
  logic             comb_req_valid;
  logic             comb_req_ready;
  logic             comb_res_valid;
  logic [     31:0] comb_res_crc;
  logic [     31:0] comb_res_adler;
  logic [     31:0] run_crc_q;
  logic [     31:0] run_adler_q;
  logic             comb_all;

  always_comb begin
    comb_slot      = comb_idx_q[SlotW-1:0];
    comb_req_valid = (state_q == JbRun) && (comb_idx_q < disp_idx_q) && sl_ck_q[comb_slot];
    comb_all       = (comb_idx_q == count);
  end

  amp_cksum_comb u_comb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (run_start),
      .req_valid_i  (comb_req_valid),
      .req_ready_o  (comb_req_ready),
      .req_crc_a_i  (run_crc_q),
      .req_adler_a_i(run_adler_q),
      .req_crc_b_i  (sl_crc_q[comb_slot]),
      .req_adler_b_i(sl_adler_q[comb_slot]),
      .req_len_b_i  (sl_len_q[comb_slot]),
      .res_valid_o  (comb_res_valid),
      .res_ready_i  (1'b1),
      .res_crc_o    (comb_res_crc),
      .res_adler_o  (comb_res_adler)
  );

  always_ff @(posedge clk_i) begin
    if (run_start) begin
      comb_idx_q  <= '0;
      run_crc_q   <= 32'h0000_0000;
      run_adler_q <= 32'h0000_0001;
    end else if (comb_res_valid) begin
      comb_idx_q  <= comb_idx_q + 1'b1;
      run_crc_q   <= comb_res_crc;
      run_adler_q <= comb_res_adler;
    end
  end

  // A stopped job's last segment may never get its combined value: its trailer is released
  // anyway (the stream is not valid then and the job reports the error).
  always_comb begin
    trl_valid_o    = comb_all || stop_o;
    trl_checksum_o = (fmt_q == FmtZlib) ? run_adler_q : run_crc_q;
    trl_isize_o    = len_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Placement and final state. plc_idx walks the segments in order as they end: its final end
  // F (plc_off) is known once every earlier segment has ended, so a staged segment's move is
  // issued then, without waiting for the moves before it; the mover keeps several moves in
  // flight. fin_idx follows: a segment is final when it ended in place (or empty), or when its
  // move is done (moves finish in order, so the mover's next result is fin_idx's).
  // ---------------------------------------------------------------------------------------------
  logic [SlotW-1:0] plc_slot;
  logic             plc_ready;
  logic             plc_direct;
  logic [SlotW-1:0] fin_slot;
  logic             fin_direct;
  logic             mv_cmd_fire;
  logic             mv_done_fire;
  logic             mv_busy;
  logic [ LanesW:0] mv_out_q;
  logic             plc_cur_q;
  logic [AddrW-1:0] plc_addr_q;
  logic [     31:0] fin_off_q;
  logic             mv_fail_q;
  logic             mv_fail_now;
  logic             mv_fail_first;
  logic             mv_wr_err;
  logic             wr_fail_here;
  logic [     31:0] wr_fail_bytes_q;

  // The final address F = dst + plc_off is a register of its own (plc_addr), loaded in the
  // cycle after plc_off changes: the mover's command and the release take it, and a staged
  // segment's staging address (sl_saddr, from its registered command) through a 4:1 slot
  // choice only, with no 48-bit add behind the choice. A placement step waits for a current
  // plc_addr, so the walk takes at most one segment every other cycle.
  always_comb begin
    plc_slot = plc_idx_q[SlotW-1:0];
    plc_ready = (state_q == JbRun) && !stop_o && (plc_idx_q < disp_idx_q) &&
                sl_done_q[plc_slot] && plc_cur_q;
    plc_direct = !sl_staged_q[plc_slot] || sl_rel_q[plc_slot] || (sl_bytes_q[plc_slot] == '0);
    mv_cmd_valid_o = plc_ready && !plc_direct;
    mv_cmd_src_o = sl_saddr_q[plc_slot];
    mv_cmd_dst_o = plc_addr_q;
    mv_cmd_len_o = sl_bytes_q[plc_slot];
    mv_cmd_fire = mv_cmd_valid_o && mv_cmd_ready_i;
    plc_step = plc_ready && (plc_direct || mv_cmd_ready_i);
    fin_slot = fin_idx_q[SlotW-1:0];
    fin_direct = !sl_staged_q[fin_slot] || sl_rel_q[fin_slot] || (sl_bytes_q[fin_slot] == '0);
    fin_wait_mv = (fin_idx_q < plc_idx_q) && !fin_direct;
    // After a stop the results of the moves still in flight are drained, whatever fin_idx.
    mv_done_ready_o = stop_o || fin_wait_mv;
    mv_done_fire = mv_done_valid_i && mv_done_ready_o;
    fin_step      = ((fin_idx_q < plc_idx_q) && fin_direct && !stop_o) ||
                    (mv_done_fire && (mv_done_err_i == ErrNone));
    mv_busy = (mv_out_q != '0);
  end

  // Moves of this job in the shared mover (taken, result not yet taken).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mv_out_q <= '0;
    end else begin
      mv_out_q <= mv_out_q + (LanesW + 1)'(mv_cmd_fire) - (LanesW + 1)'(mv_done_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      plc_cur_q <= 1'b0;
    end else begin
      plc_cur_q <= !(run_start || plc_step);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!plc_cur_q) plc_addr_q <= dst_q + AddrW'(plc_off_q);
  end

  // Release: once every segment before fin_idx is final (their sizes known and every move
  // done, so no staged byte below is still unread), a held segment fin_idx that has not ended
  // writes at F = plc_addr with the capacity of its staging slot, B_{i+1} - B_i (F <= B_i, so
  // it stays below B_{i+1}, and it overflows exactly when it would staged, whatever the
  // timing); a segment that ends unreleased spilled and is moved as staged.
  always_comb begin
    rel_valid_o = (state_q == JbRun) && !stop_o && (fin_idx_q < disp_idx_q) &&
                  (plc_idx_q == fin_idx_q) && sl_staged_q[fin_slot] && !sl_rel_q[fin_slot] &&
                  !sl_done_q[fin_slot] && plc_cur_q;
    rel_slot_o = fin_slot;
    rel_addr_o = plc_addr_q;
    rel_cap_o = sl_cap_q[fin_slot];
  end

  always_ff @(posedge clk_i) begin
    if (run_start) begin
      plc_idx_q <= '0;
      plc_off_q <= '0;
    end else if (plc_step) begin
      plc_idx_q <= plc_idx_q + 1'b1;
      plc_off_q <= plc_off_q + sl_bytes_q[plc_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_start) begin
      fin_idx_q <= '0;
    end else if (fin_step) begin
      fin_idx_q <= fin_idx_q + 1'b1;
    end
  end

  // A failed move of segment fin_idx leaves its segment not final, while plc_off already counts
  // it (and the segments placed after it): the job's produced is then based on fin_off, the
  // moved segment's final offset F. Results come in command order, so every earlier move's
  // result was taken before this one and fin_off is F. fin_off stops at the failure (moves
  // still in flight are drained after the stop and may still finish, behind the gap).
  always_ff @(posedge clk_i) begin
    if (run_start) begin
      fin_off_q <= '0;
    end else if (fin_step && !mv_fail_q) begin
      fin_off_q <= fin_off_q + sl_bytes_q[fin_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mv_fail_q <= 1'b0;
    end else if (run_start) begin
      mv_fail_q <= 1'b0;
    end else if (mv_fail_now) begin
      mv_fail_q <= 1'b1;
    end
  end

  always_comb begin
    mv_fail_now   = mv_done_fire && (mv_done_err_i != ErrNone);
    mv_fail_first = mv_fail_now && !mv_fail_q;
    mv_wr_err     = (mv_done_err_i == ErrWrSlverr) || (mv_done_err_i == ErrWrDecerr);
  end

  // Bytes in place past the base of produced (plc_off, or fin_off after a failed move) before
  // a destination write error: a segment written at its final address (the first, or a
  // released one: every segment before it is placed) that ends with a write error as the
  // job's first error holds its bytes before the failed burst (fin_bytes) there; a failed
  // move's write (the mover's done_bytes, counted from F) holds its bytes before the failed
  // burst, which its earlier bursts wrote. A staged segment's bytes are not in place, and a
  // move that failed by a read error adds none (its segment is not final). The first failed
  // move sets the value whatever came before it: it lies lowest in stream order (every
  // segment before it is final, and no segment after it is in place while it is in flight).
  always_comb begin
    wr_fail_here = fin_valid_i && !err_seen_q && (fin_err_i == ErrWrSlverr ||
                   fin_err_i == ErrWrDecerr) && !mv_fail_now &&
                   (!sl_staged_q[fin_slot_i] || sl_rel_q[fin_slot_i]) &&
                   (sl_idx_q[fin_slot_i] == plc_idx_q);
  end

  always_ff @(posedge clk_i) begin
    if (run_start) begin
      wr_fail_bytes_q <= '0;
    end else if (mv_fail_first) begin
      wr_fail_bytes_q <= mv_wr_err ? mv_done_bytes_i : '0;
    end else if (wr_fail_here) begin
      wr_fail_bytes_q <= fin_bytes_i;
    end
  end

  // Errors: a segment's own error at its end, or a failed move of segment fin_idx.
  always_comb begin
    err_new      = 1'b0;
    err_new_code = ErrNone;
    err_new_idx  = '0;
    if (mv_fail_now) begin
      err_new      = 1'b1;
      err_new_code = mv_done_err_i;
      err_new_idx  = fin_idx_q;
    end else if (fin_valid_i && (fin_err_i != ErrNone)) begin
      err_new      = 1'b1;
      err_new_code = fin_err_i;
      err_new_idx  = sl_idx_q[fin_slot_i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job end and result
  // ---------------------------------------------------------------------------------------------
  amp_job_result_t res_q;
  amp_job_result_t res_d;
  logic            read_failed;
  logic            job_final;
  logic            job_stopped;

  always_comb begin
    job_final            = (fin_idx_q == count) && comb_all;
    job_stopped          = stop_o && (active_q == '0) && !mv_busy;
    job_end              = (state_q == JbRun) && (job_final || job_stopped);
    read_failed          = err_seen_q && ((err_q == ErrRdSlverr) || (err_q == ErrRdDecerr));
    res_d                = '0;
    res_d.err_code       = aborted_q ? ErrAborted : (err_seen_q ? err_q : ErrNone);
    res_d.consumed       = (aborted_q || read_failed) ? '0 : len_q;
    res_d.produced       = (mv_fail_q ? fin_off_q : plc_off_q) + wr_fail_bytes_q;
    res_d.checksum       = trl_checksum_o;
    res_d.err_bit_offset = '0;
  end

  always_ff @(posedge clk_i) begin
    if (job_end) res_q <= res_d;
  end

  always_comb begin
    res_valid_o = (state_q == JbDone);
    res_tag_o   = tag_q;
    res_o       = res_q;
    busy_o      = (state_q != JbIdle);
  end

  // Descriptor fields the job layer does not use (the lane layer and the queue manager do),
  // and lane counts above the configuration's (rejected by the descriptor check).
  logic unused_job;
  assign unused_job = ^{comb_req_ready, pf_level, new_desc_i.reserved2, new_desc_i.reserved1,
                        new_desc_i.reserved0, new_desc_i.gather_count, new_desc_i.job_id,
                        new_desc_i.ctx_addr, new_desc_i.cmpl_addr, new_desc_i.flags,
                        new_desc_i.lanes, new_desc_i.opcode, new_desc_i.src_addr[63:AddrW],
                        new_desc_i.dst_addr[63:AddrW], new_lanes_i[7:LanesW]};

endmodule
