// amp_seg_sched: segment scheduler of the compression path (doc/units/segment_scheduler.rst).
// Function: takes compress jobs from the queue manager. A gather job or a non-compress opcode
//   completes at once with ErrUnsupported. A job of more than one segment goes to the job
//   layer (amp_seg_job), whose segment commands have priority on free lanes; any other job
//   goes whole to the lowest-numbered free lane as one segment command. A fork offers each
//   lane's command to each unit of the lane on its own valid/ready pair (the match-search lane
//   gets no command for a stored segment: the coding of the segment taken, never of another
//   job's pending request). A lane's segment ends when its encoder reports done and
//   its feeder reports its input ended; a whole job's result, the job layer's results and the
//   immediate results go through a round-robin arbiter into the registered done output.
// Output hold: hold_o[l] is high while lane l runs a segment the job layer holds; the job
//   layer's release goes to the lane whose segment holds the released slot (rel_*).
// Abort: a queue abort marks the lanes (and an immediate result) of that queue, and the job
//   layer's stop marks its lanes; the mark is the lane's abort_o level until the lane is free.
// Latency: job accepted to command valid 1 cycle; lane done to job.done_valid 2 cycles.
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
  localparam int unsigned NumSrc = NumLanes + 2;
  localparam int unsigned SrcImm = NumLanes;
  localparam int unsigned SrcJob = NumLanes + 1;
  localparam int unsigned SlotW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned SrcW = $clog2(NumSrc);
  localparam int unsigned LaneW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam logic [31:0] SegSplitBytes = 32'd65536;
  localparam logic [31:0] SegMaxBytes = 32'd524288;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_seg_sched: unknown Config");
  end

  // ---------------------------------------------------------------------------------------------
  // Intake: classification and lane choice
  // ---------------------------------------------------------------------------------------------
  logic                        lane_busy_q  [NumLanes];
  logic         [NumLanes-1:0] lane_free;
  logic                        any_free;
  logic         [   LaneW-1:0] free_idx;
  logic         [         7:0] lanes_eff;
  logic                        multi_seg;
  logic                        unsupported;
  logic                        req_fire;
  logic                        jb_new_ready;
  logic                        jb_seg_valid;
  logic                        jb_seg_fire;
  amp_seg_t                    jb_seg;
  logic         [   SlotW-1:0] jb_seg_slot;
  logic                        jb_seg_hold;
  logic                        jb_rel_valid;
  logic                        jb_rel_ready;
  logic         [   SlotW-1:0] jb_rel_slot;
  logic                        imm_valid_q;
  amp_job_tag_t                imm_tag_q;
  amp_err_e                    imm_err_q;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) lane_free[l] = !lane_busy_q[l];
    any_free = (lane_free != '0);
    free_idx = '0;
    for (int i = NumLanes - 1; i >= 0; i--) begin
      if (lane_free[i]) free_idx = LaneW'(i);
    end
  end

  // Segment count above 1 (doc/compressed_output.rst): n = min(L, max(1, ceil(N / 65536)))
  // exceeds 1 when L >= 2 and N > 65536; with n = 1, ceil(N / n) > 524288 raises it.
  // A whole job waits while the job layer offers a segment, so that segments are not starved.
  always_comb begin
    lanes_eff = (job.req_desc.lanes == '0) ? 8'(NumLanes) : job.req_desc.lanes;
    multi_seg   = ((lanes_eff >= 8'd2) && (job.req_desc.src_len > SegSplitBytes)) ||
                  (job.req_desc.src_len > SegMaxBytes);
    unsupported = (job.req_desc.opcode != OpCompress) || job.req_desc.flags[FlagGatherBit];
    if (unsupported) begin
      job.req_ready = !imm_valid_q;
    end else if (multi_seg) begin
      job.req_ready = jb_new_ready;
    end else begin
      job.req_ready = any_free && !jb_seg_valid;
    end
    req_fire    = job.req_valid && job.req_ready;
    jb_seg_fire = jb_seg_valid && any_free;
  end

  // Descriptor fields the path does not use in this build: completion and context addresses,
  // job ID and reserved bytes (queue manager), gather count (gather lists are not read yet).
  // A whole job has no priming (it starts at the job's first byte).
  logic unused_desc;
  assign unused_desc = ^{job.req_desc.reserved2, job.req_desc.reserved1, job.req_desc.reserved0,
                         job.req_desc.gather_count, job.req_desc.job_id, job.req_desc.ctx_addr,
                         job.req_desc.cmpl_addr};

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
  logic            [NumLanes-1:0]               lane_hold_q;
  logic            [NumLanes-1:0][   SlotW-1:0] lane_slot_q;
  logic            [NumLanes-1:0]               lane_job_run;
  logic            [NumLanes-1:0]               fin_pick;
  logic                                         jb_stop;
  logic                                         jb_trl_valid;
  logic            [        31:0]               jb_trl_checksum;
  logic            [        31:0]               jb_trl_isize;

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

    always_comb begin
      lane_take[l] = ((req_fire && !unsupported && !multi_seg) || jb_seg_fire) &&
                     (free_idx == LaneW'(l));
      fork_new = '0;
      fork_new[UnitFeeder] = 1'b1;
      // The lane's command follows the segment it takes: a job-layer segment carries the
      // running job's coding, the pending request's descriptor may be another job's.
      fork_new[UnitLane] = jb_seg_fire ? (jb_seg.huff != HuffStored) :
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
      abort_o[l] = aborted_q[l] || (lane_job_q[l] && lane_busy_q[l] && jb_stop);
      // The feeder's done level belongs to this segment only once the feeder took it.
      lane_job_run[l] = lane_job_q[l] && lane_busy_q[l] && !fork_q[l][UnitFeeder];
      trl_valid_o[l] = lane_job_q[l] ? jb_trl_valid : fd_done_i[l];
      trl_checksum_o[l] = lane_job_q[l] ? jb_trl_checksum :
                          ((seg_q[l].format == FmtZlib) ? fd_adler_i[l] : fd_crc_i[l]);
      trl_isize_o[l] = lane_job_q[l] ? jb_trl_isize : fd_bytes_i[l];
      // The release goes to the lane that holds the released segment's slot.
      hold_o[l] = lane_hold_q[l];
      rel_valid_o[l] = jb_rel_valid && lane_job_q[l] && lane_busy_q[l] &&
                       (lane_slot_q[l] == jb_rel_slot);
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
          lane_job_q[l]  <= jb_seg_fire;
          lane_hold_q[l] <= jb_seg_fire && jb_seg_hold;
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
        seg_q[l]       <= jb_seg_fire ? jb_seg : new_seg;
        lane_slot_q[l] <= jb_seg_slot;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_finish[l]) res_q[l] <= res_d[l];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Immediate results
  // ---------------------------------------------------------------------------------------------
  logic imm_taken;
  logic jb_res_valid;
  logic jb_res_taken;
  amp_job_tag_t jb_res_tag;
  amp_job_result_t jb_res;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      imm_valid_q <= 1'b0;
    end else if (req_fire && unsupported) begin
      imm_valid_q <= 1'b1;
    end else if (imm_taken) begin
      imm_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire && unsupported) begin
      imm_tag_q <= job.req_tag;
      imm_err_q <= ErrUnsupported;
    end else if (job.abort_valid && imm_valid_q && (imm_tag_q.queue == job.abort_queue)) begin
      imm_err_q <= ErrAborted;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job layer: one multi-segment job; its segments' ends are taken one a cycle, lowest lane
  // first (a lane's end is pending only once per segment, so none waits long)
  // ---------------------------------------------------------------------------------------------
  logic                 jb_busy;
  logic                 fin_valid;
  logic     [SlotW-1:0] fin_slot;
  amp_err_e             fin_err;
  logic     [     31:0] fin_bytes;

  always_comb begin
    fin_pick  = '0;
    fin_valid = 1'b0;
    fin_slot  = '0;
    fin_err   = ErrNone;
    fin_bytes = '0;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      if (res_valid_q[l] && lane_job_q[l]) begin
        fin_pick = '0;
        fin_pick[l] = 1'b1;
        fin_valid = 1'b1;
        fin_slot = lane_slot_q[l];
        fin_err = res_q[l].err_code;
        fin_bytes = res_q[l].produced;
      end
    end
  end

  assign jb_rel_ready = |(rel_valid_o & rel_ready_i);

  amp_seg_job #(
      .Config(Config)
  ) u_job (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .new_valid_i   (job.req_valid && !unsupported && multi_seg),
      .new_ready_o   (jb_new_ready),
      .new_tag_i     (job.req_tag),
      .new_desc_i    (job.req_desc),
      .new_lanes_i   (lanes_eff),
      .abort_valid_i (job.abort_valid),
      .abort_queue_i (job.abort_queue),
      .seg_valid_o   (jb_seg_valid),
      .seg_ready_i   (any_free),
      .seg_o         (jb_seg),
      .seg_slot_o    (jb_seg_slot),
      .seg_hold_o    (jb_seg_hold),
      .lane_job_i    (lane_job_run),
      .lane_slot_i   (lane_slot_q),
      .fd_done_i     (fd_done_i),
      .fd_crc_i      (fd_crc_i),
      .fd_adler_i    (fd_adler_i),
      .fin_valid_i   (fin_valid),
      .fin_slot_i    (fin_slot),
      .fin_err_i     (fin_err),
      .fin_bytes_i   (fin_bytes),
      .rel_valid_o   (jb_rel_valid),
      .rel_ready_i   (jb_rel_ready),
      .rel_slot_o    (jb_rel_slot),
      .rel_addr_o    (rel_addr_o),
      .rel_cap_o     (rel_cap_o),
      .stop_o        (jb_stop),
      .trl_valid_o   (jb_trl_valid),
      .trl_checksum_o(jb_trl_checksum),
      .trl_isize_o   (jb_trl_isize),
      .res_valid_o   (jb_res_valid),
      .res_ready_i   (jb_res_taken),
      .res_tag_o     (jb_res_tag),
      .res_o         (jb_res),
      .mv_rd         (mv_rd),
      .mv_wr         (mv_wr),
      .busy_o        (jb_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Done output: round robin over the lanes and the immediate result
  // ---------------------------------------------------------------------------------------------
  logic            done_valid_q;
  amp_job_tag_t    done_tag_q;
  amp_job_result_t done_res_q;
  amp_job_tag_t    done_tag_d;
  amp_job_result_t done_res_d;

  always_comb begin
    src_req  = {jb_res_valid, imm_valid_q, res_valid_q & ~lane_job_q};
    out_load = src_any && (!done_valid_q || job.done_ready);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      res_taken[l] = (out_load && src_grant[l]) || fin_pick[l];
    end
    imm_taken = out_load && src_grant[SrcImm];
    jb_res_taken = out_load && src_grant[SrcJob];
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
    done_tag_d = imm_tag_q;
    done_res_d = '0;
    done_res_d.err_code = imm_err_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (src_idx == SrcW'(l)) begin
        done_tag_d = seg_q[l].tag;
        done_res_d = res_q[l];
      end
    end
    if (src_idx == SrcW'(SrcJob)) begin
      done_tag_d = jb_res_tag;
      done_res_d = jb_res;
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
    busy_o          = imm_valid_q || done_valid_q || jb_busy;
    for (int unsigned l = 0; l < NumLanes; l++) busy_o = busy_o || lane_busy_q[l];
  end

endmodule
