// amp_qm_ring: ring state and doorbell records of the queue manager.
// Function: keeps each queue's ring word {ring base, RING_SIZE, head, tail} in one RAM, read
//   and written by a one-port read-modify-write pipeline shared by four requesters in fixed
//   priority: head set back after a fetch error, head advance after a fetch issue, fetch
//   issue read, register access (ring registers, doorbells, abort). Doorbells are checked
//   against the ring size and the head; an accepted one moves the tail and appends a record
//   {tail, cycle stamp} to the queue's FIFO of RecDepth records (one RAM). A doorbell with the
//   FIFO full extends the newest record's tail and keeps its stamp. Abort sets head = tail and
//   empties the FIFO; head updates of an aborting queue are ignored.
// Latency: granted in cycle n (O0, RAM read), word on base_o..tail_o in n+1 (O1), where the
//   op's write (if any) also happens; the doorbell overflow report is registered (n+2).
// Handshakes: rew_valid_i is always granted in its cycle; adv_valid_i is held in a register
//   until granted (adv_busy_o high meanwhile, the fetch issues nothing new); fetch_req_i and
//   reg_req_i wait, level-held, for their grant. The register request waits at most for the
//   other requesters' bounded bursts (doc/units/queue_manager.rst).
module amp_qm_ring #(
    parameter int unsigned NumQueues = 64
) (
    // Clock and synchronous active-low reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Reset sweep of the ring RAM (register block), no requests meanwhile
    input  logic                                               init_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] init_idx_i,
    // Register access: request and grant in S1, fields and writes in S2 (the next cycle)
    input  logic                                               reg_req_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] reg_queue_i,
    output logic                                               reg_gnt_o,
    input  logic                                               reg_wr_base_lo_i,
    input  logic                                               reg_wr_base_hi_i,
    input  logic                                               reg_wr_size_i,
    input  logic [                                       31:0] reg_wr_value_i,
    // Doorbell in S2: queue, written QTAIL value and its cycle stamp; overflow report
    input  logic                                               db_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] db_queue_i,
    input  logic [                                       31:0] db_value_i,
    input  logic [                                       31:0] db_stamp_i,
    output logic                                               db_ovf_valid_o,
    output logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] db_ovf_queue_o,
    // Abort start in S2, and the queues whose abort runs
    input  logic                                               abort_start_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] abort_start_queue_i,
    input  logic [                              NumQueues-1:0] q_abort_busy_i,
    // Fetch issue read: request and grant (stage G), word in the next cycle (F1)
    input  logic                                               fetch_req_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] fetch_queue_i,
    output logic                                               fetch_gnt_o,
    // Ring word of the op granted in the previous cycle
    output logic [                                       41:0] base_o,
    output logic [                                        3:0] size_o,
    output logic [                                       14:0] head_o,
    output logic [                                       14:0] tail_o,
    // Oldest doorbell record of the fetch's queue, read at its grant, data with the word
    output logic                                               rec_valid_o,
    output logic [                                       14:0] rec_tail_o,
    output logic [                                       31:0] rec_stamp_o,
    // Head updates from the fetch: advance on issue, set back after an error, record pop
    input  logic                                               adv_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] adv_queue_i,
    input  logic [                                       14:0] adv_head_i,
    output logic                                               adv_busy_o,
    input  logic                                               rew_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] rew_queue_i,
    input  logic [                                       14:0] rew_head_i,
    input  logic                                               pop_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] pop_queue_i,
    // Queues whose head differs from their tail (the scheduler sees all of them every cycle)
    output logic [                              NumQueues-1:0] q_nonempty_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned RecPtrW = $clog2(RecDepth);
  localparam int unsigned RecCntW = $clog2(RecDepth + 1);
  localparam int unsigned IdxW = 15;
  localparam int unsigned BaseW = 42;
  localparam int unsigned SizeW = 4;
  localparam int unsigned RecWords = NumQueues * RecDepth;

  // Ring word: base bits 47..6, log2 of the entries, head and tail indices.
  typedef struct packed {
    logic [BaseW-1:0] base;
    logic [SizeW-1:0] size;
    logic [IdxW-1:0]  head;
    logic [IdxW-1:0]  tail;
  } ring_word_t;

  localparam int unsigned WordW = $bits(ring_word_t);

  // Operation in stage O1.
  typedef enum logic [1:0] {
    OpNone  = 2'd0,
    OpReg   = 2'd1,
    OpFetch = 2'd2,
    OpHead  = 2'd3
  } ring_op_e;

  if (NumQueues < 1 || NumQueues > 64) begin : gen_check_queues
    $fatal(1, "amp_qm_ring: NumQueues must be 1 to 64");
  end

  // Ring mask of a RING_SIZE value: 2**size - 1.
  function automatic logic [IdxW-1:0] ring_mask(input logic [SizeW-1:0] size);
    return IdxW'((16'd1 << size) - 16'd1);
  endfunction

  logic     [NumQueues-1:0][RecPtrW-1:0] rec_wr_ptr_q;
  logic     [NumQueues-1:0][RecPtrW-1:0] rec_wr_ptr_d;
  logic     [NumQueues-1:0][RecPtrW-1:0] rec_rd_ptr_q;
  logic     [NumQueues-1:0][RecPtrW-1:0] rec_rd_ptr_d;
  logic     [NumQueues-1:0][RecCntW-1:0] rec_cnt_q;
  logic     [NumQueues-1:0][RecCntW-1:0] rec_cnt_d;
  logic     [NumQueues-1:0]              nonempty_q;
  logic     [NumQueues-1:0]              nonempty_d;

  // -----------------------------------------------------------------------------------------
  // O0: grant and RAM read. A set-back is granted at once (the arrival stage cannot wait); an
  // advance waits in adv_pend_q; the fetch read is not granted while O1 holds a register op,
  // so that the record FIFO read with it sees every doorbell and abort already applied.
  // -----------------------------------------------------------------------------------------
  logic                                  adv_pend_q;
  logic     [    QIdxW-1:0]              adv_queue_q;
  logic     [     IdxW-1:0]              adv_head_q;
  logic                                  rew_gnt;
  logic                                  adv_gnt;
  logic                                  fetch_gnt;
  logic                                  reg_gnt;
  logic                                  o0_any;
  logic     [    QIdxW-1:0]              o0_queue;
  logic     [     IdxW-1:0]              o0_head;
  ring_op_e                              o0_op;
  ring_op_e                              o1_op_q;
  logic     [    QIdxW-1:0]              o1_queue_q;
  logic     [     IdxW-1:0]              o1_head_q;

  always_comb begin
    rew_gnt   = rew_valid_i;
    adv_gnt   = adv_pend_q && !rew_valid_i;
    fetch_gnt = fetch_req_i && !rew_valid_i && !adv_pend_q && (o1_op_q != OpReg);
    reg_gnt   = reg_req_i && !rew_valid_i && !adv_pend_q && !fetch_req_i;
    o0_any    = rew_gnt || adv_gnt || fetch_gnt || reg_gnt;
    o0_op     = OpNone;
    o0_queue  = reg_queue_i;
    o0_head   = rew_head_i;
    if (rew_gnt) begin
      o0_op    = OpHead;
      o0_queue = rew_queue_i;
    end else if (adv_gnt) begin
      o0_op    = OpHead;
      o0_queue = adv_queue_q;
      o0_head  = adv_head_q;
    end else if (fetch_gnt) begin
      o0_op    = OpFetch;
      o0_queue = fetch_queue_i;
    end else if (reg_gnt) begin
      o0_op = OpReg;
    end
    fetch_gnt_o = fetch_gnt;
    reg_gnt_o   = reg_gnt;
    adv_busy_o  = adv_pend_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      adv_pend_q <= 1'b0;
    end else if (adv_valid_i || adv_gnt) begin
      adv_pend_q <= adv_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_valid_i) begin
      adv_queue_q <= adv_queue_i;
      adv_head_q  <= adv_head_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      o1_op_q <= OpNone;
    end else begin
      o1_op_q <= o0_op;
    end
  end

  always_ff @(posedge clk_i) begin
    if (o0_any) begin
      o1_queue_q <= o0_queue;
      o1_head_q  <= o0_head;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Ring RAM with the write of the previous cycle forwarded: a read of the address written in
  // the same cycle is undefined, and every op writes in the cycle after its read, so that
  // write is the only one the word can miss.
  // -----------------------------------------------------------------------------------------
  ring_word_t             ram_rd_word;
  ring_word_t             o1_word;
  ring_word_t             wr_word;
  logic                   wr_en;
  logic       [QIdxW-1:0] wr_addr;
  logic                   fwd_valid_q;
  logic       [QIdxW-1:0] fwd_queue_q;
  ring_word_t             fwd_word_q;
  ring_word_t             init_word;

  always_comb begin
    init_word      = '0;
    init_word.size = SizeW'(1);
    o1_word        = (fwd_valid_q && (fwd_queue_q == o1_queue_q)) ? fwd_word_q : ram_rd_word;
    base_o         = o1_word.base;
    size_o         = o1_word.size;
    head_o         = o1_word.head;
    tail_o         = o1_word.tail;
  end

  amp_ram_2p #(
      .Words(NumQueues),
      .DataW(WordW)
  ) u_ring_ram (
      .clk_i    (clk_i),
      .rd_en_i  (o0_any),
      .rd_addr_i(o0_queue),
      .rd_data_o(ram_rd_word),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_word)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      fwd_queue_q <= wr_addr;
      fwd_word_q  <= wr_word;
    end
  end

  // -----------------------------------------------------------------------------------------
  // O1: doorbell check. The new tail may not have bits above the ring size, nor pass the head:
  // its distance from the head must not be below the old tail's.
  // -----------------------------------------------------------------------------------------
  logic [   IdxW-1:0] db_mask;
  logic [   IdxW-1:0] db_new_tail;
  logic [   IdxW-1:0] db_new_dist;
  logic [   IdxW-1:0] db_old_dist;
  logic               db_out_of_ring;
  logic               db_ovf;
  logic               db_accept;
  logic               db_full;
  logic [RecPtrW-1:0] db_wr_ptr;
  logic [RecPtrW-1:0] db_newest_ptr;
  logic               db_ovf_valid_q;
  logic [  QIdxW-1:0] db_ovf_queue_q;

  always_comb begin
    db_mask = ring_mask(o1_word.size);
    db_new_tail = db_value_i[IdxW-1:0];
    db_out_of_ring = (db_value_i[31:IdxW] != '0) || ((db_new_tail & ~db_mask) != '0);
    db_new_dist = (db_new_tail - o1_word.head) & db_mask;
    db_old_dist = (o1_word.tail - o1_word.head) & db_mask;
    db_ovf = db_valid_i && (db_out_of_ring || (db_new_dist < db_old_dist));
    db_accept      = db_valid_i && !db_ovf && (db_new_tail != o1_word.tail) &&
                     !q_abort_busy_i[db_queue_i];
    db_full = (rec_cnt_q[db_queue_i] == RecCntW'(RecDepth));
    db_wr_ptr = rec_wr_ptr_q[db_queue_i];
    db_newest_ptr = db_wr_ptr - 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      db_ovf_valid_q <= 1'b0;
    end else begin
      db_ovf_valid_q <= db_ovf;
    end
  end

  always_ff @(posedge clk_i) begin
    if (db_ovf) db_ovf_queue_q <= db_queue_i;
  end

  assign db_ovf_valid_o = db_ovf_valid_q;
  assign db_ovf_queue_o = db_ovf_queue_q;

  // -----------------------------------------------------------------------------------------
  // O1: the op's write. Register ops write their fields, the doorbell's tail and the abort's
  // head = tail; head ops write the head unless the queue aborts (an issue or error already in
  // flight cannot undo head = tail). The reset sweep writes the reset word.
  // -----------------------------------------------------------------------------------------
  always_comb begin
    wr_word = o1_word;
    if (o1_op_q == OpReg) begin
      if (reg_wr_base_lo_i) wr_word.base[25:0] = reg_wr_value_i[31:6];
      if (reg_wr_base_hi_i) wr_word.base[41:26] = reg_wr_value_i[15:0];
      if (reg_wr_size_i) begin
        wr_word.size = (reg_wr_value_i[3:0] == '0) ? SizeW'(1) : reg_wr_value_i[3:0];
      end
      if (db_accept) wr_word.tail = db_new_tail;
      if (abort_start_valid_i) wr_word.head = o1_word.tail;
    end
    if ((o1_op_q == OpHead) && !q_abort_busy_i[o1_queue_q]) wr_word.head = o1_head_q;
    wr_en   = init_i || (o1_op_q == OpReg) || (o1_op_q == OpHead);
    wr_addr = o1_queue_q;
    if (init_i) begin
      wr_word = init_word;
      wr_addr = init_idx_i;
    end
  end

  // Non-empty flags follow every write of a word. An accepted doorbell leaves the queue
  // non-empty (its new tail is further from the head than the old one), so the flag does not
  // wait for the doorbell check's compare chain.
  always_comb begin
    logic head_op;
    logic word_nonempty;
    head_op       = (o1_op_q == OpHead) && !q_abort_busy_i[o1_queue_q];
    word_nonempty = head_op ? (o1_head_q != o1_word.tail) : (o1_word.head != o1_word.tail);
    if (o1_op_q == OpReg) begin
      if (db_accept) word_nonempty = 1'b1;
      if (abort_start_valid_i) word_nonempty = 1'b0;
    end
    nonempty_d = nonempty_q;
    if (init_i) begin
      nonempty_d[init_idx_i] = 1'b0;
    end else if (wr_en) begin
      nonempty_d[o1_queue_q] = word_nonempty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
    end
  end

  assign q_nonempty_o = nonempty_q;

  // -----------------------------------------------------------------------------------------
  // Record RAM: {tail, stamp}, word {queue, pointer}. Its read port serves the fetch grant
  // (oldest record) and the register grant (newest record): a doorbell that finds the FIFO
  // full rewrites the newest record with the new tail and the record's own stamp, read in O0.
  // The two grants never share a cycle, and no record write falls in a fetch grant's cycle
  // (record writes happen only in O1 of a register op).
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic [IdxW-1:0] tail;
    logic [31:0]     stamp;
  } rec_word_t;

  rec_word_t                        rec_rd_word;
  rec_word_t                        rec_wr_word;
  logic                             rec_rd_en;
  logic                             rec_we;
  logic      [$clog2(RecWords)-1:0] rec_wr_addr;
  logic      [$clog2(RecWords)-1:0] rec_rd_addr;
  logic                             rec_valid_q;

  always_comb begin
    rec_rd_en = fetch_gnt || reg_gnt;
    rec_rd_addr       = fetch_gnt ? {fetch_queue_i, rec_rd_ptr_q[fetch_queue_i]} :
                                    {reg_queue_i, rec_wr_ptr_q[reg_queue_i] - 1'b1};
    rec_we = db_accept;
    rec_wr_addr = {db_queue_i, (db_full ? db_newest_ptr : db_wr_ptr)};
    rec_wr_word.tail = db_new_tail;
    rec_wr_word.stamp = db_full ? rec_rd_word.stamp : db_stamp_i;
    rec_tail_o = rec_rd_word.tail;
    rec_stamp_o = rec_rd_word.stamp;
  end

  amp_ram_2p #(
      .Words(RecWords),
      .DataW($bits(rec_word_t))
  ) u_rec_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rec_rd_en),
      .rd_addr_i(rec_rd_addr),
      .rd_data_o(rec_rd_word),
      .wr_en_i  (rec_we),
      .wr_addr_i(rec_wr_addr),
      .wr_data_i(rec_wr_word)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (fetch_gnt) begin
      rec_valid_q <= (rec_cnt_q[fetch_queue_i] != '0);
    end
  end

  assign rec_valid_o = rec_valid_q;

  // Record FIFO pointers per queue (flops: the fetch indexes the record RAM with them in the
  // cycle of its grant). An abort empties the FIFO.
  always_comb begin
    rec_wr_ptr_d = rec_wr_ptr_q;
    rec_rd_ptr_d = rec_rd_ptr_q;
    rec_cnt_d    = rec_cnt_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic push;
      logic pop;
      push = db_accept && !db_full && (db_queue_i == QIdxW'(q));
      pop  = pop_valid_i && (pop_queue_i == QIdxW'(q)) && !q_abort_busy_i[q];
      if (push) rec_wr_ptr_d[q] = rec_wr_ptr_q[q] + 1'b1;
      if (pop) rec_rd_ptr_d[q] = rec_rd_ptr_q[q] + 1'b1;
      if (push && !pop) rec_cnt_d[q] = rec_cnt_q[q] + 1'b1;
      if (pop && !push) rec_cnt_d[q] = rec_cnt_q[q] - 1'b1;
      if (abort_start_valid_i && (abort_start_queue_i == QIdxW'(q))) begin
        rec_rd_ptr_d[q] = rec_wr_ptr_q[q];
        rec_cnt_d[q]    = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_wr_ptr_q <= '0;
      rec_rd_ptr_q <= '0;
      rec_cnt_q    <= '0;
    end else begin
      rec_wr_ptr_q <= rec_wr_ptr_d;
      rec_rd_ptr_q <= rec_rd_ptr_d;
      rec_cnt_q    <= rec_cnt_d;
    end
  end

endmodule
