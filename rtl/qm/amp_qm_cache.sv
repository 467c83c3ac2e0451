// amp_qm_cache: shared descriptor cache of the queue manager (16 slots).
// Function: allocates the lowest free slot to each arriving descriptor, keeps the descriptor,
//   its completion information and its engine result in RAMs, links the slot behind its
//   queue's last slot (per-queue ordered list) and orders slots by arrival (age matrix). Per
//   path it offers the oldest dispatchable slot, class 1 first; inside a class, slots of
//   queues with dispatches left in the current round (deficit, in descriptors, refilled to
//   the QCTRL weights when no offered slot has any) come first. A slot behind a nop of its
//   queue is not dispatchable until that nop's record has been written (fence), nor any slot
//   of a queue whose fault flag is set, nor a compress slot whose class (one segment or more,
//   amp_pkg::cmp_job_class) the compression path could not take now (cmp_class_ok_i). It marks
//   slots done and marks undispatched slots of an aborting queue done with ABORTED. A slot may
//   complete when valid, done and the head of its queue's list; a pop frees it.
// Latency: allocation, done and pop take effect at the end of their cycle; a dispatch charges
//   its queue's deficit in the next cycle, in which no dispatch may follow. Descriptor read
//   (disp_valid_i) and completion read (pop_valid_i): data in the next cycle.
// Handshakes: none; the fetch allocates only with a reserved credit, so a free slot exists.
//   Hazard: an append and the pop of the same queue's only slot in one cycle make the
//   appended slot the list head directly.
module amp_qm_cache #(
    parameter int unsigned NumQueues   = 64,
    parameter int unsigned NumCmpLanes = 4
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Allocation from the fetch
    input logic alloc_valid_i,
    input logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] alloc_queue_i,
    input amp_pkg::amp_desc_t alloc_desc_i,
    input logic [31:0] alloc_stamp_i,
    input logic alloc_done_i,
    input amp_pkg::amp_err_e alloc_err_i,
    input logic [NumQueues-1:0] q_prio_i,
    input logic [NumQueues-1:0][3:0] q_weight_i,
    // Queue fault flags (QSTATUS.fault): no slot of a faulted queue is offered for dispatch
    input logic [NumQueues-1:0] q_fault_i,
    // Abort start: sweep of the queue's undispatched slots
    input logic abort_start_valid_i,
    input logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] abort_start_queue_i,
    // Dispatch: the compression path's readiness per job class (registered), oldest candidate
    // per path (one-hot), chosen slot, descriptor and queue
    input logic [amp_pkg::NumJobClasses-1:0] cmp_class_ok_i,
    output logic [amp_cfg_pkg::DescCacheEntries-1:0] sel_cmp_o,
    output logic [amp_cfg_pkg::DescCacheEntries-1:0] sel_inf_o,
    input logic disp_valid_i,
    input logic [amp_pkg::CacheSlotW-1:0] disp_slot_i,
    output amp_pkg::amp_desc_t disp_desc_o,
    output logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] disp_queue_o,
    // A slot left the waiting state (dispatch charged, or a free of a slot never dispatched)
    output logic start_valid_o,
    output logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] start_queue_o,
    output logic undisp_free_o,
    // Engine result
    input logic done_valid_i,
    input logic [amp_pkg::CacheSlotW-1:0] done_slot_i,
    input amp_pkg::amp_job_result_t done_result_i,
    // Completion: candidates, pop, and the popped slot's contents in the next cycle
    output logic [amp_cfg_pkg::DescCacheEntries-1:0] cmpl_cand_o,
    input logic pop_valid_i,
    input logic [amp_pkg::CacheSlotW-1:0] pop_slot_i,
    output logic [47:5] pop_cmpl_addr_o,
    output logic [31:0] pop_job_id_o,
    output logic pop_irq_o,
    output logic [31:0] pop_stamp_o,
    output amp_pkg::amp_job_result_t pop_result_o,
    output logic pop_local_o,
    output logic pop_nop_o,
    output amp_pkg::amp_err_e pop_local_err_o,
    output logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] pop_queue_o,
    // Completion record of a nop written (done report, any response), and its queue
    input logic nop_done_valid_i,
    input logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] nop_done_queue_i,
    // The queue has slots in the cache
    output logic [NumQueues-1:0] list_busy_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned Slots = amp_cfg_pkg::DescCacheEntries;
  localparam int unsigned SlotW = amp_pkg::CacheSlotW;
  localparam int unsigned InfoW = 43 + 32 + 1 + 32;
  localparam int unsigned ResW = $bits(amp_pkg::amp_job_result_t);
  // Nops of a queue not yet written: at most 8 in the cache and 8 being written (the
  // completion's done FIFO), so 16.
  localparam int unsigned NopCntW = SlotW + 1;
  // Nops ahead of a slot in its queue: the queue's unwritten nops at the slot's allocation,
  // held as wide as their count so that no bound on the write side can make it wrap.
  localparam int unsigned FenceW = NopCntW;
  localparam int unsigned WeightW = 4;

  if (Slots != (1 << SlotW)) begin : gen_check_slots
    $fatal(1, "amp_qm_cache: the slot count must be a power of two");
  end

  // Slot flops
  logic [Slots-1:0] valid_q;
  logic [Slots-1:0] valid_d;
  logic [Slots-1:0] done_q;
  logic [Slots-1:0] done_d;
  logic [Slots-1:0] disp_q;
  logic [Slots-1:0] disp_d;
  logic [Slots-1:0] local_q;
  logic [Slots-1:0] local_d;
  amp_pkg::amp_err_e [Slots-1:0] local_err_q;
  amp_pkg::amp_err_e [Slots-1:0] local_err_d;
  logic [Slots-1:0][QIdxW-1:0] queue_q;
  logic [Slots-1:0][QIdxW-1:0] queue_d;
  logic [Slots-1:0] is_cmp_q;
  logic [Slots-1:0] is_cmp_d;
  logic [Slots-1:0] nop_d;
  logic [Slots-1:0] is_inf_q;
  logic [Slots-1:0] is_inf_d;
  logic [Slots-1:0] prio_q;
  logic [Slots-1:0] prio_d;
  logic [Slots-1:0][SlotW-1:0] next_q;
  logic [Slots-1:0][SlotW-1:0] next_d;
  logic [Slots-1:0] has_next_q;
  logic [Slots-1:0] has_next_d;
  logic [Slots-1:0] is_head_q;
  logic [Slots-1:0] is_head_d;
  logic [Slots-1:0][Slots-1:0] older_q;  // older_q[i][j]: slot i arrived before slot j
  logic [Slots-1:0][Slots-1:0] older_d;
  // Fence: the slot is a nop; nops of the slot's queue ahead of it in the cache
  logic [Slots-1:0] nop_q;
  logic [Slots-1:0][FenceW-1:0] fence_q;
  logic [Slots-1:0][FenceW-1:0] fence_d;
  logic [Slots-1:0] fenced;
  logic [NumQueues-1:0][NopCntW-1:0] nop_pend_q;
  logic [NumQueues-1:0][NopCntW-1:0] nop_pend_d;
  logic [NopCntW-1:0] alloc_nops;
  logic alloc_is_nop;
  // Round: dispatches left per queue; slot eligible (its queue has dispatches left)
  logic [NumQueues-1:0][WeightW-1:0] rem_q;
  logic [NumQueues-1:0][WeightW-1:0] rem_d;
  logic [NumQueues-1:0][WeightW-1:0] w_eff;
  logic [Slots-1:0] elig_q;
  logic [Slots-1:0] elig_d;
  // Dispatch charged in the next cycle: its queue, class, and whether it opened a new round
  logic ev_valid_q;
  logic [QIdxW-1:0] ev_queue_q;
  logic ev_class_q;
  logic ev_refill_q;
  logic [WeightW-1:0] ev_base;
  logic ev_exhaust;
  // Per-queue list tail
  logic [NumQueues-1:0][SlotW-1:0] qtail_q;
  logic [NumQueues-1:0][SlotW-1:0] qtail_d;
  logic [NumQueues-1:0] qbusy_q;
  logic [NumQueues-1:0] qbusy_d;

  logic [SlotW-1:0] alloc_slot;
  logic [QIdxW-1:0] pop_queue;
  logic pop_last;
  logic alloc_link;
  logic alloc_aborted;
  amp_pkg::amp_opcode_e alloc_opcode;

  // Lowest free slot: a credit guarantees one when alloc_valid_i is high.
  always_comb begin
    alloc_slot = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (!valid_q[i]) alloc_slot = SlotW'(i);
    end
  end

  // The pop empties the queue's list when the popped slot has no successor; an append to that
  // queue in the same cycle then starts a new list instead of linking to the freed slot.
  always_comb begin
    pop_queue     = queue_q[pop_slot_i];
    pop_last      = pop_valid_i && !has_next_q[pop_slot_i];
    alloc_link    = qbusy_q[alloc_queue_i] && !(pop_last && (pop_queue == alloc_queue_i));
    alloc_aborted = abort_start_valid_i && (abort_start_queue_i == alloc_queue_i);
    alloc_opcode  = alloc_desc_i.opcode;
    alloc_is_nop  = alloc_valid_i && (alloc_desc_i.opcode == amp_pkg::OpNop);
  end

  // Nops per queue whose completion record is not yet written: counted at allocation, and
  // down at the record's done report. A slot allocated behind them waits for all of them (a
  // record written in this cycle not counted).
  always_comb begin
    nop_pend_d = nop_pend_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic inc;
      logic dec;
      inc = alloc_is_nop && (alloc_queue_i == QIdxW'(q));
      dec = nop_done_valid_i && (nop_done_queue_i == QIdxW'(q));
      if (inc && !dec) nop_pend_d[q] = nop_pend_q[q] + 1'b1;
      if (dec && !inc) nop_pend_d[q] = nop_pend_q[q] - 1'b1;
    end
    alloc_nops = nop_pend_q[alloc_queue_i];
    if (nop_done_valid_i && (nop_done_queue_i == alloc_queue_i)) alloc_nops = alloc_nops - 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nop_pend_q <= '0;
    end else begin
      nop_pend_q <= nop_pend_d;
    end
  end

  // Fence depth: the done report of a nop's record (nops complete in queue order, and a slot
  // behind a nop cannot complete before it, so the written nop is ahead of every fenced slot
  // of its queue) releases one level of every slot of its queue. Released at the record's
  // done report, not at its pop, so the job behind the nop reads its source only after the
  // nop's record has been written.
  always_comb begin
    fence_d = fence_q;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (nop_done_valid_i && valid_q[s] && (queue_q[s] == nop_done_queue_i) &&
          (fence_q[s] != '0)) begin
        fence_d[s] = fence_q[s] - 1'b1;
      end
      if (alloc_valid_i && (alloc_slot == SlotW'(s))) begin
        fence_d[s] = FenceW'(alloc_nops);
      end
      fenced[s] = (fence_q[s] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Round of dispatches per class. A dispatch of slot s (queue q, class c) is charged in the
  // next cycle: when s was chosen although not eligible (no offered slot of its class was), a
  // new round starts and every queue of class c gets its weight; then q's count drops by one,
  // and at zero q's slots stop being eligible.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      w_eff[q] = (q_weight_i[q] == '0) ? WeightW'(1) : q_weight_i[q];
    end
    ev_base    = ev_refill_q ? w_eff[ev_queue_q] : rem_q[ev_queue_q];
    ev_exhaust = ev_valid_q && (ev_base <= WeightW'(1));
  end

  always_comb begin
    rem_d = rem_q;
    if (ev_valid_q) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (ev_refill_q && (q_prio_i[q] == ev_class_q)) rem_d[q] = w_eff[q];
      end
      rem_d[ev_queue_q] = (ev_base == '0) ? '0 : ev_base - 1'b1;
    end
  end

  always_comb begin
    elig_d = elig_q;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (ev_valid_q && ev_refill_q && (prio_q[s] == ev_class_q)) elig_d[s] = 1'b1;
      if (ev_exhaust && (queue_q[s] == ev_queue_q)) elig_d[s] = 1'b0;
      if (alloc_valid_i && (alloc_slot == SlotW'(s))) begin
        elig_d[s] = (rem_d[alloc_queue_i] != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= disp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      ev_queue_q  <= queue_q[disp_slot_i];
      ev_class_q  <= prio_q[disp_slot_i];
      ev_refill_q <= !elig_q[disp_slot_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rem_q  <= '0;
      elig_q <= '0;
    end else begin
      rem_q  <= rem_d;
      elig_q <= elig_d;
    end
  end

  // Slot state: allocation, dispatch, engine done, abort sweep, pop.
  always_comb begin
    valid_d     = valid_q;
    done_d      = done_q;
    disp_d      = disp_q;
    local_d     = local_q;
    local_err_d = local_err_q;
    queue_d     = queue_q;
    is_cmp_d    = is_cmp_q;
    nop_d       = nop_q;
    is_inf_d    = is_inf_q;
    prio_d      = prio_q;
    for (int unsigned s = 0; s < Slots; s++) begin
      // The sweep spares a slot that is being dispatched in this cycle: it is at the engine.
      if (abort_start_valid_i && valid_q[s] && (queue_q[s] == abort_start_queue_i) &&
          !disp_q[s] && !done_q[s] && !(disp_valid_i && (disp_slot_i == SlotW'(s)))) begin
        done_d[s]      = 1'b1;
        local_d[s]     = 1'b1;
        local_err_d[s] = amp_pkg::ErrAborted;
      end
      if (disp_valid_i && (disp_slot_i == SlotW'(s))) disp_d[s] = 1'b1;
      if (done_valid_i && (done_slot_i == SlotW'(s))) done_d[s] = 1'b1;
      if (pop_valid_i && (pop_slot_i == SlotW'(s))) valid_d[s] = 1'b0;
      if (alloc_valid_i && (alloc_slot == SlotW'(s))) begin
        valid_d[s]     = 1'b1;
        done_d[s]      = alloc_done_i || alloc_aborted;
        disp_d[s]      = 1'b0;
        local_d[s]     = alloc_done_i || alloc_aborted;
        local_err_d[s] = alloc_aborted ? amp_pkg::ErrAborted : alloc_err_i;
        queue_d[s]     = alloc_queue_i;
        is_cmp_d[s]    = (alloc_opcode == amp_pkg::OpCompress);
        nop_d[s]       = (alloc_opcode == amp_pkg::OpNop);
        is_inf_d[s]    = (alloc_opcode == amp_pkg::OpDecompress);
        prio_d[s]      = q_prio_i[alloc_queue_i];
      end
    end
  end

  // Lists: append behind the queue's tail slot, advance the head on a pop.
  always_comb begin
    next_d     = next_q;
    has_next_d = has_next_q;
    is_head_d  = is_head_q;
    qtail_d    = qtail_q;
    qbusy_d    = qbusy_q;
    if (pop_valid_i) begin
      is_head_d[pop_slot_i]  = 1'b0;
      has_next_d[pop_slot_i] = 1'b0;
      if (has_next_q[pop_slot_i]) begin
        is_head_d[next_q[pop_slot_i]] = 1'b1;
      end else begin
        qbusy_d[pop_queue] = 1'b0;
      end
    end
    if (alloc_valid_i) begin
      has_next_d[alloc_slot] = 1'b0;
      is_head_d[alloc_slot]  = !alloc_link;
      if (alloc_link) begin
        next_d[qtail_q[alloc_queue_i]]     = alloc_slot;
        has_next_d[qtail_q[alloc_queue_i]] = 1'b1;
      end
      qtail_d[alloc_queue_i] = alloc_slot;
      qbusy_d[alloc_queue_i] = 1'b1;
    end
  end

  // Age matrix: a new slot is younger than every other slot.
  always_comb begin
    older_d = older_q;
    if (alloc_valid_i) begin
      for (int unsigned j = 0; j < Slots; j++) begin
        older_d[alloc_slot][j] = 1'b0;
        older_d[j][alloc_slot] = (j != 32'(alloc_slot));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      done_q     <= '0;
      disp_q     <= '0;
      local_q    <= '0;
      has_next_q <= '0;
      is_head_q  <= '0;
      qbusy_q    <= '0;
      fence_q    <= '0;
    end else begin
      valid_q    <= valid_d;
      done_q     <= done_d;
      disp_q     <= disp_d;
      local_q    <= local_d;
      has_next_q <= has_next_d;
      is_head_q  <= is_head_d;
      qbusy_q    <= qbusy_d;
      fence_q    <= fence_d;
    end
  end

  // Slot payload flops: meaningful only while the slot is valid (or, for the list pointers,
  // while has_next or the queue's busy flag is set).
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i || abort_start_valid_i) local_err_q <= local_err_d;
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      queue_q  <= queue_d;
      nop_q    <= nop_d;
      is_cmp_q <= is_cmp_d;
      is_inf_q <= is_inf_d;
      prio_q   <= prio_d;
      next_q   <= next_d;
      older_q  <= older_d;
      qtail_q  <= qtail_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Dispatch candidates: per path the oldest open, unfenced slot; class 1 first; inside the
  // class the slots of queues with dispatches left in the round, or all when none has any
  // (that dispatch starts a new round).
  // -----------------------------------------------------------------------------------------
  function automatic logic [Slots-1:0] oldest(
      input logic [Slots-1:0] cand, input logic [Slots-1:0] prio, input logic [Slots-1:0] elig,
      input logic [Slots-1:0][Slots-1:0] older);
    logic [Slots-1:0] pool;
    logic [Slots-1:0] sel;
    pool = ((cand & prio) != '0) ? (cand & prio) : cand;
    pool = ((pool & elig) != '0) ? (pool & elig) : pool;
    for (int unsigned i = 0; i < Slots; i++) begin
      logic any_older;
      any_older = 1'b0;
      for (int unsigned j = 0; j < Slots; j++) begin
        any_older = any_older | (pool[j] & older[j][i]);
      end
      sel[i] = pool[i] && !any_older;
    end
    return sel;
  endfunction

  // A slot whose queue has its fault flag set is not offered: the flag is read live, so a
  // fence released by the failed write of a nop's record (the same done report sets the
  // fault) never lets the job behind the nop through. The flag's clear (QSTATUS.fault, write
  // 1) or an abort of the queue is what lets the slots behind go on.
  logic [Slots-1:0] q_faulted;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      q_faulted[s] = q_fault_i[queue_q[s]];
    end
  end

  // Compress class of each slot, set at allocation. A compress slot is offered only while the
  // compression path could take a job of its class (cmp_class_ok_i), so a job that could not
  // be taken never waits in the request register in front of one that could: a whole job is
  // not held behind a multi-segment job while both job-table entries are busy.
  logic [Slots-1:0] multi_q;
  logic             alloc_multi;
  logic [Slots-1:0] cmp_ok;

  assign alloc_multi = (amp_pkg::cmp_job_class(
      alloc_desc_i.lanes, alloc_desc_i.src_len, 8'(NumCmpLanes)
  ) == amp_pkg::JobMulti);

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) multi_q[alloc_slot] <= alloc_multi;
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      cmp_ok[s] = multi_q[s] ? cmp_class_ok_i[amp_pkg::JobMulti] :
          cmp_class_ok_i[amp_pkg::JobWhole];
    end
  end

  always_comb begin
    logic [Slots-1:0] open;
    open        = valid_q & ~done_q & ~disp_q & ~fenced & ~q_faulted;
    sel_cmp_o   = oldest(open & is_cmp_q & cmp_ok, prio_q, elig_q, older_q);
    sel_inf_o   = oldest(open & is_inf_q, prio_q, elig_q, older_q);
    cmpl_cand_o = valid_q & done_q & is_head_q;
    list_busy_o = qbusy_q;
  end

  // -----------------------------------------------------------------------------------------
  // RAMs
  // -----------------------------------------------------------------------------------------
  logic [InfoW-1:0] info_wr;
  logic [InfoW-1:0] info_rd;
  logic [ ResW-1:0] res_rd;

  always_comb begin
    info_wr = {
      alloc_desc_i.cmpl_addr[47:5],
      alloc_desc_i.job_id,
      alloc_desc_i.flags[amp_pkg::FlagIrqBit],
      alloc_stamp_i
    };
    {pop_cmpl_addr_o, pop_job_id_o, pop_irq_o, pop_stamp_o} = info_rd;
    pop_result_o = amp_pkg::amp_job_result_t'(res_rd);
  end

  amp_ram_2p #(
      .Words(Slots),
      .DataW(amp_pkg::DescW)
  ) u_desc_ram (
      .clk_i    (clk_i),
      .rd_en_i  (disp_valid_i),
      .rd_addr_i(disp_slot_i),
      .rd_data_o(disp_desc_o),
      .wr_en_i  (alloc_valid_i),
      .wr_addr_i(alloc_slot),
      .wr_data_i(alloc_desc_i)
  );

  amp_ram_2p #(
      .Words(Slots),
      .DataW(InfoW)
  ) u_info_ram (
      .clk_i    (clk_i),
      .rd_en_i  (pop_valid_i),
      .rd_addr_i(pop_slot_i),
      .rd_data_o(info_rd),
      .wr_en_i  (alloc_valid_i),
      .wr_addr_i(alloc_slot),
      .wr_data_i(info_wr)
  );

  amp_ram_2p #(
      .Words(Slots),
      .DataW(ResW)
  ) u_result_ram (
      .clk_i    (clk_i),
      .rd_en_i  (pop_valid_i),
      .rd_addr_i(pop_slot_i),
      .rd_data_o(res_rd),
      .wr_en_i  (done_valid_i),
      .wr_addr_i(done_slot_i),
      .wr_data_i(done_result_i)
  );

  // Slot fields of the popped and the dispatched slot, aligned with the RAM data.
  always_ff @(posedge clk_i) begin
    if (pop_valid_i) begin
      pop_local_o     <= local_q[pop_slot_i];
      pop_nop_o       <= nop_q[pop_slot_i];
      pop_local_err_o <= local_err_q[pop_slot_i];
      pop_queue_o     <= pop_queue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) disp_queue_o <= queue_q[disp_slot_i];
  end

  // Waiting-count events for the fetch: the dispatch as it is charged, and the free of a slot
  // never dispatched in the cycle after its pop (its queue is pop_queue_o then).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      undisp_free_o <= 1'b0;
    end else begin
      undisp_free_o <= pop_valid_i && !disp_q[pop_slot_i];
    end
  end

  assign start_valid_o = ev_valid_q;
  assign start_queue_o = ev_queue_q;

endmodule
