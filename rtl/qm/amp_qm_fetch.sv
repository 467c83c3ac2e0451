// amp_qm_fetch: descriptor fetch, arrival and checks of the queue manager.
// Function: takes a scheduler grant, reads the queue's ring word (amp_qm_ring: base, size,
//   head, tail) and oldest doorbell record, and requests k contiguous descriptors through
//   desc_rd (k the least of posted, up to the wrap, up to the record's tail, the queue's room
//   under its slot cap, for a queue short of waiting descriptors its room under twice its
//   weight, and the free credits of its class: a class-0 fetch leaves HiReserved credits
//   free). Credits reserve cache slots at issue, so the return stream is never stalled. Slots
//   held and waiting (undispatched) descriptors are counted per queue; a queue at its cap is
//   not ready, one below its weight is short. Arriving beats are collected into descriptors,
//   checked (amp_qm_check) and handed to the cache with their start stamp and, for a nop, a
//   failed check or an aborting queue, a local result. A read error or an unusable completion
//   address ends the fetch: the head is set back to the first descriptor not taken, the
//   unused credits return and the queue takes a fault.
// Latency: issue F0 (grant) to F3 (req_valid): 4 cycles (G holds the grant until the ring
//   port takes its read); one fetch in the issue stages at a time, and none while the ring
//   holds the last issue's head advance. Arrival: A0 collects beats, A1 checks, A2 allocates
//   (last beat of a descriptor to the cache write: 2 cycles).
// Handshakes: desc_rd req AXI-style; rsp_ready is constant 1; up to FetchDepth fetches
//   outstanding, in the fetch FIFO in request order (the read DMA returns in order).
module amp_qm_fetch #(
    parameter int unsigned NumQueues   = 64,
    parameter int unsigned DataW       = 256,
    parameter int unsigned NumCmpLanes = 4,
    parameter int unsigned MaxPrime    = 32768,
    parameter int unsigned SlotCap     = 8,
    parameter int unsigned HiReserved  = 4
) (
    // Clock and synchronous active-low reset
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    // Scheduler grant
    input  logic                                                                  grant_valid_i,
    input  logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      grant_queue_i,
    input  logic                                                                  grant_hi_i,
    input  logic                                                                  grant_short_i,
    output logic                                                                  accept_o,
    // Queue state
    input  logic               [                              NumQueues-1:0]      q_enable_i,
    input  logic               [                              NumQueues-1:0]      q_fault_i,
    input  logic               [                              NumQueues-1:0]      q_abort_busy_i,
    input  logic               [                              NumQueues-1:0][3:0] q_weight_i,
    // Ring word read (request held until granted, word in the next cycle) and the queue's
    // oldest doorbell record, read with it
    output logic                                                                  ring_req_o,
    output logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      ring_queue_o,
    input  logic                                                                  ring_gnt_i,
    input  logic               [                                       41:0]      ring_base_i,
    input  logic               [                                        3:0]      ring_size_i,
    input  logic               [                                       14:0]      ring_head_i,
    input  logic               [                                       14:0]      ring_tail_i,
    input  logic                                                                  rec_valid_i,
    input  logic               [                                       14:0]      rec_tail_i,
    input  logic               [                                       31:0]      rec_stamp_i,
    // Head updates and record pop
    output logic                                                                  adv_valid_o,
    output logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      adv_queue_o,
    output logic               [                                       14:0]      adv_head_o,
    input  logic                                                                  adv_busy_i,
    output logic                                                                  rew_valid_o,
    output logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      rew_queue_o,
    output logic               [                                       14:0]      rew_head_o,
    output logic                                                                  pop_valid_o,
    output logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      pop_queue_o,
    // Descriptor read requester
           amp_rd_if.requester                                                    desc_rd,
    // A fetch of the queue is in progress (issue stages or outstanding)
    output logic               [                              NumQueues-1:0]      fetch_busy_o,
    // Fault event: read error or unusable completion address
    output logic                                                                  fault_valid_o,
    output logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      fault_queue_o,
    // Descriptor to the cache; done_o marks a local result (nop, failed check, abort)
    output logic                                                                  alloc_valid_o,
    output logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      alloc_queue_o,
    output amp_pkg::amp_desc_t                                                    alloc_desc_o,
    output logic               [                                       31:0]      alloc_stamp_o,
    output logic                                                                  alloc_done_o,
    output amp_pkg::amp_err_e                                                     alloc_err_o,
    // A cache slot was freed (credit return); its queue in the next cycle
    input  logic                                                                  slot_free_i,
    input  logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      free_queue_i,
    // A slot of the queue left the waiting state: dispatched, or freed undispatched
    input  logic                                                                  start_valid_i,
    input  logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      start_queue_i,
    input  logic                                                                  undisp_free_i,
    input  logic               [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      undisp_queue_i,
    // Queues holding fewer waiting descriptors than their weight (fetched first)
    output logic               [                              NumQueues-1:0]      q_short_o,
    // Slots held per queue (QSTATUS.SLOTS), and queues at their cap
    output logic               [                              NumQueues-1:0][4:0] q_slots_o,
    output logic               [                              NumQueues-1:0]      q_full_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned Slots = amp_cfg_pkg::DescCacheEntries;
  localparam int unsigned CredW = $clog2(Slots + 1);
  localparam int unsigned IdxW = 15;
  localparam int unsigned FetchDepth = 8;
  localparam int unsigned Beats = amp_pkg::DescW / DataW;
  localparam int unsigned BeatW = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned QSlotW = 5;

  if (DataW != 128 && DataW != 256) begin : gen_check_dataw
    $fatal(1, "amp_qm_fetch: DataW must be 128 or 256");
  end
  if (SlotCap < 1 || SlotCap > Slots || HiReserved >= Slots || Slots >= (1 << QSlotW))
  begin : gen_check_caps
    $fatal(1, "amp_qm_fetch: need 1 <= SlotCap <= cache slots and HiReserved < cache slots");
  end

  // Fetch FIFO entry: one outstanding descriptor read.
  typedef struct packed {
    logic [QIdxW-1:0] qnum;
    logic [CredW-1:0] count;    // descriptors requested
    logic [IdxW-1:0]  head;     // ring index of the first
    logic [IdxW-1:0]  mask;     // ring mask
    logic [31:0]      stamp;    // doorbell stamp of all of them
    logic             rec_pop;  // the fetch ends at the oldest record's tail
  } fetch_ent_t;

  localparam int unsigned EntW = $bits(fetch_ent_t);

  function automatic logic [CredW-1:0] sat_slots(input logic [IdxW:0] val);
    return (val >= (IdxW + 1)'(Slots)) ? CredW'(Slots) : CredW'(val);
  endfunction

  function automatic logic [CredW-1:0] min2(input logic [CredW-1:0] a, input logic [CredW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic       [               CredW-1:0]             credits_q;
  logic       [               CredW-1:0]             credits_d;
  logic       [           NumQueues-1:0]             fetch_busy_q;
  logic       [           NumQueues-1:0]             fetch_busy_d;
  logic                                              fifo_wr_ready;
  logic                                              fifo_rd_valid;
  logic                                              fifo_rd_ready;
  fetch_ent_t                                        fifo_wr_ent;
  fetch_ent_t                                        fifo_rd_ent;
  logic       [$clog2(FetchDepth+1)-1:0]             fifo_level;

  // -----------------------------------------------------------------------------------------
  // Issue: F0 grant, G RAM reads and muxes, F1 distances and address, F2 count, F3 request
  // -----------------------------------------------------------------------------------------
  logic                                              f0_go;
  logic                                              f0_class_ok;
  logic                                              g_valid_q;
  logic       [               QIdxW-1:0]             g_queue_q;
  logic                                              g_hi_q;
  logic                                              g_short_q;
  logic       [           NumQueues-1:0][QSlotW-1:0] qwait_q;
  logic       [           NumQueues-1:0][QSlotW-1:0] qwait_d;
  logic       [           NumQueues-1:0]             short_q;
  logic       [           NumQueues-1:0]             short_d;
  logic       [           NumQueues-1:0][QSlotW-1:0] wait_limit;
  logic       [              QSlotW-1:0]             g_cap_room;
  logic       [              QSlotW-1:0]             g_wait_room;
  logic                                              f1_hi_q;
  logic       [              QSlotW-1:0]             f1_room_q;
  logic                                              f2_hi_q;
  logic       [              QSlotW-1:0]             f2_room_q;
  logic       [               CredW-1:0]             f2_credits;
  logic       [           NumQueues-1:0][QSlotW-1:0] qslots_q;
  logic       [           NumQueues-1:0][QSlotW-1:0] qslots_d;
  logic                                              freed_q;
  logic                                              g_gnt;
  logic                                              f1_valid_q;
  logic       [               QIdxW-1:0]             f1_queue_q;
  logic       [                IdxW-1:0]             f1_mask;
  logic                                              f2_valid_q;
  logic       [               QIdxW-1:0]             f2_queue_q;
  logic       [                IdxW-1:0]             f2_head_q;
  logic       [                IdxW-1:0]             f2_mask_q;
  logic       [                  IdxW:0]             f2_avail_q;
  logic       [                  IdxW:0]             f2_to_wrap_q;
  logic       [                  IdxW:0]             f2_rec_left_q;
  logic       [                    41:0]             f2_addr_q;
  logic       [                    31:0]             f2_stamp_q;
  logic                                              f2_rec_valid_q;
  logic       [                IdxW-1:0]             f2_rec_tail_q;
  logic       [               CredW-1:0]             f2_count;
  logic                                              f2_cancel;
  logic                                              f2_issue;
  logic                                              f3_valid_q;
  logic       [               QIdxW-1:0]             f3_queue_q;
  logic       [                IdxW-1:0]             f3_head_q;
  logic       [                IdxW-1:0]             f3_mask_q;
  logic       [               CredW-1:0]             f3_count_q;
  logic       [                    41:0]             f3_addr_q;
  logic       [                    31:0]             f3_stamp_q;
  logic                                              f3_rec_valid_q;
  logic       [                IdxW-1:0]             f3_rec_tail_q;
  logic       [                IdxW-1:0]             f3_new_head;
  logic                                              f3_fire;

  // One fetch in the issue stages at a time; a fetch needs a credit and a fetch FIFO entry,
  // and the ring must have applied the previous issue's head advance (its one-entry hold).
  // The grant is registered (G) before its queue indexes the RAMs and the per-queue muxes, so
  // the 64-input arbiter and the 64-input muxes sit in different cycles.
  // A class-0 grant is taken only while more than HiReserved credits are free, so class 1
  // always finds HiReserved slots.
  always_comb begin
    f0_class_ok = grant_hi_i ? (credits_q != '0) : (credits_q > CredW'(HiReserved));
    f0_go           = grant_valid_i && !g_valid_q && !f1_valid_q && !f2_valid_q &&
                      !f3_valid_q && !adv_busy_i && f0_class_ok &&
                      (fifo_level < ($clog2(FetchDepth + 1))'(FetchDepth));
    accept_o = f0_go;
    ring_req_o = g_valid_q;
    ring_queue_o = g_queue_q;
    g_gnt = g_valid_q && ring_gnt_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      g_valid_q  <= 1'b0;
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else begin
      if (f0_go || g_gnt) g_valid_q <= f0_go;
      f1_valid_q <= g_gnt;
      f2_valid_q <= f1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f0_go) begin
      g_queue_q <= grant_queue_i;
      g_hi_q    <= grant_hi_i;
      g_short_q <= grant_short_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (g_gnt) begin
      f1_queue_q <= g_queue_q;
      f1_hi_q <= g_hi_q;
      // The queue's own fetch is the only one that adds to its counts, and none is
      // outstanding: the room can only grow until F2.
      f1_room_q <= (g_short_q && (g_wait_room < g_cap_room)) ? g_wait_room : g_cap_room;
    end
  end

  // Room under the slot cap, and for a grant of a queue short of waiting descriptors, room
  // up to twice its weight in waiting descriptors: a short queue's fetch takes no more than
  // about two rounds' worth, so that the other short queues of its class find slots.
  always_comb begin
    g_cap_room  = (qslots_q[g_queue_q] >= QSlotW'(SlotCap)) ? '0 :
                  QSlotW'(SlotCap) - qslots_q[g_queue_q];
    g_wait_room = (qwait_q[g_queue_q] >= wait_limit[g_queue_q]) ? '0 :
                  wait_limit[g_queue_q] - qwait_q[g_queue_q];
  end

  // F1: posted descriptors, descriptors before the wrap, descriptors up to the record's tail
  // (all of the posted ones when no record is held), and the fetch address base + 64 * head,
  // from the ring word read in G.
  always_comb begin
    f1_mask = IdxW'((16'd1 << ring_size_i) - 16'd1);
  end

  always_ff @(posedge clk_i) begin
    if (f1_valid_q) begin
      f2_queue_q <= f1_queue_q;
      f2_head_q <= ring_head_i;
      f2_mask_q <= f1_mask;
      f2_avail_q <= {1'b0, (ring_tail_i - ring_head_i) & f1_mask};
      f2_to_wrap_q <= {1'b0, f1_mask - ring_head_i} + 1'b1;
      f2_rec_left_q  <= rec_valid_i ? {1'b0, (rec_tail_i - ring_head_i) & f1_mask} :
                                      {1'b0, (ring_tail_i - ring_head_i) & f1_mask};
      f2_addr_q <= ring_base_i + 42'(ring_head_i);
      f2_stamp_q <= rec_stamp_i;
      f2_rec_valid_q <= rec_valid_i;
      f2_rec_tail_q <= rec_tail_i;
      f2_hi_q <= f1_hi_q;
      f2_room_q <= f1_room_q;
    end
  end

  // F2: the least count, checked against the queue state once more. Class 0 counts only the
  // credits above the reserve.
  always_comb begin
    if (f2_hi_q) begin
      f2_credits = credits_q;
    end else begin
      f2_credits = (credits_q > CredW'(HiReserved)) ? credits_q - CredW'(HiReserved) : '0;
    end
    f2_count = min2(
      min2(
        min2(sat_slots(f2_avail_q), sat_slots(f2_to_wrap_q)), sat_slots(f2_rec_left_q)
      ),
      min2(
        f2_credits, CredW'(f2_room_q))
    );
    f2_cancel = f2_valid_q && (!q_enable_i[f2_queue_q] || q_fault_i[f2_queue_q] ||
                               q_abort_busy_i[f2_queue_q] || (f2_count == '0));
    f2_issue = f2_valid_q && !f2_cancel;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
    end else if (f2_issue || f3_fire) begin
      f3_valid_q <= f2_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f2_issue) begin
      f3_queue_q     <= f2_queue_q;
      f3_head_q      <= f2_head_q;
      f3_mask_q      <= f2_mask_q;
      f3_count_q     <= f2_count;
      f3_addr_q      <= f2_addr_q;
      f3_stamp_q     <= f2_stamp_q;
      f3_rec_valid_q <= f2_rec_valid_q;
      f3_rec_tail_q  <= f2_rec_tail_q;
    end
  end

  // F3: the request; on its handshake the head moves and the fetch enters the fetch FIFO.
  always_comb begin
    f3_new_head         = (f3_head_q + IdxW'(f3_count_q)) & f3_mask_q;
    desc_rd.req_valid   = f3_valid_q;
    desc_rd.req_addr    = {f3_addr_q, 6'd0};
    desc_rd.req_len     = 32'(f3_count_q) << 6;
    f3_fire             = f3_valid_q && desc_rd.req_ready;
    adv_valid_o         = f3_fire;
    adv_queue_o         = f3_queue_q;
    adv_head_o          = f3_new_head;
    fifo_wr_ent.qnum    = f3_queue_q;
    fifo_wr_ent.count   = f3_count_q;
    fifo_wr_ent.head    = f3_head_q;
    fifo_wr_ent.mask    = f3_mask_q;
    fifo_wr_ent.stamp   = f3_stamp_q;
    fifo_wr_ent.rec_pop = f3_rec_valid_q && (f3_new_head == f3_rec_tail_q);
  end

  amp_fifo_sync #(
      .Width(EntW),
      .Depth(FetchDepth)
  ) u_fetch_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(f3_fire),
      .wr_ready_o(fifo_wr_ready),
      .wr_data_i (fifo_wr_ent),
      .rd_valid_o(fifo_rd_valid),
      .rd_ready_i(fifo_rd_ready),
      .rd_data_o (fifo_rd_ent),
      .level_o   (fifo_level)
  );

  // -----------------------------------------------------------------------------------------
  // Arrival: A0 collects the beats of a descriptor
  // -----------------------------------------------------------------------------------------
  logic                        a0_fire;
  logic                        a0_desc_end;
  logic                        a0_err;
  logic [BeatW-1:0]            beat_q;
  logic [BeatW-1:0]            beat_d;
  logic [Beats-2:0][DataW-1:0] beats_q;
  logic [Beats-1:0][DataW-1:0] a0_full;

  always_comb begin
    desc_rd.rsp_ready = 1'b1;
    desc_rd.abort = 1'b0;
    a0_fire = desc_rd.rsp_valid;
    // A range ends early only with an error; a short range without one is treated alike.
    a0_err            = (desc_rd.rsp_err != 2'(amp_pkg::RespOkay)) ||
                        (desc_rd.rsp_last && (beat_q != BeatW'(Beats - 1)));
    a0_desc_end = !a0_err && (beat_q == BeatW'(Beats - 1));
    beat_d = (a0_desc_end || a0_err) ? '0 : beat_q + 1'b1;
    fifo_rd_ready = a0_fire && desc_rd.rsp_last;
    a0_full = {desc_rd.rsp_data, beats_q};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (a0_fire) begin
      beat_q <= beat_d;
    end
  end

  for (genvar b = 0; b < Beats - 1; b++) begin : gen_beat
    always_ff @(posedge clk_i) begin
      if (a0_fire && (beat_q == BeatW'(b))) beats_q[b] <= desc_rd.rsp_data;
    end
  end

  // -----------------------------------------------------------------------------------------
  // A1: registered token (a descriptor, or the error that ends a fetch) and its checks
  // -----------------------------------------------------------------------------------------
  logic                     a1_valid_q;
  logic                     a1_desc_q;
  logic                     a1_err_q;
  logic                     a1_last_q;
  fetch_ent_t               a1_ent_q;
  amp_pkg::amp_desc_t       a1_data_q;
  logic               [9:0] a1_flags;
  logic                     a1_cmpl_bad;
  logic                     a1_is_nop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= a0_fire && (a0_desc_end || a0_err || desc_rd.rsp_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (a0_fire) begin
      a1_desc_q <= a0_desc_end;
      a1_err_q  <= a0_err;
      a1_last_q <= desc_rd.rsp_last;
      a1_ent_q  <= fifo_rd_ent;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a0_fire && a0_desc_end) a1_data_q <= amp_pkg::amp_desc_t'(a0_full);
  end

  amp_qm_check #(
      .NumCmpLanes(NumCmpLanes),
      .MaxPrime   (MaxPrime)
  ) u_check (
      .desc_i     (a1_data_q),
      .err_flags_o(a1_flags),
      .cmpl_bad_o (a1_cmpl_bad),
      .is_nop_o   (a1_is_nop)
  );

  // -----------------------------------------------------------------------------------------
  // A2: first error code, allocation, end of fetch
  // -----------------------------------------------------------------------------------------
  logic                           a2_valid_q;
  logic                           a2_desc_q;
  logic                           a2_err_q;
  logic                           a2_last_q;
  fetch_ent_t                     a2_ent_q;
  amp_pkg::amp_desc_t             a2_data_q;
  logic               [      9:0] a2_flags_q;
  logic                           a2_cmpl_bad_q;
  logic                           a2_is_nop_q;
  logic               [CredW-1:0] taken_q;
  logic               [CredW-1:0] taken_d;
  logic                           drop_q;
  logic                           drop_d;
  logic                           a2_aborting;
  logic                           a2_alloc;
  logic                           a2_bad_cmpl;
  logic               [CredW-1:0] a2_taken;
  logic                           a2_short;
  logic               [CredW-1:0] a2_return;
  amp_pkg::amp_err_e              a2_code;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      a2_desc_q     <= a1_desc_q;
      a2_err_q      <= a1_err_q;
      a2_last_q     <= a1_last_q;
      a2_ent_q      <= a1_ent_q;
      a2_data_q     <= a1_data_q;
      a2_flags_q    <= a1_flags;
      a2_cmpl_bad_q <= a1_cmpl_bad;
      a2_is_nop_q   <= a1_is_nop;
    end
  end

  // First failing check: the codes 0x01 to 0x0A follow the flag order.
  always_comb begin
    a2_code = amp_pkg::ErrNone;
    for (int i = 9; i >= 0; i--) begin
      if (a2_flags_q[i]) a2_code = amp_pkg::amp_err_e'(8'(i + 1));
    end
    if (a2_aborting) a2_code = amp_pkg::ErrAborted;
  end

  // After an unusable completion address the rest of the fetch is dropped. An aborting queue
  // drops such a descriptor without a fault.
  always_comb begin
    a2_aborting = q_abort_busy_i[a2_ent_q.qnum];
    a2_alloc    = a2_valid_q && a2_desc_q && !drop_q && !a2_cmpl_bad_q;
    a2_bad_cmpl = a2_valid_q && a2_desc_q && !drop_q && a2_cmpl_bad_q;
    a2_taken    = taken_q + CredW'(a2_alloc);
    a2_short    = drop_q || a2_bad_cmpl || a2_err_q;
    a2_return   = a2_ent_q.count - a2_taken;
    taken_d     = taken_q;
    drop_d      = drop_q;
    if (a2_valid_q) begin
      taken_d = a2_last_q ? '0 : a2_taken;
      drop_d  = a2_last_q ? 1'b0 : (drop_q || a2_bad_cmpl);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
      drop_q  <= 1'b0;
    end else begin
      taken_q <= taken_d;
      drop_q  <= drop_d;
    end
  end

  always_comb begin
    alloc_valid_o = a2_alloc;
    alloc_queue_o = a2_ent_q.qnum;
    alloc_desc_o  = a2_data_q;
    alloc_stamp_o = a2_ent_q.stamp;
    alloc_done_o  = a2_is_nop_q || (a2_code != amp_pkg::ErrNone);
    alloc_err_o   = a2_code;
    fault_valid_o = !a2_aborting && (a2_bad_cmpl || (a2_valid_q && a2_err_q));
    fault_queue_o = a2_ent_q.qnum;
    // End of a fetch: set the head back after a short fetch, else pop the record.
    rew_valid_o   = a2_valid_q && a2_last_q && a2_short;
    rew_queue_o   = a2_ent_q.qnum;
    rew_head_o    = (a2_ent_q.head + IdxW'(a2_taken)) & a2_ent_q.mask;
    pop_valid_o   = a2_valid_q && a2_last_q && !a2_short && a2_ent_q.rec_pop;
    pop_queue_o   = a2_ent_q.qnum;
  end

  // -----------------------------------------------------------------------------------------
  // Credits and busy flags
  // -----------------------------------------------------------------------------------------
  always_comb begin
    credits_d = credits_q + CredW'(slot_free_i);
    if (f3_fire) credits_d = credits_d - f3_count_q;
    if (a2_valid_q && a2_last_q) credits_d = credits_d + a2_return;
  end

  always_comb begin
    fetch_busy_d = fetch_busy_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (f2_cancel && (f2_queue_q == QIdxW'(q))) fetch_busy_d[q] = 1'b0;
      if (a2_valid_q && a2_last_q && (a2_ent_q.qnum == QIdxW'(q))) fetch_busy_d[q] = 1'b0;
      if (f0_go && (grant_queue_i == QIdxW'(q))) fetch_busy_d[q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_q    <= CredW'(Slots);
      fetch_busy_q <= '0;
    end else begin
      credits_q    <= credits_d;
      fetch_busy_q <= fetch_busy_d;
    end
  end

  assign fetch_busy_o = fetch_busy_q;

  // Slots held per queue: reserved at issue, unused reservations returned at the end of the
  // fetch, one less for each slot of the queue freed (counted in the cycle after the pop,
  // when the freed slot's queue is known: the count is high by one for a cycle, never low).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      freed_q <= 1'b0;
    end else begin
      freed_q <= slot_free_i;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic [QSlotW-1:0] add;
      logic [QSlotW-1:0] sub;
      add = (f3_fire && (f3_queue_q == QIdxW'(q))) ? QSlotW'(f3_count_q) : '0;
      sub = (a2_valid_q && a2_last_q && (a2_ent_q.qnum == QIdxW'(q))) ? QSlotW'(a2_return) : '0;
      sub = sub + QSlotW'(freed_q && (free_queue_i == QIdxW'(q)));
      qslots_d[q] = qslots_q[q] + add - sub;
      q_full_o[q] = (qslots_q[q] >= QSlotW'(SlotCap));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      qslots_q <= '0;
    end else begin
      qslots_q <= qslots_d;
    end
  end

  assign q_slots_o = qslots_q;

  // Waiting descriptors per queue (reserved or in the cache, not dispatched): like the slot
  // count, but down at the dispatch of a slot (or at the free of a slot never dispatched:
  // nop, failed check, abort) instead of at its free. A queue holding fewer than its weight
  // is short: the scheduler fetches for the short queues of a class first, so the cache
  // slots go where the deficit round robin of the dispatch needs them (a queue of weight w
  // dispatches w a round). The flag is registered from the next count.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic [QSlotW-1:0] add;
      logic [QSlotW-1:0] sub;
      logic [QSlotW-1:0] weight;
      weight = (q_weight_i[q] == '0) ? QSlotW'(1) : QSlotW'(q_weight_i[q]);
      wait_limit[q] = weight << 1;
      add = (f3_fire && (f3_queue_q == QIdxW'(q))) ? QSlotW'(f3_count_q) : '0;
      sub = (a2_valid_q && a2_last_q && (a2_ent_q.qnum == QIdxW'(q))) ? QSlotW'(a2_return) : '0;
      sub = sub + QSlotW'(start_valid_i && (start_queue_i == QIdxW'(q)));
      sub = sub + QSlotW'(undisp_free_i && (undisp_queue_i == QIdxW'(q)));
      qwait_d[q] = qwait_q[q] + add - sub;
      short_d[q] = (qwait_d[q] < weight);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      qwait_q <= '0;
      short_q <= '1;
    end else begin
      qwait_q <= qwait_d;
      short_q <= short_d;
    end
  end

  assign q_short_o = short_q;

  // Beat byte counts are implied by the 64-byte ranges; FIFO space is checked at F0.
  logic unused_rd;
  assign unused_rd = ^{desc_rd.rsp_bytes, desc_rd.idle, fifo_wr_ready, fifo_rd_valid};

endmodule
