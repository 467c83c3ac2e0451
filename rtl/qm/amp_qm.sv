// amp_qm: queue manager of Amphora-CDE.
// Function: runs num_queues(Config) descriptor rings: queue registers and doorbells
//   (amp_qm_regs, amp_qm_ring), a two-class weighted round-robin scheduler (amp_qm_sched),
//   descriptor fetch and checks into a shared 16-slot cache (amp_qm_fetch, amp_qm_cache),
//   dispatch to the compression and inflate paths (amp_qm_dispatch), and completion records
//   written in descriptor order per queue, each followed by the queue's MSI where requested
//   (amp_qm_cmpl). doc/units/queue_manager.rst describes the pipeline, hazards and RAMs.
// Latency: doorbell register write to the fetch request 7 cycles; last descriptor beat to a
//   path's req_valid 5 cycles; engine done to the record command 5 cycles.
// Handshakes: csr one access at a time; desc_rd, cmpl_wr and the job interfaces AXI-style;
//   abort_valid one-cycle pulses; irq_* one-cycle pulses, irq_queue_o valid with them.
//   ctrl_enable_i low stops new fetches and dispatches; busy_o is registered.
module amp_qm #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer
) (
    // Clock and synchronous active-low reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Queue registers (RegQueueBase, 64 B per queue)
           amp_csr_if.unit                                csr,
    // Free-running cycle counter from the register block
    input  logic                 [                  63:0] cycle_i,
    // Descriptor fetch (read DMA requester)
           amp_rd_if.requester                            desc_rd,
    // Completion records and MSI writes (write DMA requester)
           amp_wr_if.requester                            cmpl_wr,
    // Compression path and inflate path
           amp_job_if.manager                             cmp_job,
           amp_job_if.manager                             inf_job,
    // Block dispatch enable (CTRL.ENABLE)
    input  logic                                          ctrl_enable_i,
    // A fetch, a cached descriptor, a job, a completion write or an abort is in flight
    output logic                                          busy_o,
    // Interrupt pulses to the global IRQ status, with the queue of the pulse
    output logic                                          irq_job_err_o,
    output logic                                          irq_fault_o,
    output logic                                          irq_db_ovf_o,
    output logic                 [amp_pkg::QueueIdxW-1:0] irq_queue_o,
    // Debug and performance unit: dispatch halt and step, registered events
    input  logic                                          dbg_halt_i,
    input  logic                                          dbg_step_i,
    output amp_pkg::amp_qm_evt_t                          dbg_evt_o
);

  localparam int unsigned NumQueues = amp_cfg_pkg::num_queues(Config);
  localparam int unsigned QIdxW = $clog2(NumQueues);
  localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config);
  localparam int unsigned NumCmpLanes = amp_cfg_pkg::num_cmp_lanes(Config);
  localparam int unsigned WindowBytes = amp_cfg_pkg::window_bytes(Config);
  localparam int unsigned MaxPrime = (WindowBytes < amp_pkg::MaxPrimeBytes) ? WindowBytes :
                                     amp_pkg::MaxPrimeBytes;
  // Descriptor-cache slots one queue may hold, and slots that only class 1 may take
  // (doc/units/queue_manager.rst, Fairness).
  localparam int unsigned QueueSlotCap = 8;
  localparam int unsigned HiReservedSlots = 4;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_qm: unknown Config %0d", Config);
  end
  if (NumQueues < 2 || NumQueues > 64 || (NumQueues & (NumQueues - 1)) != 0) begin : gen_check_q
    $fatal(1, "amp_qm: the queue count must be a power of two from 2 to 64");
  end
  if (desc_rd.DataW != DataW || cmpl_wr.DataW != DataW) begin : gen_check_w
    $fatal(1, "amp_qm: desc_rd and cmpl_wr must carry the configuration's AXI data width");
  end

  // Queue state
  logic                     [                    NumQueues-1:0]      q_enable;
  logic                     [                    NumQueues-1:0]      q_prio;
  logic                     [                    NumQueues-1:0][3:0] q_weight;
  logic                     [                    NumQueues-1:0]      q_msi_en;
  logic                     [                    NumQueues-1:0]      q_fault;
  logic                     [                    NumQueues-1:0]      q_abort_busy;
  logic                     [                    NumQueues-1:0]      q_abort_pend;
  logic                     [                    NumQueues-1:0]      q_nonempty;
  logic                     [                    NumQueues-1:0]      fetch_busy;
  logic                     [                    NumQueues-1:0]      list_busy;
  logic                     [                    NumQueues-1:0]      cmpl_busy;
  // Doorbells and aborts
  logic                                                              db_valid;
  logic                     [                        QIdxW-1:0]      db_queue;
  logic                     [                             31:0]      db_value;
  logic                     [                             31:0]      db_stamp;
  logic                                                              db_ovf_valid;
  logic                     [                        QIdxW-1:0]      db_ovf_queue;
  logic                                                              abort_start_valid;
  logic                     [                        QIdxW-1:0]      abort_start_queue;
  logic                                                              abort_sent_valid;
  logic                     [                        QIdxW-1:0]      abort_sent_queue;
  // Faults and counts
  logic                                                              fetch_fault_valid;
  logic                     [                        QIdxW-1:0]      fetch_fault_queue;
  logic                                                              cmpl_fault_valid;
  logic                     [                        QIdxW-1:0]      cmpl_fault_queue;
  logic                                                              cnt_inc_valid;
  logic                     [                        QIdxW-1:0]      cnt_inc_queue;
  // RAM read ports of the register block
  logic                                                              init;
  logic                     [                        QIdxW-1:0]      init_idx;
  logic                                                              reg_ring_req;
  logic                     [                        QIdxW-1:0]      reg_ring_queue;
  logic                                                              reg_ring_gnt;
  logic                                                              reg_wr_base_lo;
  logic                                                              reg_wr_base_hi;
  logic                                                              reg_wr_size;
  logic                     [                             31:0]      reg_wr_value;
  logic                                                              fetch_ring_req;
  logic                     [                        QIdxW-1:0]      fetch_ring_queue;
  logic                                                              fetch_ring_gnt;
  logic                     [                             41:0]      ring_base;
  logic                     [                              3:0]      ring_size;
  logic                     [                             14:0]      ring_head;
  logic                     [                             14:0]      ring_tail;
  logic                                                              adv_busy;
  logic                                                              msi_rd_en;
  logic                     [                        QIdxW-1:0]      msi_rd_queue;
  logic                     [                             45:0]      msi_addr;
  logic                     [                             31:0]      msi_data;
  // Scheduler and ring
  logic                                                              grant_valid;
  logic                     [                        QIdxW-1:0]      grant_queue;
  logic                                                              grant_accept;
  logic                                                              grant_hi;
  logic                     [                    NumQueues-1:0][4:0] q_slots;
  logic                     [                    NumQueues-1:0]      q_full;
  logic                                                              rec_valid;
  logic                     [                             14:0]      rec_tail;
  logic                     [                             31:0]      rec_stamp;
  logic                                                              adv_valid;
  logic                     [                        QIdxW-1:0]      adv_queue;
  logic                     [                             14:0]      adv_head;
  logic                                                              rew_valid;
  logic                     [                        QIdxW-1:0]      rew_queue;
  logic                     [                             14:0]      rew_head;
  logic                                                              pop_rec_valid;
  logic                     [                        QIdxW-1:0]      pop_rec_queue;
  // Cache
  logic                                                              alloc_valid;
  logic                     [                        QIdxW-1:0]      alloc_queue;
  amp_pkg::amp_desc_t                                                alloc_desc;
  logic                     [                             31:0]      alloc_stamp;
  logic                                                              alloc_done;
  amp_pkg::amp_err_e                                                 alloc_err;
  logic                     [amp_cfg_pkg::DescCacheEntries-1:0]      sel_cmp;
  logic                     [       amp_pkg::NumJobClasses-1:0]      cmp_class_ok;
  logic                     [amp_cfg_pkg::DescCacheEntries-1:0]      sel_inf;
  logic                     [amp_cfg_pkg::DescCacheEntries-1:0]      cmpl_cand;
  logic                                                              disp_valid;
  logic                     [          amp_pkg::CacheSlotW-1:0]      disp_slot;
  amp_pkg::amp_desc_t                                                disp_desc;
  logic                     [                        QIdxW-1:0]      disp_queue;
  logic                                                              done_valid;
  logic                     [          amp_pkg::CacheSlotW-1:0]      done_slot;
  amp_pkg::amp_job_result_t                                          done_result;
  logic                                                              pop_valid;
  logic                     [          amp_pkg::CacheSlotW-1:0]      pop_slot;
  logic                     [                             47:5]      pop_cmpl_addr;
  logic                     [                             31:0]      pop_job_id;
  logic                                                              pop_irq;
  logic                     [                             31:0]      pop_stamp;
  amp_pkg::amp_job_result_t                                          pop_result;
  logic                                                              pop_local;
  logic                                                              pop_nop;
  logic                                                              start_valid;
  logic                     [                        QIdxW-1:0]      start_queue;
  logic                                                              undisp_free;
  logic                     [                    NumQueues-1:0]      q_short;
  logic                                                              grant_short;
  logic                                                              nop_done_valid;
  logic                     [                        QIdxW-1:0]      nop_done_queue;
  amp_pkg::amp_err_e                                                 pop_local_err;
  logic                     [                        QIdxW-1:0]      pop_queue;
  logic                                                              disp_idle;

  logic                     [                    NumQueues-1:0]      q_run;
  logic                     [                        QIdxW-1:0]      job_err_queue;
  logic                     [                        QIdxW-1:0]      irq_queue;
  logic                                                              busy_q;

  // A queue fetches only while it and the block are enabled. CTRL.ENABLE comes from a register
  // of the register block; its fan-out to the queue vector is one AND gate per queue.
  assign q_run = q_enable & {NumQueues{ctrl_enable_i}};

  // Block busy: registered OR of the per-queue activity, for STATUS.BUSY.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= |{fetch_busy, list_busy, cmpl_busy, q_abort_busy};
    end
  end

  assign busy_o = busy_q;

  // Queue of this cycle's queue-related interrupt pulse (IRQ_ERR_QUEUE). Pulses of several
  // causes in one cycle name the queue of the first of job error, fetch fault, completion
  // fault and doorbell overflow.
  always_comb begin
    irq_queue = db_ovf_queue;
    if (cmpl_fault_valid) irq_queue = cmpl_fault_queue;
    if (fetch_fault_valid) irq_queue = fetch_fault_queue;
    if (irq_job_err_o) irq_queue = job_err_queue;
  end

  assign irq_queue_o = amp_pkg::QueueIdxW'(irq_queue);

  // Stamps are the low 32 bits of the cycle counter.
  logic [31:0] stamp;
  logic        unused_cycle;
  assign stamp        = cycle_i[31:0];
  assign unused_cycle = ^cycle_i[63:32];

  amp_qm_regs #(
      .NumQueues(NumQueues)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr                (csr),
      .stamp_i            (stamp),
      .q_enable_o         (q_enable),
      .q_prio_o           (q_prio),
      .q_weight_o         (q_weight),
      .q_msi_en_o         (q_msi_en),
      .q_fault_o          (q_fault),
      .q_abort_busy_o     (q_abort_busy),
      .q_abort_pend_o     (q_abort_pend),
      .init_o             (init),
      .init_idx_o         (init_idx),
      .ring_req_o         (reg_ring_req),
      .ring_queue_o       (reg_ring_queue),
      .ring_gnt_i         (reg_ring_gnt),
      .ring_base_i        (ring_base),
      .ring_size_i        (ring_size),
      .ring_head_i        (ring_head),
      .ring_tail_i        (ring_tail),
      .ring_wr_base_lo_o  (reg_wr_base_lo),
      .ring_wr_base_hi_o  (reg_wr_base_hi),
      .ring_wr_size_o     (reg_wr_size),
      .ring_wr_value_o    (reg_wr_value),
      .q_nonempty_i       (q_nonempty),
      .db_valid_o         (db_valid),
      .db_queue_o         (db_queue),
      .db_value_o         (db_value),
      .db_stamp_o         (db_stamp),
      .db_ovf_valid_i     (db_ovf_valid),
      .db_ovf_queue_i     (db_ovf_queue),
      .abort_start_valid_o(abort_start_valid),
      .abort_start_queue_o(abort_start_queue),
      .abort_sent_valid_i (abort_sent_valid),
      .abort_sent_queue_i (abort_sent_queue),
      .fetch_busy_i       (fetch_busy),
      .list_busy_i        (list_busy),
      .cmpl_busy_i        (cmpl_busy),
      .q_slots_i          (q_slots),
      .fetch_fault_valid_i(fetch_fault_valid),
      .fetch_fault_queue_i(fetch_fault_queue),
      .cmpl_fault_valid_i (cmpl_fault_valid),
      .cmpl_fault_queue_i (cmpl_fault_queue),
      .msi_rd_en_i        (msi_rd_en),
      .msi_rd_queue_i     (msi_rd_queue),
      .msi_addr_o         (msi_addr),
      .msi_data_o         (msi_data),
      .cnt_inc_valid_i    (cnt_inc_valid),
      .cnt_inc_queue_i    (cnt_inc_queue),
      .irq_fault_o        (irq_fault_o),
      .irq_db_ovf_o       (irq_db_ovf_o)
  );

  amp_qm_ring #(
      .NumQueues(NumQueues)
  ) u_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_i             (init),
      .init_idx_i         (init_idx),
      .reg_req_i          (reg_ring_req),
      .reg_queue_i        (reg_ring_queue),
      .reg_gnt_o          (reg_ring_gnt),
      .reg_wr_base_lo_i   (reg_wr_base_lo),
      .reg_wr_base_hi_i   (reg_wr_base_hi),
      .reg_wr_size_i      (reg_wr_size),
      .reg_wr_value_i     (reg_wr_value),
      .db_valid_i         (db_valid),
      .db_queue_i         (db_queue),
      .db_value_i         (db_value),
      .db_stamp_i         (db_stamp),
      .db_ovf_valid_o     (db_ovf_valid),
      .db_ovf_queue_o     (db_ovf_queue),
      .abort_start_valid_i(abort_start_valid),
      .abort_start_queue_i(abort_start_queue),
      .q_abort_busy_i     (q_abort_busy),
      .fetch_req_i        (fetch_ring_req),
      .fetch_queue_i      (fetch_ring_queue),
      .fetch_gnt_o        (fetch_ring_gnt),
      .base_o             (ring_base),
      .size_o             (ring_size),
      .head_o             (ring_head),
      .tail_o             (ring_tail),
      .rec_valid_o        (rec_valid),
      .rec_tail_o         (rec_tail),
      .rec_stamp_o        (rec_stamp),
      .adv_valid_i        (adv_valid),
      .adv_queue_i        (adv_queue),
      .adv_head_i         (adv_head),
      .adv_busy_o         (adv_busy),
      .rew_valid_i        (rew_valid),
      .rew_queue_i        (rew_queue),
      .rew_head_i         (rew_head),
      .pop_valid_i        (pop_rec_valid),
      .pop_queue_i        (pop_rec_queue),
      .q_nonempty_o       (q_nonempty)
  );

  amp_qm_sched #(
      .NumQueues(NumQueues)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .q_enable_i    (q_run),
      .q_fault_i     (q_fault),
      .q_abort_busy_i(q_abort_busy),
      .q_prio_i      (q_prio),
      .q_nonempty_i  (q_nonempty),
      .fetch_busy_i  (fetch_busy),
      .q_full_i      (q_full),
      .q_short_i     (q_short),
      .grant_valid_o (grant_valid),
      .grant_queue_o (grant_queue),
      .grant_hi_o    (grant_hi),
      .grant_short_o (grant_short),
      .accept_i      (grant_accept)
  );

  amp_qm_fetch #(
      .NumQueues  (NumQueues),
      .DataW      (DataW),
      .NumCmpLanes(NumCmpLanes),
      .MaxPrime   (MaxPrime),
      .SlotCap    (QueueSlotCap),
      .HiReserved (HiReservedSlots)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant_valid),
      .grant_queue_i (grant_queue),
      .grant_hi_i    (grant_hi),
      .grant_short_i (grant_short),
      .accept_o      (grant_accept),
      .q_enable_i    (q_run),
      .q_fault_i     (q_fault),
      .q_abort_busy_i(q_abort_busy),
      .q_weight_i    (q_weight),
      .ring_req_o    (fetch_ring_req),
      .ring_queue_o  (fetch_ring_queue),
      .ring_gnt_i    (fetch_ring_gnt),
      .ring_base_i   (ring_base),
      .ring_size_i   (ring_size),
      .ring_head_i   (ring_head),
      .ring_tail_i   (ring_tail),
      .rec_valid_i   (rec_valid),
      .rec_tail_i    (rec_tail),
      .rec_stamp_i   (rec_stamp),
      .adv_valid_o   (adv_valid),
      .adv_queue_o   (adv_queue),
      .adv_head_o    (adv_head),
      .adv_busy_i    (adv_busy),
      .rew_valid_o   (rew_valid),
      .rew_queue_o   (rew_queue),
      .rew_head_o    (rew_head),
      .pop_valid_o   (pop_rec_valid),
      .pop_queue_o   (pop_rec_queue),
      .desc_rd       (desc_rd),
      .fetch_busy_o  (fetch_busy),
      .fault_valid_o (fetch_fault_valid),
      .fault_queue_o (fetch_fault_queue),
      .alloc_valid_o (alloc_valid),
      .alloc_queue_o (alloc_queue),
      .alloc_desc_o  (alloc_desc),
      .alloc_stamp_o (alloc_stamp),
      .alloc_done_o  (alloc_done),
      .alloc_err_o   (alloc_err),
      .slot_free_i   (pop_valid),
      .free_queue_i  (pop_queue),
      .start_valid_i (start_valid),
      .start_queue_i (start_queue),
      .undisp_free_i (undisp_free),
      .undisp_queue_i(pop_queue),
      .q_short_o     (q_short),
      .q_slots_o     (q_slots),
      .q_full_o      (q_full)
  );

  amp_qm_cache #(
      .NumCmpLanes(NumCmpLanes),
      .NumQueues  (NumQueues)
  ) u_cache (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (alloc_valid),
      .alloc_queue_i      (alloc_queue),
      .alloc_desc_i       (alloc_desc),
      .alloc_stamp_i      (alloc_stamp),
      .alloc_done_i       (alloc_done),
      .alloc_err_i        (alloc_err),
      .q_prio_i           (q_prio),
      .q_weight_i         (q_weight),
      .q_fault_i          (q_fault),
      .abort_start_valid_i(abort_start_valid),
      .abort_start_queue_i(abort_start_queue),
      .cmp_class_ok_i     (cmp_class_ok),
      .sel_cmp_o          (sel_cmp),
      .sel_inf_o          (sel_inf),
      .disp_valid_i       (disp_valid),
      .disp_slot_i        (disp_slot),
      .disp_desc_o        (disp_desc),
      .disp_queue_o       (disp_queue),
      .start_valid_o      (start_valid),
      .start_queue_o      (start_queue),
      .undisp_free_o      (undisp_free),
      .done_valid_i       (done_valid),
      .done_slot_i        (done_slot),
      .done_result_i      (done_result),
      .cmpl_cand_o        (cmpl_cand),
      .pop_valid_i        (pop_valid),
      .pop_slot_i         (pop_slot),
      .pop_cmpl_addr_o    (pop_cmpl_addr),
      .pop_job_id_o       (pop_job_id),
      .pop_irq_o          (pop_irq),
      .pop_stamp_o        (pop_stamp),
      .pop_result_o       (pop_result),
      .pop_local_o        (pop_local),
      .pop_nop_o          (pop_nop),
      .nop_done_valid_i   (nop_done_valid),
      .nop_done_queue_i   (nop_done_queue),
      .pop_local_err_o    (pop_local_err),
      .pop_queue_o        (pop_queue),
      .list_busy_o        (list_busy)
  );

  amp_qm_dispatch #(
      .NumQueues(NumQueues)
  ) u_dispatch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dispatch_en_i     (ctrl_enable_i),
      .cmp_class_ok_o    (cmp_class_ok),
      .sel_cmp_i         (sel_cmp),
      .sel_inf_i         (sel_inf),
      .disp_valid_o      (disp_valid),
      .disp_slot_o       (disp_slot),
      .disp_desc_i       (disp_desc),
      .disp_queue_i      (disp_queue),
      .done_valid_o      (done_valid),
      .done_slot_o       (done_slot),
      .done_result_o     (done_result),
      .abort_pend_i      (q_abort_pend),
      .abort_sent_valid_o(abort_sent_valid),
      .abort_sent_queue_o(abort_sent_queue),
      .cmp_job           (cmp_job),
      .inf_job           (inf_job),
      .halt_i            (dbg_halt_i),
      .step_i            (dbg_step_i),
      .idle_o            (disp_idle)
  );

  amp_qm_cmpl #(
      .NumQueues(NumQueues),
      .DataW    (DataW)
  ) u_cmpl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stamp_i         (stamp),
      .cand_i          (cmpl_cand),
      .pop_valid_o     (pop_valid),
      .pop_slot_o      (pop_slot),
      .pop_cmpl_addr_i (pop_cmpl_addr),
      .pop_job_id_i    (pop_job_id),
      .pop_irq_i       (pop_irq),
      .pop_stamp_i     (pop_stamp),
      .pop_result_i    (pop_result),
      .pop_local_i     (pop_local),
      .pop_nop_i       (pop_nop),
      .nop_done_valid_o(nop_done_valid),
      .nop_done_queue_o(nop_done_queue),
      .pop_local_err_i (pop_local_err),
      .pop_queue_i     (pop_queue),
      .q_msi_en_i      (q_msi_en),
      .msi_rd_en_o     (msi_rd_en),
      .msi_rd_queue_o  (msi_rd_queue),
      .msi_addr_i      (msi_addr),
      .msi_data_i      (msi_data),
      .cnt_inc_valid_o (cnt_inc_valid),
      .cnt_inc_queue_o (cnt_inc_queue),
      .fault_valid_o   (cmpl_fault_valid),
      .fault_queue_o   (cmpl_fault_queue),
      .cmpl_busy_o     (cmpl_busy),
      .cmpl_wr         (cmpl_wr),
      .irq_job_err_o   (irq_job_err_o),
      .irq_queue_o     (job_err_queue)
  );

  // -------------------------------------------------------------------------------------------
  // Debug events, registered here (doc/units/debug_perf.rst). A popped slot's contents are
  // read in the cycle after the pop, as amp_qm_cmpl reads them. Cache occupancy counts
  // allocations and pops: a pop is the only way a slot is freed.
  // -------------------------------------------------------------------------------------------
  localparam int unsigned OccW = $clog2(amp_cfg_pkg::DescCacheEntries + 1);

  logic                                           evt_pop_q;
  logic                 [amp_pkg::CacheSlotW-1:0] evt_pop_slot_q;
  logic                 [               OccW-1:0] evt_occ_q;
  logic                 [               OccW-1:0] evt_occ_d;
  amp_pkg::amp_qm_evt_t                           evt_d;
  amp_pkg::amp_qm_evt_t                           evt_q;

  always_comb begin
    evt_occ_d = evt_occ_q + OccW'(alloc_valid) - OccW'(pop_valid);
  end

  always_comb begin
    evt_d                 = '0;
    evt_d.db_valid        = db_valid;
    evt_d.db_queue        = amp_pkg::QueueIdxW'(db_queue);
    evt_d.db_tail         = db_value[23:0];
    evt_d.disp_cmp.valid  = cmp_job.req_valid && cmp_job.req_ready;
    evt_d.disp_cmp.tag    = cmp_job.req_tag;
    evt_d.disp_cmp.opcode = cmp_job.req_desc.opcode;
    evt_d.disp_cmp.job_id = cmp_job.req_desc.job_id;
    evt_d.disp_inf.valid  = inf_job.req_valid && inf_job.req_ready;
    evt_d.disp_inf.tag    = inf_job.req_tag;
    evt_d.disp_inf.opcode = inf_job.req_desc.opcode;
    evt_d.disp_inf.job_id = inf_job.req_desc.job_id;
    evt_d.cmpl_valid      = evt_pop_q;
    evt_d.cmpl_queue      = amp_pkg::QueueIdxW'(pop_queue);
    evt_d.cmpl_slot       = evt_pop_slot_q;
    evt_d.cmpl_nop        = pop_nop;
    evt_d.cmpl_local      = pop_local;
    evt_d.cmpl_err        = pop_local ? pop_local_err : pop_result.err_code;
    evt_d.cmpl_job_id     = pop_job_id;
    evt_d.cmpl_start      = pop_stamp;
    evt_d.cmpl_consumed   = pop_local ? '0 : pop_result.consumed;
    evt_d.cmpl_produced   = pop_local ? '0 : pop_result.produced;
    evt_d.cache_full      = (evt_occ_q == OccW'(amp_cfg_pkg::DescCacheEntries));
    evt_d.disp_idle       = disp_idle;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_pop_q <= 1'b0;
      evt_occ_q <= '0;
      evt_q     <= '0;
    end else begin
      evt_pop_q <= pop_valid;
      evt_occ_q <= evt_occ_d;
      evt_q     <= evt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_valid) evt_pop_slot_q <= pop_slot;
  end

  assign dbg_evt_o = evt_q;

endmodule
