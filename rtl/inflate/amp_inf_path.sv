// amp_inf_path: inflate path of Amphora-CDE: job dispatch to num_inf_lanes(Config) lanes.
// Function: a decompress job from the queue manager goes to the lowest-numbered idle lane;
//   lanes report results out of order through a round-robin arbiter; a queue abort is passed
//   to each lane whose job belongs to the queue. Each lane has its own read-DMA and write-DMA
//   requester (index i of rd_dma[] and wr[] is lane i; source reads through a gather
//   translator, doc/units/gather.rst). Keeps each lane's last error code. A
//   middle or last job of a stateful stream waits while a lane runs a stateful job with the
//   same context record, so the jobs of one stream run in order on either lane.
// Latency: job accepted in the cycle a lane is idle; done one cycle after a lane reports
//   (registered lane result, arbiter combinational on it).
// Handshakes: amp_job_if (AXI-style req and done, one-cycle abort).
module amp_inf_path #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Jobs and results
    amp_job_if.engine job_qm,
    // Source reads, one requester per lane
    amp_rd_if.requester rd_dma[amp_cfg_pkg::num_inf_lanes(Config)],
    // Destination writes, one requester per lane
    amp_wr_if.requester wr[amp_cfg_pkg::num_inf_lanes(Config)],
    // Status: lane holds a job; error code of the lane's last job that ended in error
    output logic [amp_cfg_pkg::num_inf_lanes(Config)-1:0] lane_busy_o,
    output logic [amp_cfg_pkg::num_inf_lanes(Config)-1:0][7:0] lane_last_err_o,
    // Debug and performance unit: per-lane events, registered (lanes past NumLanes are 0)
    output amp_pkg::amp_inf_evt_t dbg_evt_o,
    // Debug window target per lane: the copy engine's history
    amp_dbg_win_if.tgt win_hist[amp_cfg_pkg::num_inf_lanes(Config)],
    // Block-boundary hold and step per lane
    amp_dbg_blk_if.lane blk[amp_cfg_pkg::num_inf_lanes(Config)]
);

  localparam int unsigned NumLanes = amp_cfg_pkg::num_inf_lanes(Config);
  localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config);
  localparam int unsigned LaneIdxW = (NumLanes > 1) ? $clog2(NumLanes) : 1;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_inf_path: unknown Config %0d", Config);
  end

  logic                     [NumLanes-1:0] lane_ready;
  logic                     [NumLanes-1:0] lane_valid;
  logic                     [NumLanes-1:0] lane_sel;
  logic                     [NumLanes-1:0] lane_abort;
  logic                     [NumLanes-1:0] done_valid;
  logic                     [NumLanes-1:0] done_ready;
  logic                     [NumLanes-1:0] done_grant;
  logic                     [LaneIdxW-1:0] done_idx;
  logic                                    done_any;
  amp_pkg::amp_job_tag_t                   done_tag         [NumLanes];
  amp_pkg::amp_job_result_t                done_result      [NumLanes];
  logic                     [NumLanes-1:0] lane_busy;
  logic                     [NumLanes-1:0] lane_queue_hit;
  logic                     [NumLanes-1:0] lane_ctx_busy;
  logic                     [        47:0] lane_ctx_addr    [NumLanes];
  logic                     [NumLanes-1:0] ctx_hit;
  logic                                    req_reads_ctx;
  logic                                    req_hold;
  logic                     [         1:0] evt_symbols      [NumLanes];
  logic                     [NumLanes-1:0] evt_block_end;
  logic                     [NumLanes-1:0] evt_stall_decode;

  // -------------------------------------------------------------------------------------------
  // Source gather (doc/units/gather.rst): the jobs past the gather table (descriptor
  // unchanged); each lane's source reads pass its gather translator, loaded when the lane takes
  // a job.
  // -------------------------------------------------------------------------------------------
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
  logic                            [NumLanes-1:0]                          gth_take;
  logic                            [NumLanes-1:0][amp_pkg::CacheSlotW-1:0] gth_slot;
  amp_gather_pkg::amp_gather_cfg_t [NumLanes-1:0]                          gth_cfg;
  logic                            [NumLanes-1:0]                          gth_err;

  amp_gather_jobs #(
      .NumReq(NumLanes)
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

  for (genvar i = 0; i < NumLanes; i++) begin : gen_gather
    assign gth_take[i] = lane_valid[i] && lane_ready[i];
    assign gth_slot[i] = job.req_tag.slot;

    amp_gather #(
        .DataW(DataW)
    ) u_gather (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_load_i  (gth_take[i]),
        .cfg_i       (gth_cfg[i]),
        .up          (rd[i]),
        .dn          (rd_dma[i]),
        .gather_err_o(gth_err[i])
    );
  end

  // A job that reads a record (middle or last) must not pass the job that writes it. req_desc
  // is decoded only while req_valid is high (req_ready is low otherwise); the queue manager
  // picks its next job on req_class_ready, the lanes' readiness alone (every decompress job
  // is of class JobWhole).
  always_comb begin
    req_reads_ctx = job.req_desc.flags[amp_pkg::FlagMiddleBit] ||
                    (job.req_desc.flags[amp_pkg::FlagLastBit] &&
                     !job.req_desc.flags[amp_pkg::FlagFirstBit]);
    for (int unsigned i = 0; i < NumLanes; i++) begin
      ctx_hit[i] = lane_ctx_busy[i] && (lane_ctx_addr[i] == job.req_desc.ctx_addr[47:0]);
    end
    req_hold = req_reads_ctx && (ctx_hit != '0);
  end

  // Dispatch to the lowest-numbered ready lane
  always_comb begin
    lane_sel = '0;
    for (int i = NumLanes - 1; i >= 0; i--) begin
      if (lane_ready[i]) lane_sel = NumLanes'(1) << i;
    end
    lane_valid    = lane_sel & {NumLanes{job.req_valid && !req_hold}};
    job.req_ready = job.req_valid && |lane_ready && !req_hold;
    job.req_class_ready = {amp_pkg::NumJobClasses{|lane_ready}};
  end

  // Abort: every lane whose job is of the queue
  for (genvar i = 0; i < NumLanes; i++) begin : gen_abort
    assign lane_queue_hit[i] = lane_busy[i] && (done_tag[i].queue == job.abort_queue);
    assign lane_abort[i]     = job.abort_valid && lane_queue_hit[i];
  end

  for (genvar i = 0; i < NumLanes; i++) begin : gen_lane
    amp_inf_lane #(
        .DataW   (DataW),
        .RdChunks(amp_cfg_pkg::inf_rd_chunks(Config)),
        .RdChunkBeats(amp_cfg_pkg::inf_rd_chunk_beats(Config)),
        .MaxWrOut(amp_cfg_pkg::max_wr_outstanding(Config))
    ) u_lane (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .job_valid_i       (lane_valid[i]),
        .job_ready_o       (lane_ready[i]),
        .job_desc_i        (job.req_desc),
        .job_tag_i         (job.req_tag),
        .abort_i           (lane_abort[i]),
        .done_valid_o      (done_valid[i]),
        .done_ready_i      (done_ready[i]),
        .done_tag_o        (done_tag[i]),
        .done_result_o     (done_result[i]),
        .busy_o            (lane_busy[i]),
        .ctx_busy_o        (lane_ctx_busy[i]),
        .ctx_addr_o        (lane_ctx_addr[i]),
        .rd                (rd[i]),
        .wr                (wr[i]),
        .blk               (blk[i]),
        .win_hist          (win_hist[i]),
        .evt_symbols_o     (evt_symbols[i]),
        .evt_block_end_o   (evt_block_end[i]),
        .evt_stall_decode_o(evt_stall_decode[i])
    );
  end

  // Results: round robin over the lanes that report
  amp_arb_rr #(
      .N(NumLanes)
  ) u_done_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (done_valid),
      .grant_o      (done_grant),
      .grant_idx_o  (done_idx),
      .grant_valid_o(done_any),
      .accept_i     (job.done_valid && job.done_ready)
  );

  always_comb begin
    job.done_valid  = done_any;
    job.done_tag    = done_tag[done_idx];
    job.done_result = done_result[done_idx];
    done_ready      = done_grant & {NumLanes{job.done_ready}};
  end

  // Last error per lane (INF_STATUS.LAST_ERR), taken when the result is accepted
  for (genvar i = 0; i < NumLanes; i++) begin : gen_last_err
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        lane_last_err_o[i] <= 8'(amp_pkg::ErrNone);
      end else if (done_valid[i] && done_ready[i] &&
                   done_result[i].err_code != amp_pkg::ErrNone) begin
        lane_last_err_o[i] <= 8'(done_result[i].err_code);
      end
    end
  end

  assign lane_busy_o = lane_busy;

  // Debug events of each lane, from its DMA handshakes (doc/units/debug_perf.rst).
  if (NumLanes > amp_pkg::EvtInfLanes) begin : gen_check_evt
    $fatal(1, "amp_inf_path: more lanes than the debug event structure holds");
  end

  for (genvar i = 0; i < amp_pkg::EvtInfLanes; i++) begin : gen_evt
    if (i < NumLanes) begin : gen_lane_evt
      amp_pkg::amp_inf_lane_evt_t evt_d;

      always_comb begin
        evt_d = '0;
        if (rd[i].rsp_valid && rd[i].rsp_ready) begin
          evt_d.bytes_in = amp_pkg::EvtBytesW'(rd[i].rsp_bytes);
        end
        if (wr[i].dat_valid && wr[i].dat_ready) begin
          evt_d.bytes_out = amp_pkg::EvtBytesW'(wr[i].dat_bytes);
        end
        evt_d.stall_copy   = wr[i].dat_valid && !wr[i].dat_ready;
        evt_d.symbols      = amp_pkg::EvtInfSymW'(evt_symbols[i]);
        evt_d.block_end    = evt_block_end[i];
        evt_d.stall_decode = evt_stall_decode[i];
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          dbg_evt_o[i] <= '0;
        end else begin
          dbg_evt_o[i] <= evt_d;
        end
      end
    end else begin : gen_no_lane_evt
      assign dbg_evt_o[i] = '0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Debug window and block hold: each lane answers win_hist[i] from its copy engine's history
  // and takes blk[i] (connected at the lane instance above).
  // -------------------------------------------------------------------------------------------

endmodule
