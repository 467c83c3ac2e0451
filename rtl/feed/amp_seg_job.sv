// amp_seg_job: one entry of the segment scheduler's job table: one multi-segment compress job
//   (doc/units/segment_scheduler.rst, "Job table", "Job layer" and "Output placement").
// Function: takes the job, has it split and its segments prepared ahead (amp_seg_job_prep),
//   offers its segments in order to the lane layer (at most L lanes of the job at once,
//   NumLanes segments between the oldest one not yet final and the next) as a registered
//   command, in place when its predecessors are final and otherwise held in its lane's output
//   hold (seg_hold_o); amp_seg_job_place keeps the segments' slots, combines their checksums,
//   places them, releases held ones (rel_*) and moves spilled ones (mv_*). An error, a
//   feeder's read error (rd_err_i) or an abort stops the job's lanes (stop_o); the result
//   waits until they and its moves are idle.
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


  logic             prep_valid;
  logic             prep_ready;
  logic [     31:0] prep_start;
  logic [     15:0] prep_prime;
  logic [AddrW-1:0] prep_src;
  logic [     31:0] prep_base;

  amp_seg_job_prep #(
      .NumLanes(NumLanes)
  ) u_prep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (state_q == JbRun),
      .run_start_i  (run_start),
      .len_i        (len_q),
      .lanes_i      (lanes_q),
      .prime_i      (prime_q),
      .src_i        (src_q),
      .cap_i        (cap_q),
      .split_start_i(split_start),
      .split_busy_o (split_busy),
      .split_done_o (split_done),
      .count_o      (count),
      .prep_valid_o (prep_valid),
      .prep_ready_i (prep_ready),
      .prep_start_o (prep_start),
      .prep_prime_o (prep_prime),
      .prep_src_o   (prep_src),
      .prep_base_o  (prep_base)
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
  // of their dispatch, in order, into that FIFO (amp_seg_job_prep), so a segment's successor
  // is ready when it is dispatched.
  // ---------------------------------------------------------------------------------------------
  logic     [  IdxW-1:0] disp_idx_q;
  logic     [      31:0] disp_start_q;
  logic     [      31:0] lim_start_q;
  logic     [      31:0] base_q;
  logic     [      31:0] lim_q;
  logic                  lim_valid_q;
  logic     [LanesW-1:0] active_q;
  logic                  seg_fire;
  logic                  seg_offer;
  logic                  seg_change;
  logic                  seg_cur_q;
  amp_seg_t              seg_d;
  amp_seg_t              seg_q;
  logic                  disp_first;
  logic                  disp_last;
  logic                  disp_in_place;
  logic     [  IdxW-1:0] retire_idx;
  logic                  lim_load;
  logic     [      15:0] disp_prime_q;
  logic     [ AddrW-1:0] disp_src_q;
  logic     [      15:0] lim_prime_q;
  logic     [ AddrW-1:0] lim_src_q;
  logic     [      31:0] disp_size;
  logic                  lane_end;
  logic                  place_wait;
  // Walk state of amp_seg_job_place (its registers fin_idx_q, comb_idx_q and plc_off_q, and
  // its steps): the dispatch's retire index, in-place choice and command depend on it.
  logic     [  IdxW-1:0] fin_idx_q;
  logic     [  IdxW-1:0] comb_idx_q;
  logic     [      31:0] plc_off_q;
  logic                  plc_step;
  logic                  fin_step;
  logic                  fin_wait_mv;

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

  // The segment after disp_idx: loaded from the prepared-segment FIFO (amp_seg_job_prep), or
  // the job's end after the last one.
  always_comb begin
    prep_ready = (state_q == JbRun) && !lim_valid_q;
    lim_load   = prep_valid && prep_ready;
  end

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
      if (lim_load)
        {lim_start_q, lim_prime_q, lim_src_q, lim_q} <= {
          prep_start, prep_prime, prep_src, prep_base
        };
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
  // Segment slots, checksum combine, placement, releases and moves
  // ---------------------------------------------------------------------------------------------
  logic        comb_all;
  logic [31:0] run_crc;
  logic [31:0] run_adler;
  logic [31:0] produced;
  logic        mv_busy;

  amp_seg_job_place #(
      .NumLanes(NumLanes)
  ) u_place (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (state_q == JbRun),
      .run_start_i    (run_start),
      .stop_i         (stop_o),
      .err_seen_i     (err_seen_q),
      .dst_i          (dst_q),
      .count_i        (count),
      .seg_fire_i     (seg_fire),
      .disp_idx_i     (disp_idx_q),
      .disp_in_place_i(disp_in_place),
      .disp_size_i    (disp_size),
      .seg_dst_addr_i (seg_q.dst_addr[AddrW-1:0]),
      .seg_dst_cap_i  (seg_q.dst_cap),
      .lane_job_i     (lane_job_i),
      .lane_slot_i    (lane_slot_i),
      .fd_done_i      (fd_done_i),
      .fd_crc_i       (fd_crc_i),
      .fd_adler_i     (fd_adler_i),
      .fin_valid_i    (fin_valid_i),
      .fin_slot_i     (fin_slot_i),
      .fin_err_i      (fin_err_i),
      .fin_bytes_i    (fin_bytes_i),
      .rel_valid_o    (rel_valid_o),
      .rel_ready_i    (rel_ready_i),
      .rel_slot_o     (rel_slot_o),
      .rel_addr_o     (rel_addr_o),
      .rel_cap_o      (rel_cap_o),
      .mv_cmd_valid_o (mv_cmd_valid_o),
      .mv_cmd_ready_i (mv_cmd_ready_i),
      .mv_cmd_src_o   (mv_cmd_src_o),
      .mv_cmd_dst_o   (mv_cmd_dst_o),
      .mv_cmd_len_o   (mv_cmd_len_o),
      .mv_done_valid_i(mv_done_valid_i),
      .mv_done_ready_o(mv_done_ready_o),
      .mv_done_err_i  (mv_done_err_i),
      .mv_done_bytes_i(mv_done_bytes_i),
      .fin_idx_o      (fin_idx_q),
      .comb_idx_o     (comb_idx_q),
      .plc_off_o      (plc_off_q),
      .plc_step_o     (plc_step),
      .fin_step_o     (fin_step),
      .fin_wait_mv_o  (fin_wait_mv),
      .err_new_o      (err_new),
      .err_new_code_o (err_new_code),
      .err_new_idx_o  (err_new_idx),
      .comb_all_o     (comb_all),
      .run_crc_o      (run_crc),
      .run_adler_o    (run_adler),
      .produced_o     (produced),
      .mv_busy_o      (mv_busy)
  );

  // A stopped job's last segment may never get its combined value: its trailer is released
  // anyway (the stream is not valid then and the job reports the error).
  always_comb begin
    trl_valid_o    = comb_all || stop_o;
    trl_checksum_o = (fmt_q == FmtZlib) ? run_adler : run_crc;
    trl_isize_o    = len_q;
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
    res_d.produced       = produced;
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
  assign unused_job = ^{new_desc_i.reserved2, new_desc_i.reserved1, new_desc_i.reserved0,
                        new_desc_i.gather_count, new_desc_i.job_id, new_desc_i.ctx_addr,
                        new_desc_i.cmpl_addr, new_desc_i.flags, new_desc_i.lanes,
                        new_desc_i.opcode, new_desc_i.src_addr[63:AddrW],
                        new_desc_i.dst_addr[63:AddrW], new_lanes_i[7:LanesW]};

endmodule
