// amp_seg_sched: segment scheduler of the compression path (doc/units/segment_scheduler.rst).
// Function: takes compress jobs from the queue manager (which routes by opcode: only compress
//   jobs come here, as the bound checker asserts). A job of more than one segment goes to a
//   free entry of the two-entry job table (amp_seg_job each; the older job's segments first), whose
//   segment commands take the lowest free lane; any other job goes whole to the lowest free
//   lane the segment does not take, as one segment command. A fork offers each
//   lane's command to each unit of the lane on its own valid/ready pair (the match-search lane
//   gets no command for a stored segment: the coding of the segment taken, never of another
//   job's pending request). A lane's segment ends when its encoder reports done and
//   its feeder reports its input ended; a whole job's result and the job layer's results go
//   through a round-robin arbiter into the registered done output.
// Output hold: hold_o[l] is high while lane l runs a segment the job layer holds; a release
//   (one a cycle, the older job's first) goes to the lane of the released entry and slot.
// Abort: a queue abort marks the lanes of that queue, and the job
//   layer's stop marks its lanes; the mark is the lane's abort_o level until the lane is free.
// Latency: job accepted to command valid 1 cycle; lane done to job.done_valid 2 cycles; a
//   lane's segment end to its next segment command 2 cycles.
// Handshakes: job.req/done, seg_valid_o/seg_ready_i (per lane and unit), enc_done_* are
//   AXI-style; fd_done_i and trl_valid_o are levels.
module amp_seg_sched #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned NumUnits = 4
) (
    // Clock and synchronous active-low reset
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // Jobs from the queue manager
           amp_job_if.engine                                             job,
    // Segment commands, per lane and unit (unit order: feeder, lane, token buffer, encoder)
    output logic               [             NumLanes-1:0][NumUnits-1:0] seg_valid_o,
    input  logic               [             NumLanes-1:0][NumUnits-1:0] seg_ready_i,
    output amp_pkg::amp_seg_t  [             NumLanes-1:0]               seg_o,
    // Abort mark per lane
    output logic               [             NumLanes-1:0]               abort_o,
    // Encoder results per lane
    input  logic               [             NumLanes-1:0]               enc_done_valid_i,
    output logic               [             NumLanes-1:0]               enc_done_ready_o,
    input  amp_pkg::amp_err_e  [             NumLanes-1:0]               enc_done_err_i,
    input  logic               [             NumLanes-1:0][        31:0] enc_done_bytes_i,
    // Feeder status per lane
    input  logic               [             NumLanes-1:0]               fd_done_i,
    input  amp_pkg::amp_err_e  [             NumLanes-1:0]               fd_err_i,
    input  logic               [             NumLanes-1:0][        31:0] fd_crc_i,
    input  logic               [             NumLanes-1:0][        31:0] fd_adler_i,
    input  logic               [             NumLanes-1:0][        31:0] fd_bytes_i,
    // Trailer values per lane's encoder (level once final)
    output logic               [             NumLanes-1:0]               trl_valid_o,
    output logic               [             NumLanes-1:0][        31:0] trl_checksum_o,
    output logic               [             NumLanes-1:0][        31:0] trl_isize_o,
    // Output hold per lane: hold the encoder's command (level while the lane's segment is
    // held), and the release of a held command with its final address and capacity
    output logic               [             NumLanes-1:0]               hold_o,
    output logic               [             NumLanes-1:0]               rel_valid_o,
    input  logic               [             NumLanes-1:0]               rel_ready_i,
    output logic               [amp_cfg_pkg::AxiAddrW-1:0]               rel_addr_o,
    output logic               [                     31:0]               rel_cap_o,
    // Output mover's read-DMA and write-DMA requesters
           amp_rd_if.requester                                           mv_rd,
           amp_wr_if.requester                                           mv_wr,
    // Status
    output logic                                                         busy_o
);

  import amp_pkg::*;

  localparam int unsigned UnitFeeder = 0;
  localparam int unsigned UnitLane = 1;
  localparam int unsigned UnitTokBuf = 2;
  localparam int unsigned UnitEncoder = 3;
  localparam int unsigned NumEntries = 2;
  localparam int unsigned NumSrc = NumLanes + NumEntries;
  localparam int unsigned SrcJob = NumLanes;
  localparam int unsigned SlotW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned SrcW = $clog2(NumSrc);
  localparam int unsigned LaneW = (NumLanes > 1) ? $clog2(NumLanes) : 1;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_seg_sched: unknown Config");
  end

  // ---------------------------------------------------------------------------------------------
  // Intake: classification and lane choice
  // ---------------------------------------------------------------------------------------------
  logic                                 lane_busy_q     [  NumLanes];
  logic     [             NumLanes-1:0] lane_free;
  logic                                 any_free;
  logic     [                LaneW-1:0] free_idx;
  logic     [                      7:0] lanes_eff;
  logic                                 multi_seg;
  logic                                 class_ready;
  logic                                 req_fire;
  logic     [             NumLanes-1:0] whole_free;
  logic                                 whole_any;
  logic     [                LaneW-1:0] whole_idx;
  logic                                 whole_fire;
  // Job table: entry e's intake, segment offer and release; ent_old_q is the entry of the
  // older job while both hold one (its segments, releases and moves go first).
  logic                                 ent_old_q;
  logic                                 ent_new;
  logic                                 seg_ent;
  logic                                 rel_ent;
  logic                                 jb_seg_any;
  logic                                 jb_seg_fire;
  amp_seg_t                             jb_seg;
  logic     [                SlotW-1:0] jb_seg_slot;
  logic                                 jb_seg_hold;
  logic                                 jb_rel_fire;
  logic                                 jb_new_ready    [NumEntries];
  logic                                 jb_new_valid    [NumEntries];
  logic                                 jb_seg_valid    [NumEntries];
  logic                                 jb_seg_ready    [NumEntries];
  amp_seg_t                             jb_seg_e        [NumEntries];
  logic     [                SlotW-1:0] jb_seg_slot_e   [NumEntries];
  logic                                 jb_seg_hold_e   [NumEntries];
  logic                                 jb_seg_want     [NumEntries];
  logic                                 jb_seg_soon     [NumEntries];
  logic                                 jb_seg_soon_any;
  logic                                 jb_rel_valid    [NumEntries];
  logic                                 jb_rel_ready    [NumEntries];
  logic     [                SlotW-1:0] jb_rel_slot     [NumEntries];
  logic     [amp_cfg_pkg::AxiAddrW-1:0] jb_rel_addr     [NumEntries];
  logic     [                     31:0] jb_rel_cap      [NumEntries];

  // A segment takes the lowest free lane; a whole job the lowest free lane the segment does
  // not take in the same cycle, so whole jobs are never held behind the job table while a
  // second lane is free.
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) lane_free[l] = !lane_busy_q[l];
    any_free = (lane_free != '0);
    free_idx = '0;
    for (int i = NumLanes - 1; i >= 0; i--) begin
      if (lane_free[i]) free_idx = LaneW'(i);
    end
  end

  always_comb begin
    whole_free = lane_free;
    if (jb_seg_any || jb_seg_soon_any) whole_free[free_idx] = 1'b0;
    whole_any = (whole_free != '0);
    whole_idx = '0;
    for (int i = NumLanes - 1; i >= 0; i--) begin
      if (whole_free[i]) whole_idx = LaneW'(i);
    end
  end

  // Class of the presented job (amp_pkg::cmp_job_class). A whole job waits while the job
  // table's segment takes the only free lane, so that segments are not starved.
  // Readiness: req_desc is decoded only while req_valid is high; with req_valid low it is the
  // dispatcher's previous job, so req_ready is low then. The queue manager picks its next job
  // on req_class_ready, one level per class that does not look at req_desc (a multi-segment
  // job: a free job-table entry; a whole job: a free lane the table's segment does not take),
  // so the class of the previous job never holds the next one back.
  always_comb begin
    lanes_eff = (job.req_desc.lanes == '0) ? 8'(NumLanes) : job.req_desc.lanes;
    multi_seg = (cmp_job_class(job.req_desc.lanes, job.req_desc.src_len, 8'(NumLanes)) == JobMulti);
    if (multi_seg) begin
      class_ready = jb_new_ready[0] || jb_new_ready[1];
    end else begin
      class_ready = whole_any;
    end
    job.req_ready = job.req_valid && class_ready;
    job.req_class_ready[JobWhole] = whole_any;
    job.req_class_ready[JobMulti] = jb_new_ready[0] || jb_new_ready[1];
    req_fire    = job.req_valid && job.req_ready;
    whole_fire  = req_fire && !multi_seg;
    jb_seg_fire = jb_seg_any && any_free;
  end

  // Descriptor fields the path does not use in this build: opcode (always compress here),
  // completion and context addresses, job ID and reserved bytes (queue manager), flags and
  // gather count (the gather translators take them).
  // A whole job has no priming (it starts at the job's first byte).
  logic unused_desc;
  assign unused_desc = ^{job.req_desc.opcode, job.req_desc.reserved2, job.req_desc.reserved1,
                         job.req_desc.reserved0, job.req_desc.flags, job.req_desc.gather_count,
                         job.req_desc.job_id, job.req_desc.ctx_addr, job.req_desc.cmpl_addr};

  // ---------------------------------------------------------------------------------------------
  // Per-lane job state
  // ---------------------------------------------------------------------------------------------
  logic            [NumLanes-1:0]               lane_take;
  logic            [NumLanes-1:0]               lane_finish;
  logic            [NumLanes-1:0]               res_valid_q;
  logic            [NumLanes-1:0]               res_taken;
  logic            [NumLanes-1:0]               aborted_q;
  logic            [NumLanes-1:0]               enc_rd_err;
  logic            [NumLanes-1:0][NumUnits-1:0] fork_q;
  amp_seg_t        [NumLanes-1:0]               seg_q;
  amp_job_result_t [NumLanes-1:0]               res_q;
  amp_job_result_t [NumLanes-1:0]               res_d;
  logic            [  NumSrc-1:0]               src_req;
  logic            [  NumSrc-1:0]               src_grant;
  logic            [    SrcW-1:0]               src_idx;
  logic                                         src_any;
  logic                                         out_load;
  logic            [NumLanes-1:0]               lane_job_q;
  logic            [NumLanes-1:0]               lane_ent_q;
  logic            [NumLanes-1:0]               lane_hold_q;
  logic            [NumLanes-1:0][   SlotW-1:0] lane_slot_q;
  logic            [NumLanes-1:0]               lane_job_run;
  logic            [NumLanes-1:0]               fin_pick;
  logic                                         jb_stop        [NumEntries];
  logic                                         jb_trl_valid   [NumEntries];
  logic            [        31:0]               jb_trl_checksum[NumEntries];
  logic            [        31:0]               jb_trl_isize   [NumEntries];

  // The command of a new job.
  amp_seg_t                                     new_seg;

  always_comb begin
    new_seg           = '0;
    new_seg.tag       = job.req_tag;
    new_seg.format    = job.req_desc.format;
    new_seg.level     = job.req_desc.level;
    new_seg.huff      = job.req_desc.huff;
    new_seg.first     = 1'b1;
    new_seg.last      = 1'b1;
    new_seg.prime_len = '0;
    new_seg.seg_len   = job.req_desc.src_len;
    new_seg.src_addr  = job.req_desc.src_addr;
    new_seg.dst_addr  = job.req_desc.dst_addr;
    new_seg.dst_cap   = job.req_desc.dst_cap;
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    logic [NumUnits-1:0] fork_new;
    logic                abort_hit;
    logic                seg_here;

    always_comb begin
      seg_here = jb_seg_fire && (free_idx == LaneW'(l));
      lane_take[l] = seg_here || (whole_fire && (whole_idx == LaneW'(l)));
      fork_new = '0;
      fork_new[UnitFeeder] = 1'b1;
      // The lane's command follows the segment it takes: a job-table segment carries its own
      // job's coding, the pending request's descriptor may be another job's.
      fork_new[UnitLane] = seg_here ? (jb_seg.huff != HuffStored) :
                                      (job.req_desc.huff != HuffStored);
      fork_new[UnitTokBuf] = 1'b1;
      fork_new[UnitEncoder] = 1'b1;
      abort_hit = job.abort_valid && lane_busy_q[l] && (seg_q[l].tag.queue == job.abort_queue);
      // Complete: every unit took the command, the encoder is done, the feeder's input ended.
      lane_finish[l]      = lane_busy_q[l] && !res_valid_q[l] && (fork_q[l] == '0) &&
                            enc_done_valid_i[l] && fd_done_i[l];
      enc_done_ready_o[l] = lane_finish[l];
      seg_valid_o[l] = fork_q[l];
      seg_o[l] = seg_q[l];
      abort_o[l] = aborted_q[l] || (lane_job_q[l] && lane_busy_q[l] && jb_stop[lane_ent_q[l]]);
      // The feeder's done level belongs to this segment only once the feeder took it.
      lane_job_run[l] = lane_job_q[l] && lane_busy_q[l] && !fork_q[l][UnitFeeder];
      trl_valid_o[l] = lane_job_q[l] ? jb_trl_valid[lane_ent_q[l]] : fd_done_i[l];
      trl_checksum_o[l] = lane_job_q[l] ? jb_trl_checksum[lane_ent_q[l]] :
                          ((seg_q[l].format == FmtZlib) ? fd_adler_i[l] : fd_crc_i[l]);
      trl_isize_o[l] = lane_job_q[l] ? jb_trl_isize[lane_ent_q[l]] : fd_bytes_i[l];
      // The release goes to the lane that holds the released entry's segment slot.
      hold_o[l] = lane_hold_q[l];
      rel_valid_o[l] = jb_rel_valid[rel_ent] && lane_job_q[l] && lane_busy_q[l] &&
                       (lane_ent_q[l] == rel_ent) && (lane_slot_q[l] == jb_rel_slot[rel_ent]);
    end

    // Result: first error in the order abort, read, write. A segment of a multi-segment job
    // reports its own error only: the job layer gives the job's stop or abort.
    always_comb begin
      res_d[l]                = '0;
      res_d[l].produced       = enc_done_bytes_i[l];
      res_d[l].checksum       = (seg_q[l].format == FmtZlib) ? fd_adler_i[l] : fd_crc_i[l];
      res_d[l].err_bit_offset = '0;
      if (aborted_q[l] && !lane_job_q[l]) begin
        res_d[l].err_code = ErrAborted;
      end else if (fd_err_i[l] != ErrNone) begin
        res_d[l].err_code = fd_err_i[l];
      end else begin
        res_d[l].err_code = enc_done_err_i[l];
      end
      // A write error or an overflow drops output, not input: the whole source was read.
      // An abort or a read error (the feeder's, or the encoder's re-read of a stored block)
      // cuts the input short, and then nothing counts as consumed.
      enc_rd_err[l] = (enc_done_err_i[l] == ErrRdSlverr) || (enc_done_err_i[l] == ErrRdDecerr);
      res_d[l].consumed = (aborted_q[l] || (fd_err_i[l] != ErrNone) || enc_rd_err[l]) ?
                          '0 : seg_q[l].seg_len;
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        lane_busy_q[l] <= 1'b0;
        res_valid_q[l] <= 1'b0;
        aborted_q[l]   <= 1'b0;
        fork_q[l]      <= '0;
        lane_job_q[l]  <= 1'b0;
        lane_hold_q[l] <= 1'b0;
      end else begin
        if (lane_take[l]) begin
          lane_busy_q[l] <= 1'b1;
          fork_q[l]      <= fork_new;
          lane_job_q[l]  <= seg_here;
          lane_hold_q[l] <= seg_here && jb_seg_hold;
        end else begin
          fork_q[l] <= fork_q[l] & ~seg_ready_i[l];
          if (res_taken[l]) lane_busy_q[l] <= 1'b0;
        end
        if (lane_finish[l]) begin
          res_valid_q[l] <= 1'b1;
        end else if (res_taken[l]) begin
          res_valid_q[l] <= 1'b0;
        end
        if (lane_take[l] || res_taken[l]) begin
          aborted_q[l] <= 1'b0;
        end else if (abort_hit) begin
          aborted_q[l] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_take[l]) begin
        seg_q[l]       <= seg_here ? jb_seg : new_seg;
        lane_slot_q[l] <= jb_seg_slot;
        lane_ent_q[l]  <= seg_ent;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_finish[l]) res_q[l] <= res_d[l];
    end
  end

  logic            [           NumEntries-1:0]               jb_res_valid;
  logic            [           NumEntries-1:0]               jb_res_taken;
  amp_job_tag_t                                              jb_res_tag    [NumEntries];
  amp_job_result_t                                           jb_res        [NumEntries];

  // ---------------------------------------------------------------------------------------------
  // Job table: two entries (amp_seg_job each). A new multi-segment job goes to entry 0 when it
  // is free, else to entry 1; the entry already busy then holds the older job. The older
  // job's segment offer, release and move command go first. Each entry's segment ends are
  // taken one a cycle, lowest lane first (a lane's end is pending only once per segment, so
  // none waits long).
  // ---------------------------------------------------------------------------------------------
  logic                                                      jb_busy       [NumEntries];
  logic            [           NumEntries-1:0][NumLanes-1:0] ent_pick;
  logic            [             NumLanes-1:0]               ent_run       [NumEntries];
  logic                                                      ent_rd_err    [NumEntries];
  logic                                                      fin_valid     [NumEntries];
  logic            [                SlotW-1:0]               fin_slot      [NumEntries];
  amp_err_e                                                  fin_err       [NumEntries];
  logic            [                     31:0]               fin_bytes     [NumEntries];
  logic                                                      mv_cmd_valid  [NumEntries];
  logic                                                      mv_cmd_ready  [NumEntries];
  logic            [amp_cfg_pkg::AxiAddrW-1:0]               mv_cmd_src    [NumEntries];
  logic            [amp_cfg_pkg::AxiAddrW-1:0]               mv_cmd_dst    [NumEntries];
  logic            [                     31:0]               mv_cmd_len    [NumEntries];
  logic                                                      mv_done_valid [NumEntries];
  logic                                                      mv_done_ready [NumEntries];
  logic                                                      mv_ent;
  logic                                                      mv_any;
  logic                                                      mv_ready;
  logic                                                      mv_done_any;
  logic                                                      mv_done_tag;
  amp_err_e                                                  mv_done_err;
  logic            [                     31:0]               mv_done_bytes;
  logic                                                      mv_busy;

  always_comb begin
    ent_new = jb_new_ready[0] ? 1'b0 : 1'b1;
    seg_ent = jb_seg_valid[ent_old_q] ? ent_old_q : !ent_old_q;
    // The younger job's segment waits while the older one has a segment to dispatch, so
    // that the older job's segments keep dispatch order; the lowest free lane is kept for a
    // segment that only waits the few cycles of its predecessors' placement.
    jb_seg_any = jb_seg_valid[seg_ent] && ((seg_ent == ent_old_q) || !jb_seg_want[ent_old_q]);
    jb_seg_soon_any = jb_seg_soon[0] || jb_seg_soon[1];
    rel_ent = jb_rel_valid[ent_old_q] ? ent_old_q : !ent_old_q;
    mv_ent = mv_cmd_valid[ent_old_q] ? ent_old_q : !ent_old_q;
    mv_any = mv_cmd_valid[0] || mv_cmd_valid[1];
  end

  always_comb begin
    jb_seg = jb_seg_e[seg_ent];
    jb_seg_slot = jb_seg_slot_e[seg_ent];
    jb_seg_hold = jb_seg_hold_e[seg_ent];
    jb_rel_fire = |(rel_valid_o & rel_ready_i);
    rel_addr_o = jb_rel_addr[rel_ent];
    rel_cap_o = jb_rel_cap[rel_ent];
  end

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      jb_new_valid[e]  = job.req_valid && multi_seg && (ent_new == 1'(e));
      jb_seg_ready[e]  = any_free && jb_seg_any && (seg_ent == 1'(e));
      jb_rel_ready[e]  = jb_rel_fire && (rel_ent == 1'(e));
      mv_cmd_ready[e]  = mv_ready && (mv_ent == 1'(e));
      mv_done_valid[e] = mv_done_any && (mv_done_tag == 1'(e));
    end
  end

  // The older entry: the one already busy when a job enters the other.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ent_old_q <= 1'b0;
    end else if (req_fire && multi_seg) begin
      ent_old_q <= jb_busy[!ent_new] ? !ent_new : ent_new;
    end
  end

  // Segment ends per entry, lowest lane first. A read error of a feeder that took a segment
  // of the entry (ent_run: its error level of an earlier command is cleared by then) stops
  // the entry's job in the next cycle; the feeder's error level is a register.
  always_comb begin
    ent_pick = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      fin_valid[e]  = 1'b0;
      fin_slot[e]   = '0;
      fin_err[e]    = ErrNone;
      fin_bytes[e]  = '0;
      ent_rd_err[e] = 1'b0;
      for (int l = NumLanes - 1; l >= 0; l--) begin
        ent_run[e][l] = lane_job_run[l] && (lane_ent_q[l] == 1'(e));
        if (ent_run[e][l] && (fd_err_i[l] != ErrNone)) ent_rd_err[e] = 1'b1;
        if (res_valid_q[l] && lane_job_q[l] && (lane_ent_q[l] == 1'(e))) begin
          ent_pick[e]    = '0;
          ent_pick[e][l] = 1'b1;
          fin_valid[e]   = 1'b1;
          fin_slot[e]    = lane_slot_q[l];
          fin_err[e]     = res_q[l].err_code;
          fin_bytes[e]   = res_q[l].produced;
        end
      end
    end
    fin_pick = ent_pick[0] | ent_pick[1];
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry
    amp_seg_job #(
        .Config(Config)
    ) u_job (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .new_valid_i    (jb_new_valid[e]),
        .new_ready_o    (jb_new_ready[e]),
        .new_tag_i      (job.req_tag),
        .new_desc_i     (job.req_desc),
        .new_lanes_i    (lanes_eff),
        .abort_valid_i  (job.abort_valid),
        .abort_queue_i  (job.abort_queue),
        .seg_valid_o    (jb_seg_valid[e]),
        .seg_ready_i    (jb_seg_ready[e]),
        .seg_o          (jb_seg_e[e]),
        .seg_slot_o     (jb_seg_slot_e[e]),
        .seg_hold_o     (jb_seg_hold_e[e]),
        .seg_want_o     (jb_seg_want[e]),
        .seg_soon_o     (jb_seg_soon[e]),
        .lane_job_i     (ent_run[e]),
        .lane_slot_i    (lane_slot_q),
        .fd_done_i      (fd_done_i),
        .fd_crc_i       (fd_crc_i),
        .fd_adler_i     (fd_adler_i),
        .rd_err_i       (ent_rd_err[e]),
        .fin_valid_i    (fin_valid[e]),
        .fin_slot_i     (fin_slot[e]),
        .fin_err_i      (fin_err[e]),
        .fin_bytes_i    (fin_bytes[e]),
        .rel_valid_o    (jb_rel_valid[e]),
        .rel_ready_i    (jb_rel_ready[e]),
        .rel_slot_o     (jb_rel_slot[e]),
        .rel_addr_o     (jb_rel_addr[e]),
        .rel_cap_o      (jb_rel_cap[e]),
        .stop_o         (jb_stop[e]),
        .trl_valid_o    (jb_trl_valid[e]),
        .trl_checksum_o (jb_trl_checksum[e]),
        .trl_isize_o    (jb_trl_isize[e]),
        .res_valid_o    (jb_res_valid[e]),
        .res_ready_i    (jb_res_taken[e]),
        .res_tag_o      (jb_res_tag[e]),
        .res_o          (jb_res[e]),
        .mv_cmd_valid_o (mv_cmd_valid[e]),
        .mv_cmd_ready_i (mv_cmd_ready[e]),
        .mv_cmd_src_o   (mv_cmd_src[e]),
        .mv_cmd_dst_o   (mv_cmd_dst[e]),
        .mv_cmd_len_o   (mv_cmd_len[e]),
        .mv_done_valid_i(mv_done_valid[e]),
        .mv_done_ready_o(mv_done_ready[e]),
        .mv_done_err_i  (mv_done_err),
        .mv_done_bytes_i(mv_done_bytes),
        .busy_o         (jb_busy[e])
    );
  end

  // One mover for both entries: its results return in command order with the entry's tag.
  amp_seg_mover #(
      .MaxMoves(NumLanes),
      .TagW    (1)
  ) u_mover (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (mv_any),
      .cmd_ready_o (mv_ready),
      .cmd_src_i   (mv_cmd_src[mv_ent]),
      .cmd_dst_i   (mv_cmd_dst[mv_ent]),
      .cmd_len_i   (mv_cmd_len[mv_ent]),
      .cmd_tag_i   (mv_ent),
      .done_valid_o(mv_done_any),
      .done_ready_i(mv_done_ready[mv_done_tag]),
      .done_err_o  (mv_done_err),
      .done_bytes_o(mv_done_bytes),
      .done_tag_o  (mv_done_tag),
      .busy_o      (mv_busy),
      .rd          (mv_rd),
      .wr          (mv_wr)
  );

  // ---------------------------------------------------------------------------------------------
  // Done output: round robin over the lanes and the job table's entries
  // ---------------------------------------------------------------------------------------------
  logic            done_valid_q;
  amp_job_tag_t    done_tag_q;
  amp_job_result_t done_res_q;
  amp_job_tag_t    done_tag_d;
  amp_job_result_t done_res_d;

  always_comb begin
    src_req  = {jb_res_valid, res_valid_q & ~lane_job_q};
    out_load = src_any && (!done_valid_q || job.done_ready);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      res_taken[l] = (out_load && src_grant[l]) || fin_pick[l];
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      jb_res_taken[e] = out_load && src_grant[SrcJob+e];
    end
  end

  amp_arb_rr #(
      .N(NumSrc)
  ) u_done_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (src_req),
      .grant_o      (src_grant),
      .grant_idx_o  (src_idx),
      .grant_valid_o(src_any),
      .accept_i     (out_load)
  );

  always_comb begin
    done_tag_d = '0;
    done_res_d = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (src_idx == SrcW'(l)) begin
        done_tag_d = seg_q[l].tag;
        done_res_d = res_q[l];
      end
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (src_idx == SrcW'(SrcJob + e)) begin
        done_tag_d = jb_res_tag[e];
        done_res_d = jb_res[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else if (out_load) begin
      done_valid_q <= 1'b1;
    end else if (job.done_ready) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      done_tag_q <= done_tag_d;
      done_res_q <= done_res_d;
    end
  end

  always_comb begin
    job.done_valid  = done_valid_q;
    job.done_tag    = done_tag_q;
    job.done_result = done_res_q;
    busy_o          = done_valid_q || jb_busy[0] || jb_busy[1] || mv_busy;
    for (int unsigned l = 0; l < NumLanes; l++) busy_o = busy_o || lane_busy_q[l];
  end

endmodule
