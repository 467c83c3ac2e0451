// amp_qm_dispatch: job dispatch, engine results and abort pulses of the queue manager.
// Function: for each path (compression, inflate) whose engine can take a job, takes the
//   cache's candidate slot, reads its descriptor (the two paths share the RAM read port and
//   alternate) and holds it in the path's request register until req_ready. Takes the
//   engines' done reports one per cycle (the paths alternate when both are valid) and
//   registers them into the cache. Sends the abort of a pending queue to both paths at once,
//   and once more after the handshake of a job of that queue that sat in the descriptor read
//   stage or a request register.
// Latency: engine req_class_ready to D0 (slot pick, RAM read): 1 cycle; D0 to req_valid: 2
//   cycles, one D0 every other cycle; done handshake to the cache's done bit: 1 cycle; abort
//   pick to abort_valid: 1 cycle.
// Debug: halt_i stops the pick (D0); each step_i pulse allows one pick while halted.
// Handshakes: req and done AXI-style; done_ready of one path is low only while the other path
//   has a done and the turn. abort_valid is a one-cycle pulse on both paths at once.
module amp_qm_dispatch #(
    parameter int unsigned NumQueues = 64
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Block dispatch enable: no new request register load while low
    input logic dispatch_en_i,
    // Cache: the compression path's readiness per job class (registered), candidates (the
    // compress candidate among the slots of a ready class), descriptor read and its data in
    // the next cycle
    output logic [amp_pkg::NumJobClasses-1:0] cmp_class_ok_o,
    input logic [amp_cfg_pkg::DescCacheEntries-1:0] sel_cmp_i,
    input logic [amp_cfg_pkg::DescCacheEntries-1:0] sel_inf_i,
    output logic disp_valid_o,
    output logic [amp_pkg::CacheSlotW-1:0] disp_slot_o,
    input amp_pkg::amp_desc_t disp_desc_i,
    input logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] disp_queue_i,
    // Engine results to the cache
    output logic done_valid_o,
    output logic [amp_pkg::CacheSlotW-1:0] done_slot_o,
    output amp_pkg::amp_job_result_t done_result_o,
    // Abort: queues waiting for their pulse, pulse sent
    input logic [NumQueues-1:0] abort_pend_i,
    output logic abort_sent_valid_o,
    output logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] abort_sent_queue_o,
    // Engine paths
    amp_job_if.manager cmp_job,
    amp_job_if.manager inf_job,
    // Debug halt at a job boundary: no slot is picked while halt_i is high, except one pick
    // after each step_i pulse; idle_o: no job in D1 or a request register, no step pending
    input logic halt_i,
    input logic step_i,
    output logic idle_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned Slots = amp_cfg_pkg::DescCacheEntries;
  localparam int unsigned SlotW = amp_pkg::CacheSlotW;

  typedef enum logic {
    PathCmp = 1'b0,
    PathInf = 1'b1
  } qm_path_e;

  function automatic logic [SlotW-1:0] onehot_idx(input logic [Slots-1:0] vec);
    logic [SlotW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (vec[i]) idx = idx | SlotW'(i);
    end
    return idx;
  endfunction

  // -----------------------------------------------------------------------------------------
  // D0: pick a path and its slot; D1: load the path's request register
  // -----------------------------------------------------------------------------------------
  logic                                               out_cmp_valid_q;
  logic                                               out_inf_valid_q;
  amp_pkg::amp_desc_t                                 out_cmp_desc_q;
  amp_pkg::amp_desc_t                                 out_inf_desc_q;
  amp_pkg::amp_job_tag_t                              out_cmp_tag_q;
  amp_pkg::amp_job_tag_t                              out_inf_tag_q;
  logic                                               d1_valid_q;
  qm_path_e                                           d1_path_q;
  logic                  [                 SlotW-1:0] d1_slot_q;
  qm_path_e                                           turn_q;
  qm_path_e                                           turn_d;
  logic                                               want_cmp;
  logic                                               want_inf;
  logic                                               d0_go;
  qm_path_e                                           d0_path;
  amp_pkg::amp_job_tag_t                              d1_tag;
  logic                                               load_cmp;
  logic                                               load_inf;
  logic                                               cmp_fire;
  logic                                               inf_fire;
  logic                  [amp_pkg::NumJobClasses-1:0] cmp_class_ready_q;
  logic                                               inf_ready_q;

  // A path is served when dispatch is enabled, its request register is empty and its engine
  // showed req_class_ready in the previous cycle without a handshake (compression path: the
  // cache offers only slots of a ready class): the slot is chosen only when the engine can
  // take it, so a job of class 1 that arrives while the engines are busy is not queued behind
  // a class-0 job already waiting in the request register. No slot is
  // picked while a read is in D1: the cache charges the D1 dispatch to its queue's round in
  // that cycle, and the next pick must see the charge (one dispatch every other cycle).
  // Debug halt: a step grants one pick; the credit is taken by that pick (D0), so a step lets
  // exactly one job through however long it waits for a candidate.
  logic                                               pick_en;
  logic                                               step_credit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_credit_q <= 1'b0;
    end else if (step_i || d0_go) begin
      step_credit_q <= step_i || (step_credit_q && !d0_go);
    end
  end

  assign pick_en = dispatch_en_i && (!halt_i || step_credit_q);
  assign idle_o  = !d1_valid_q && !out_cmp_valid_q && !out_inf_valid_q && !step_credit_q;

  always_comb begin
    want_cmp = pick_en && (sel_cmp_i != '0) && !out_cmp_valid_q && !d1_valid_q;
    want_inf = pick_en && (sel_inf_i != '0) && !out_inf_valid_q && !d1_valid_q && inf_ready_q;
    d0_go = want_cmp || want_inf;
    d0_path = (want_cmp && (!want_inf || turn_q == PathCmp)) ? PathCmp : PathInf;
    disp_valid_o = d0_go;
    disp_slot_o = (d0_path == PathCmp) ? onehot_idx(sel_cmp_i) : onehot_idx(sel_inf_i);
    turn_d = turn_q;
    if (want_cmp && want_inf) turn_d = (d0_path == PathCmp) ? PathInf : PathCmp;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      turn_q     <= PathCmp;
    end else begin
      d1_valid_q <= d0_go;
      turn_q     <= turn_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d0_go) begin
      d1_path_q <= d0_path;
      d1_slot_q <= disp_slot_o;
    end
  end

  always_comb begin
    d1_tag.queue = amp_pkg::QueueIdxW'(disp_queue_i);
    d1_tag.slot  = d1_slot_q;
    load_cmp     = d1_valid_q && (d1_path_q == PathCmp);
    load_inf     = d1_valid_q && (d1_path_q == PathInf);
    cmp_fire     = out_cmp_valid_q && cmp_job.req_ready;
    inf_fire     = out_inf_valid_q && inf_job.req_ready;
  end

  // Engine readiness per job class, registered: req_class_ready does not look at req_desc,
  // which with the request register empty is the previous job's, so the pick never depends
  // on the job before (req_ready is used only for the handshake). A handshake takes the
  // engine's free capacity, so readiness is seen again only from the cycle after it. Every
  // decompress job is of class JobWhole.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmp_class_ready_q <= '0;
      inf_ready_q       <= 1'b0;
    end else begin
      cmp_class_ready_q <= cmp_job.req_class_ready & {amp_pkg::NumJobClasses{!cmp_fire}};
      inf_ready_q       <= inf_job.req_class_ready[amp_pkg::JobWhole] && !inf_fire;
    end
  end

  assign cmp_class_ok_o = cmp_class_ready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_cmp_valid_q <= 1'b0;
      out_inf_valid_q <= 1'b0;
    end else begin
      if (load_cmp || cmp_fire) out_cmp_valid_q <= load_cmp;
      if (load_inf || inf_fire) out_inf_valid_q <= load_inf;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_cmp) begin
      out_cmp_desc_q <= disp_desc_i;
      out_cmp_tag_q  <= d1_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_inf) begin
      out_inf_desc_q <= disp_desc_i;
      out_inf_tag_q  <= d1_tag;
    end
  end

  always_comb begin
    cmp_job.req_valid = out_cmp_valid_q;
    cmp_job.req_desc  = out_cmp_desc_q;
    cmp_job.req_tag   = out_cmp_tag_q;
    inf_job.req_valid = out_inf_valid_q;
    inf_job.req_desc  = out_inf_desc_q;
    inf_job.req_tag   = out_inf_tag_q;
  end

  // -----------------------------------------------------------------------------------------
  // Engine results: one per cycle, the paths alternate when both are valid
  // -----------------------------------------------------------------------------------------
  qm_path_e                             done_turn_q;
  qm_path_e                             done_turn_d;
  logic                                 done_cmp_fire;
  logic                                 done_inf_fire;
  logic                                 done_valid_q;
  logic                     [SlotW-1:0] done_slot_q;
  amp_pkg::amp_job_result_t             done_result_q;

  always_comb begin
    cmp_job.done_ready = !inf_job.done_valid || (done_turn_q == PathCmp);
    inf_job.done_ready = !cmp_job.done_valid || (done_turn_q == PathInf);
    done_cmp_fire      = cmp_job.done_valid && cmp_job.done_ready;
    done_inf_fire      = inf_job.done_valid && inf_job.done_ready;
    done_turn_d        = done_turn_q;
    if (cmp_job.done_valid && inf_job.done_valid) begin
      done_turn_d = (done_turn_q == PathCmp) ? PathInf : PathCmp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_turn_q  <= PathCmp;
      done_valid_q <= 1'b0;
    end else begin
      done_turn_q  <= done_turn_d;
      done_valid_q <= done_cmp_fire || done_inf_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_cmp_fire || done_inf_fire) begin
      done_slot_q   <= done_cmp_fire ? cmp_job.done_tag.slot : inf_job.done_tag.slot;
      done_result_q <= done_cmp_fire ? cmp_job.done_result : inf_job.done_result;
    end
  end

  always_comb begin
    done_valid_o  = done_valid_q;
    done_slot_o   = done_slot_q;
    done_result_o = done_result_q;
  end

  // -----------------------------------------------------------------------------------------
  // Abort pulses. The first pulse goes out at once: an engine may hold req_ready low until its
  // running jobs end, so waiting for a held request could wait forever. A job of the queue in
  // D1 or in a request register cannot be withdrawn; the pulse is then repeated after that
  // request's handshake, so the engine also ends the job it took late.
  // -----------------------------------------------------------------------------------------
  logic [NumQueues-1:0] held;
  logic [NumQueues-1:0] again_q;
  logic [NumQueues-1:0] again_d;
  logic [NumQueues-1:0] abort_cand;
  logic [NumQueues-1:0] abort_grant;
  logic [    QIdxW-1:0] abort_idx;
  logic                 abort_any;
  logic                 abort_valid_q;
  logic [    QIdxW-1:0] abort_queue_q;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      held[q] = (d1_valid_q && (disp_queue_i == QIdxW'(q))) ||
          (out_cmp_valid_q && (out_cmp_tag_q.queue == amp_pkg::QueueIdxW'(q))) ||
          (out_inf_valid_q && (out_inf_tag_q.queue == amp_pkg::QueueIdxW'(q)));
    end
  end

  // The candidates depend only on registers and the held vector; the arbiter's grant feeds
  // only again_d, which is registered, so no combinational path returns to the candidates.
  assign abort_cand = abort_pend_i | (again_q & ~held);

  always_comb begin
    again_d = again_q;
    if (abort_any) again_d[abort_idx] = held[abort_idx];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      again_q <= '0;
    end else begin
      again_q <= again_d;
    end
  end

  amp_arb_rr #(
      .N(NumQueues)
  ) u_abort_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (abort_cand),
      .grant_o      (abort_grant),
      .grant_idx_o  (abort_idx),
      .grant_valid_o(abort_any),
      .accept_i     (abort_any)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
    end else begin
      abort_valid_q <= abort_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_any) abort_queue_q <= abort_idx;
  end

  always_comb begin
    abort_sent_valid_o  = abort_any;
    abort_sent_queue_o  = abort_idx;
    cmp_job.abort_valid = abort_valid_q;
    cmp_job.abort_queue = amp_pkg::QueueIdxW'(abort_queue_q);
    inf_job.abort_valid = abort_valid_q;
    inf_job.abort_queue = amp_pkg::QueueIdxW'(abort_queue_q);
  end

  // The done tag's queue is implied by the slot; the one-hot grant is checked by the checker.
  logic unused_sigs;
  assign unused_sigs = ^{
    cmp_job.done_tag.queue,
    inf_job.done_tag.queue,
    abort_grant,
    inf_job.req_class_ready[amp_pkg::JobMulti]
  };

endmodule
