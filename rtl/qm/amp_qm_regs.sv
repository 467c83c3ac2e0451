// amp_qm_regs: queue registers of the queue manager, per-queue control and status flops, the
//   RAM-held MSI registers and QDONE_COUNT, and abort sequencing.
// Function: decodes register accesses at RegQueueBase + 64 B per queue, applies writes with
//   their byte strobes, turns QTAIL writes into doorbell events and QCTRL.abort into an abort
//   start, keeps the sticky status bits, counts records written per queue, and lends the read
//   port of the MSI RAM to the completion stage. RING_BASE, RING_SIZE, QHEAD and QTAIL live in
//   the ring word of amp_qm_ring, reached through its register port (as are QTAIL and QCTRL
//   writes, which act on the word).
// Latency: register access accepted in cycle n (S0), RAM read or flop select in S1 (n+1, later
//   while a datapath user holds the RAM port), write and response in S2. MSI reads: data in
//   the cycle after the read enable. QDONE_COUNT increments: read, add, write.
// Handshakes: one register access at a time (req_valid held until rsp_valid). Datapath RAM
//   users have priority over register accesses; none repeats every cycle. After reset a sweep
//   of NumQueues cycles clears the RAM-held registers; register accesses wait for it.
module amp_qm_regs #(
    parameter int unsigned NumQueues = 64
) (
    // Clock and synchronous active-low reset
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    // Register bus
           amp_csr_if.unit                                                    csr,
    // Cycle stamp for doorbells (cycle counter bits 31..0)
    input  logic           [                                       31:0]      stamp_i,
    // Per-queue configuration and status
    output logic           [                              NumQueues-1:0]      q_enable_o,
    output logic           [                              NumQueues-1:0]      q_prio_o,
    output logic           [                              NumQueues-1:0][3:0] q_weight_o,
    output logic           [                              NumQueues-1:0]      q_msi_en_o,
    output logic           [                              NumQueues-1:0]      q_fault_o,
    output logic           [                              NumQueues-1:0]      q_abort_busy_o,
    output logic           [                              NumQueues-1:0]      q_abort_pend_o,
    // Reset sweep of the RAM-held registers, also of the ring words
    output logic                                                              init_o,
    output logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      init_idx_o,
    // Ring word port (amp_qm_ring): request and grant in S1, fields and writes in S2
    output logic                                                              ring_req_o,
    output logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      ring_queue_o,
    input  logic                                                              ring_gnt_i,
    input  logic           [                                       41:0]      ring_base_i,
    input  logic           [                                        3:0]      ring_size_i,
    input  logic           [                                       14:0]      ring_head_i,
    input  logic           [                                       14:0]      ring_tail_i,
    output logic                                                              ring_wr_base_lo_o,
    output logic                                                              ring_wr_base_hi_o,
    output logic                                                              ring_wr_size_o,
    output logic           [                                       31:0]      ring_wr_value_o,
    // Queues whose head differs from their tail (idle status)
    input  logic           [                              NumQueues-1:0]      q_nonempty_i,
    // Doorbell events to the ring state, overflow reports back
    output logic                                                              db_valid_o,
    output logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      db_queue_o,
    output logic           [                                       31:0]      db_value_o,
    output logic           [                                       31:0]      db_stamp_o,
    input  logic                                                              db_ovf_valid_i,
    input  logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      db_ovf_queue_i,
    // Abort start (to ring, cache, fetch) and abort pulse sent (from dispatch)
    output logic                                                              abort_start_valid_o,
    output logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      abort_start_queue_o,
    input  logic                                                              abort_sent_valid_i,
    input  logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      abort_sent_queue_i,
    // Activity of each queue in the other stages
    input  logic           [                              NumQueues-1:0]      fetch_busy_i,
    input  logic           [                              NumQueues-1:0]      list_busy_i,
    input  logic           [                              NumQueues-1:0]      cmpl_busy_i,
    // Cache slots held per queue (QSTATUS.SLOTS)
    input  logic           [                              NumQueues-1:0][4:0] q_slots_i,
    // Fault events
    input  logic                                                              fetch_fault_valid_i,
    input  logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      fetch_fault_queue_i,
    input  logic                                                              cmpl_fault_valid_i,
    input  logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      cmpl_fault_queue_i,
    // MSI RAM read port (completion): address bits 47..2 and data
    input  logic                                                              msi_rd_en_i,
    input  logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      msi_rd_queue_i,
    output logic           [                                       45:0]      msi_addr_o,
    output logic           [                                       31:0]      msi_data_o,
    // Record written without error: QDONE_COUNT increment
    input  logic                                                              cnt_inc_valid_i,
    input  logic           [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]      cnt_inc_queue_i,
    // Interrupt pulses
    output logic                                                              irq_fault_o,
    output logic                                                              irq_db_ovf_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned CsrAddrW = amp_pkg::CsrAddrW;
  localparam logic [CsrAddrW-1:0] RegionBytes = CsrAddrW'(NumQueues * amp_pkg::RegQueueStride);

  // Register index: byte offset bits 5..2 within a queue's 64-byte block.
  typedef enum logic [3:0] {
    RegRingBaseLo = 4'd0,
    RegRingBaseHi = 4'd1,
    RegRingSize   = 4'd2,
    RegQHead      = 4'd3,
    RegQTail      = 4'd4,
    RegQCtrl      = 4'd5,
    RegQStatus    = 4'd6,
    RegMsiAddrLo  = 4'd7,
    RegMsiAddrHi  = 4'd8,
    RegMsiData    = 4'd9,
    RegMsiCtrl    = 4'd10,
    RegQDoneCount = 4'd11
  } qm_reg_e;

  // Field positions.
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlDrainBit = 1;
  localparam int unsigned CtrlAbortBit = 2;
  localparam int unsigned CtrlPrioBit = 8;
  localparam int unsigned CtrlWeightLsb = 16;
  localparam int unsigned StatBusyBit = 0;
  localparam int unsigned StatIdleBit = 1;
  localparam int unsigned StatDrainedBit = 2;
  localparam int unsigned StatAbortedBit = 3;
  localparam int unsigned StatFaultBit = 4;
  localparam int unsigned StatDbOvfBit = 5;
  localparam int unsigned StatDbDropBit = 6;
  localparam int unsigned StatSlotsLsb = 8;

  if (NumQueues < 1 || NumQueues > 64) begin : gen_check_queues
    $fatal(1, "amp_qm_regs: NumQueues must be 1 to 64");
  end
  if (NumQueues * amp_pkg::RegQueueStride > 4096) begin : gen_check_region
    $fatal(1, "amp_qm_regs: the queue registers must fit in 4 KiB");
  end

  // -----------------------------------------------------------------------------------------
  // Reset sweep of the RAM-held registers
  // -----------------------------------------------------------------------------------------
  logic             init_q;
  logic             init_d;
  logic [QIdxW-1:0] init_idx_q;
  logic [QIdxW-1:0] init_idx_d;

  always_comb begin
    init_idx_d = init_idx_q + 1'b1;
    init_d     = init_q && (init_idx_q != QIdxW'(NumQueues - 1));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
    end else begin
      init_q <= init_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Access pipeline: S0 accept and decode, S1 RAM read / flop select, S2 write and respond
  // -----------------------------------------------------------------------------------------
  logic                   acc_busy_q;
  logic                   acc_busy_d;
  logic                   s0_accept;
  logic    [CsrAddrW-1:0] s0_offset;
  logic                   s0_in_region;

  logic                   s1_valid_q;
  logic                   s1_write_q;
  logic                   s1_error_q;
  logic    [   QIdxW-1:0] s1_queue_q;
  qm_reg_e                s1_reg_q;
  logic    [        31:0] s1_wdata_q;
  logic    [         3:0] s1_wstrb_q;
  logic    [        31:0] s1_stamp_q;
  logic                   s1_adv;
  logic                   s1_needs_ring;
  logic                   s1_needs_msi;
  logic                   s1_port_free;
  logic    [        31:0] s1_flop_rdata;

  logic                   s2_valid_q;
  logic                   s2_write_q;
  logic                   s2_error_q;
  logic    [   QIdxW-1:0] s2_queue_q;
  qm_reg_e                s2_reg_q;
  logic    [        31:0] s2_wdata_q;
  logic    [         3:0] s2_wstrb_q;
  logic    [        31:0] s2_stamp_q;
  logic    [        31:0] s2_flop_rdata_q;
  logic    [        31:0] s2_cur;
  logic    [        31:0] s2_mask;
  logic    [        31:0] s2_merged;
  logic    [        31:0] s2_set;
  logic                   s2_wr;

  // A new access is taken only when none is in S1 or S2 and the reset sweep is over.
  always_comb begin
    s0_accept    = csr.req_valid && !acc_busy_q && !init_q;
    s0_offset    = csr.req.addr - amp_pkg::RegQueueBase;
    s0_in_region = (csr.req.addr >= amp_pkg::RegQueueBase) && (s0_offset < RegionBytes);
    acc_busy_d   = acc_busy_q;
    if (s0_accept) begin
      acc_busy_d = 1'b1;
    end else if (s2_valid_q) begin
      acc_busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_busy_q <= 1'b0;
    end else begin
      acc_busy_q <= acc_busy_d;
    end
  end

  // S1 leaves when its RAM port is free this cycle (datapath users first). QCTRL writes take
  // the ring port because an abort start sets the head to the tail in the ring word.
  always_comb begin
    s1_needs_ring = (s1_reg_q == RegRingBaseLo) || (s1_reg_q == RegRingBaseHi) ||
                    (s1_reg_q == RegRingSize) || (s1_reg_q == RegQHead) ||
                    (s1_reg_q == RegQTail) || (s1_write_q && (s1_reg_q == RegQCtrl));
    s1_needs_msi  = (s1_reg_q == RegMsiAddrLo) || (s1_reg_q == RegMsiAddrHi) ||
                    (s1_reg_q == RegMsiData) || (s1_reg_q == RegQDoneCount);
    s1_port_free  = !(s1_needs_ring && !ring_gnt_i) &&
                    !(s1_needs_msi && (msi_rd_en_i || cnt_inc_valid_i));
    s1_adv = s1_valid_q && (s1_error_q || s1_port_free);
    ring_req_o = s1_valid_q && !s1_error_q && s1_needs_ring;
    ring_queue_o = s1_queue_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s0_accept || s1_adv) begin
      s1_valid_q <= s0_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_accept) begin
      s1_write_q <= csr.req.write;
      s1_error_q <= !s0_in_region || (s0_offset[5:2] > 4'(RegQDoneCount));
      s1_queue_q <= s0_offset[6+:QIdxW];
      s1_reg_q   <= qm_reg_e'(s0_offset[5:2]);
      s1_wdata_q <= csr.req.wdata;
      s1_wstrb_q <= csr.req.wstrb;
      s1_stamp_q <= stamp_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_adv;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv) begin
      s2_write_q      <= s1_write_q;
      s2_error_q      <= s1_error_q;
      s2_queue_q      <= s1_queue_q;
      s2_reg_q        <= s1_reg_q;
      s2_wdata_q      <= s1_wdata_q;
      s2_wstrb_q      <= s1_wstrb_q;
      s2_stamp_q      <= s1_stamp_q;
      s2_flop_rdata_q <= s1_flop_rdata;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Per-queue flops
  // -----------------------------------------------------------------------------------------
  logic [NumQueues-1:0]      enable_q;
  logic [NumQueues-1:0]      enable_d;
  logic [NumQueues-1:0]      drain_q;
  logic [NumQueues-1:0]      drain_d;
  logic [NumQueues-1:0]      prio_q;
  logic [NumQueues-1:0]      prio_d;
  logic [NumQueues-1:0][3:0] weight_q;
  logic [NumQueues-1:0][3:0] weight_d;
  logic [NumQueues-1:0]      msi_en_q;
  logic [NumQueues-1:0]      msi_en_d;
  logic [NumQueues-1:0]      fault_q;
  logic [NumQueues-1:0]      fault_d;
  logic [NumQueues-1:0]      aborted_q;
  logic [NumQueues-1:0]      aborted_d;
  logic [NumQueues-1:0]      db_ovf_q;
  logic [NumQueues-1:0]      db_ovf_d;
  logic [NumQueues-1:0]      db_drop_q;
  logic [NumQueues-1:0]      db_drop_d;
  logic                      db_write;
  logic                      db_dropped;
  logic [NumQueues-1:0]      abort_busy_q;
  logic [NumQueues-1:0]      abort_busy_d;
  logic [NumQueues-1:0]      abort_pend_q;
  logic [NumQueues-1:0]      abort_pend_d;
  logic [NumQueues-1:0]      busy_vec;
  logic [NumQueues-1:0]      abort_done;
  logic [NumQueues-1:0]      s2_sel;
  logic [NumQueues-1:0]      fault_set;
  logic                      abort_start;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      s2_sel[q] = (s2_queue_q == QIdxW'(q));
    end
    busy_vec   = fetch_busy_i | list_busy_i | cmpl_busy_i | abort_busy_q;
    // An abort ends once its pulse is sent and the queue has nothing left anywhere.
    abort_done = abort_busy_q & ~abort_pend_q & ~fetch_busy_i & ~list_busy_i & ~cmpl_busy_i;
    s2_wr      = s2_valid_q && s2_write_q && !s2_error_q;
  end

  // Byte-strobe merge of the write data into the current value.
  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      s2_mask[8*b+:8] = {8{s2_wstrb_q[b]}};
    end
    s2_merged = (s2_cur & ~s2_mask) | (s2_wdata_q & s2_mask);
    s2_set    = s2_wdata_q & s2_mask;
  end

  // Configuration fields written through QCTRL and MSI_CTRL.
  always_comb begin
    enable_d = enable_q;
    drain_d  = drain_q;
    prio_d   = prio_q;
    weight_d = weight_q;
    msi_en_d = msi_en_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (s2_wr && s2_sel[q] && (s2_reg_q == RegQCtrl)) begin
        enable_d[q] = s2_merged[CtrlEnableBit];
        drain_d[q]  = s2_merged[CtrlDrainBit];
        prio_d[q]   = s2_merged[CtrlPrioBit];
        weight_d[q] = s2_merged[CtrlWeightLsb+:4];
      end
      if (s2_wr && s2_sel[q] && (s2_reg_q == RegMsiCtrl)) begin
        msi_en_d[q] = s2_merged[0];
      end
    end
  end

  // Abort start: a write of 1 to QCTRL.abort of a queue whose abort is not already running.
  always_comb begin
    abort_start         = s2_wr && (s2_reg_q == RegQCtrl) && s2_set[CtrlAbortBit] &&
                          !abort_busy_q[s2_queue_q];
    abort_start_valid_o = abort_start;
    abort_start_queue_o = s2_queue_q;
  end

  always_comb begin
    abort_busy_d = abort_busy_q;
    abort_pend_d = abort_pend_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (abort_start && s2_sel[q]) begin
        abort_busy_d[q] = 1'b1;
        abort_pend_d[q] = 1'b1;
      end else begin
        if (abort_done[q]) abort_busy_d[q] = 1'b0;
        if (abort_sent_valid_i && (abort_sent_queue_i == QIdxW'(q))) abort_pend_d[q] = 1'b0;
      end
    end
  end

  // Sticky status: set by events, cleared by a write of 1 (an event in the same cycle wins).
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      fault_set[q] = (fetch_fault_valid_i && (fetch_fault_queue_i == QIdxW'(q))) ||
                     (cmpl_fault_valid_i && (cmpl_fault_queue_i == QIdxW'(q)));
    end
    fault_d   = fault_q;
    aborted_d = aborted_q;
    db_ovf_d  = db_ovf_q;
    db_drop_d = db_drop_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (s2_wr && s2_sel[q] && (s2_reg_q == RegQStatus)) begin
        if (s2_set[StatFaultBit]) fault_d[q] = 1'b0;
        if (s2_set[StatAbortedBit]) aborted_d[q] = 1'b0;
        if (s2_set[StatDbOvfBit]) db_ovf_d[q] = 1'b0;
        if (s2_set[StatDbDropBit]) db_drop_d[q] = 1'b0;
      end
      if (abort_start && s2_sel[q]) aborted_d[q] = 1'b0;
      if (fault_set[q]) fault_d[q] = 1'b1;
      if (abort_done[q]) aborted_d[q] = 1'b1;
      if (db_ovf_valid_i && (db_ovf_queue_i == QIdxW'(q))) db_ovf_d[q] = 1'b1;
      if (db_dropped && s2_sel[q]) db_drop_d[q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q     <= '0;
      drain_q      <= '0;
      prio_q       <= '0;
      weight_q     <= '0;
      msi_en_q     <= '0;
      fault_q      <= '0;
      aborted_q    <= '0;
      db_ovf_q     <= '0;
      db_drop_q    <= '0;
      abort_busy_q <= '0;
      abort_pend_q <= '0;
    end else begin
      enable_q     <= enable_d;
      drain_q      <= drain_d;
      prio_q       <= prio_d;
      weight_q     <= weight_d;
      msi_en_q     <= msi_en_d;
      fault_q      <= fault_d;
      aborted_q    <= aborted_d;
      db_ovf_q     <= db_ovf_d;
      db_drop_q    <= db_drop_d;
      abort_busy_q <= abort_busy_d;
      abort_pend_q <= abort_pend_d;
    end
  end

  always_comb begin
    q_enable_o     = enable_q;
    q_prio_o       = prio_q;
    q_weight_o     = weight_q;
    q_msi_en_o     = msi_en_q;
    q_fault_o      = fault_q;
    q_abort_busy_o = abort_busy_q;
    q_abort_pend_o = abort_pend_q;
  end

  // Doorbell: dropped while the queue drains or aborts, and reported in QSTATUS.DB_DROP (a
  // write that leaves the tail where it is drops nothing).
  always_comb begin
    db_write = s2_wr && (s2_reg_q == RegQTail);
    db_dropped = db_write && (drain_q[s2_queue_q] || abort_busy_q[s2_queue_q]) &&
                 (s2_merged[14:0] != ring_tail_i);
    db_valid_o = db_write && !drain_q[s2_queue_q] && !abort_busy_q[s2_queue_q];
    db_queue_o = s2_queue_q;
    db_value_o = s2_merged;
    db_stamp_o = s2_stamp_q;
  end

  always_comb begin
    irq_fault_o  = fetch_fault_valid_i || cmpl_fault_valid_i;
    irq_db_ovf_o = db_ovf_valid_i;
  end

  // Flop-held register values of the S1 queue, registered into S2.
  always_comb begin
    logic [31:0] status;
    logic        busy;
    logic        idle;
    busy                    = busy_vec[s1_queue_q];
    idle                    = !busy && !q_nonempty_i[s1_queue_q];
    status                  = '0;
    status[StatBusyBit]     = busy;
    status[StatIdleBit]     = idle;
    status[StatDrainedBit]  = idle && drain_q[s1_queue_q];
    status[StatAbortedBit]  = aborted_q[s1_queue_q];
    status[StatFaultBit]    = fault_q[s1_queue_q];
    status[StatDbOvfBit]    = db_ovf_q[s1_queue_q];
    status[StatDbDropBit]   = db_drop_q[s1_queue_q];
    status[StatSlotsLsb+:5] = q_slots_i[s1_queue_q];
    s1_flop_rdata           = '0;
    unique case (s1_reg_q)
      RegQCtrl: begin
        s1_flop_rdata[CtrlEnableBit]    = enable_q[s1_queue_q];
        s1_flop_rdata[CtrlDrainBit]     = drain_q[s1_queue_q];
        s1_flop_rdata[CtrlPrioBit]      = prio_q[s1_queue_q];
        s1_flop_rdata[CtrlWeightLsb+:4] = weight_q[s1_queue_q];
      end
      RegQStatus: s1_flop_rdata = status;
      RegMsiCtrl: s1_flop_rdata[0] = msi_en_q[s1_queue_q];
      default:    s1_flop_rdata = '0;
    endcase
  end

  // -----------------------------------------------------------------------------------------
  // RAM-held registers
  // -----------------------------------------------------------------------------------------
  logic [45:0] msi_word_addr;
  logic [31:0] msi_word_data;
  logic [31:0] msi_word_count;
  logic        s1_msi_rd;

  // MSI and QDONE_COUNT word: the register access reads it in S1 when the completion stage
  // leaves the port free (s1_port_free), and finds the fields in S2.
  always_comb begin
    s1_msi_rd  = s1_adv && !s1_error_q && s1_needs_msi;
    msi_addr_o = msi_word_addr;
    msi_data_o = msi_word_data;
  end

  // Current value of the S2 register: RAM word or flop value.
  always_comb begin
    unique case (s2_reg_q)
      RegRingBaseLo: s2_cur = {ring_base_i[25:0], 6'd0};
      RegRingBaseHi: s2_cur = {16'd0, ring_base_i[41:26]};
      RegRingSize:   s2_cur = {28'd0, ring_size_i};
      RegQHead:      s2_cur = {17'd0, ring_head_i};
      RegQTail:      s2_cur = {17'd0, ring_tail_i};
      RegMsiAddrLo:  s2_cur = {msi_word_addr[29:0], 2'd0};
      RegMsiAddrHi:  s2_cur = {16'd0, msi_word_addr[45:30]};
      RegMsiData:    s2_cur = msi_word_data;
      RegQDoneCount: s2_cur = msi_word_count;
      default:       s2_cur = s2_flop_rdata_q;
    endcase
  end

  // Ring-word writes of S2: the ring applies them to the word it read for this access.
  always_comb begin
    ring_wr_base_lo_o = s2_wr && (s2_reg_q == RegRingBaseLo);
    ring_wr_base_hi_o = s2_wr && (s2_reg_q == RegRingBaseHi);
    ring_wr_size_o    = s2_wr && (s2_reg_q == RegRingSize);
    ring_wr_value_o   = s2_merged;
    init_o            = init_q;
    init_idx_o        = init_idx_q;
  end

  amp_qm_msi #(
      .NumQueues(NumQueues)
  ) u_msi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_i          (init_q),
      .init_idx_i      (init_idx_q),
      .inc_valid_i     (cnt_inc_valid_i),
      .inc_queue_i     (cnt_inc_queue_i),
      .msi_rd_en_i     (msi_rd_en_i),
      .msi_rd_queue_i  (msi_rd_queue_i),
      .reg_rd_en_i     (s1_msi_rd),
      .reg_queue_i     (s1_queue_q),
      .reg_wr_addr_lo_i(s2_wr && (s2_reg_q == RegMsiAddrLo)),
      .reg_wr_addr_hi_i(s2_wr && (s2_reg_q == RegMsiAddrHi)),
      .reg_wr_data_i   (s2_wr && (s2_reg_q == RegMsiData)),
      .reg_wr_value_i  (s2_merged),
      .msi_addr_o      (msi_word_addr),
      .msi_data_o      (msi_word_data),
      .count_o         (msi_word_count)
  );

  // -----------------------------------------------------------------------------------------
  // Response
  // -----------------------------------------------------------------------------------------
  always_comb begin
    csr.rsp_valid = s2_valid_q;
    csr.rsp.rdata = (s2_write_q || s2_error_q) ? '0 : s2_cur;
    csr.rsp.error = s2_error_q;
  end

endmodule
