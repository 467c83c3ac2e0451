// amp_qm_ring: ring indices and doorbell records of the queue manager.
// Function: holds each queue's head (next descriptor to fetch) and tail, checks doorbells
//   against the ring size and the head, and keeps a FIFO of RecDepth doorbell records {tail,
//   cycle stamp} per queue in two RAMs, so that each fetch knows the doorbell stamp of the
//   descriptors it reads. A doorbell arriving with the FIFO full extends the newest record's
//   tail and keeps its stamp. The fetch moves the head on issue, sets it back after an error
//   and pops a record when a fetch ends at the record's tail; an abort sets head = tail and
//   empties the record FIFO.
// Latency: doorbell event in cycle n, checked in n+1 and n+2, tail and record written at the
//   end of n+2. Record read: data in the cycle after rec_rd_en_i.
// Handshakes: none; the register block sends at most one doorbell per three cycles.
module amp_qm_ring #(
    parameter int unsigned NumQueues = 64
) (
    // Clock and synchronous active-low reset
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Doorbell: queue, written QTAIL value and its cycle stamp
    input  logic                                                     db_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]       db_queue_i,
    input  logic [                                       31:0]       db_value_i,
    input  logic [                                       31:0]       db_stamp_i,
    output logic                                                     db_ovf_valid_o,
    output logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]       db_ovf_queue_o,
    // Queue configuration
    input  logic [                              NumQueues-1:0][ 3:0] q_size_i,
    input  logic [                              NumQueues-1:0]       q_abort_busy_i,
    // Abort start
    input  logic                                                     abort_start_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]       abort_start_queue_i,
    // Oldest doorbell record of a queue (fetch issue stage F0), data in F1
    input  logic                                                     rec_rd_en_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]       rec_rd_queue_i,
    output logic                                                     rec_valid_o,
    output logic [                                       14:0]       rec_tail_o,
    output logic [                                       31:0]       rec_stamp_o,
    // Head updates from the fetch: advance on issue, set back after an error, record pop
    input  logic                                                     adv_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]       adv_queue_i,
    input  logic [                                       14:0]       adv_head_i,
    input  logic                                                     rew_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]       rew_queue_i,
    input  logic [                                       14:0]       rew_head_i,
    input  logic                                                     pop_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0]       pop_queue_i,
    // Ring indices
    output logic [                              NumQueues-1:0][14:0] head_o,
    output logic [                              NumQueues-1:0][14:0] tail_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned RecPtrW = $clog2(RecDepth);
  localparam int unsigned RecCntW = $clog2(RecDepth + 1);
  localparam int unsigned IdxW = 15;
  localparam int unsigned RecWords = NumQueues * RecDepth;

  if (NumQueues < 1 || NumQueues > 64) begin : gen_check_queues
    $fatal(1, "amp_qm_ring: NumQueues must be 1 to 64");
  end

  // Ring mask of a RING_SIZE value: 2**size - 1.
  function automatic logic [IdxW-1:0] ring_mask(input logic [3:0] size);
    return IdxW'((16'd1 << size) - 16'd1);
  endfunction

  logic [NumQueues-1:0][   IdxW-1:0] head_q;
  logic [NumQueues-1:0][   IdxW-1:0] head_d;
  logic [NumQueues-1:0][   IdxW-1:0] tail_q;
  logic [NumQueues-1:0][   IdxW-1:0] tail_d;
  logic [NumQueues-1:0][RecPtrW-1:0] rec_wr_ptr_q;
  logic [NumQueues-1:0][RecPtrW-1:0] rec_wr_ptr_d;
  logic [NumQueues-1:0][RecPtrW-1:0] rec_rd_ptr_q;
  logic [NumQueues-1:0][RecPtrW-1:0] rec_rd_ptr_d;
  logic [NumQueues-1:0][RecCntW-1:0] rec_cnt_q;
  logic [NumQueues-1:0][RecCntW-1:0] rec_cnt_d;

  // -----------------------------------------------------------------------------------------
  // Doorbell check: R1 registers the operands, R2 the distances, R3 decides and writes
  // -----------------------------------------------------------------------------------------
  logic                              r1_valid_q;
  logic [    QIdxW-1:0]              r1_queue_q;
  logic [         31:0]              r1_value_q;
  logic [         31:0]              r1_stamp_q;
  logic [     IdxW-1:0]              r1_head_q;
  logic [     IdxW-1:0]              r1_tail_q;
  logic [     IdxW-1:0]              r1_mask_q;
  logic                              r2_valid_q;
  logic [    QIdxW-1:0]              r2_queue_q;
  logic [     IdxW-1:0]              r2_new_tail_q;
  logic [         31:0]              r2_stamp_q;
  logic                              r2_out_of_ring_q;
  logic                              r2_same_q;
  logic [     IdxW-1:0]              r2_new_dist_q;
  logic [     IdxW-1:0]              r2_old_dist_q;
  logic                              r1_out_of_ring;
  logic [     IdxW-1:0]              r1_new_dist;
  logic [     IdxW-1:0]              r1_old_dist;
  logic                              r2_ovf;
  logic                              r2_accept;
  logic                              r2_full;
  logic [  RecPtrW-1:0]              r2_wr_ptr;
  logic [  RecPtrW-1:0]              r2_newest_ptr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= db_valid_i;
      r2_valid_q <= r1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (db_valid_i) begin
      r1_queue_q <= db_queue_i;
      r1_value_q <= db_value_i;
      r1_stamp_q <= db_stamp_i;
      r1_head_q  <= head_q[db_queue_i];
      r1_tail_q  <= tail_q[db_queue_i];
      r1_mask_q  <= ring_mask(q_size_i[db_queue_i]);
    end
  end

  // The new tail may not have bits above the ring size, nor pass the head: its distance from
  // the head must not be below the old tail's.
  always_comb begin
    r1_out_of_ring = (r1_value_q[31:IdxW] != '0) || ((r1_value_q[IdxW-1:0] & ~r1_mask_q) != '0);
    r1_new_dist    = (r1_value_q[IdxW-1:0] - r1_head_q) & r1_mask_q;
    r1_old_dist    = (r1_tail_q - r1_head_q) & r1_mask_q;
  end

  always_ff @(posedge clk_i) begin
    if (r1_valid_q) begin
      r2_queue_q       <= r1_queue_q;
      r2_new_tail_q    <= r1_value_q[IdxW-1:0];
      r2_stamp_q       <= r1_stamp_q;
      r2_out_of_ring_q <= r1_out_of_ring;
      r2_same_q        <= (r1_value_q[IdxW-1:0] == r1_tail_q);
      r2_new_dist_q    <= r1_new_dist;
      r2_old_dist_q    <= r1_old_dist;
    end
  end

  always_comb begin
    r2_ovf         = r2_valid_q && (r2_out_of_ring_q || (r2_new_dist_q < r2_old_dist_q));
    r2_accept      = r2_valid_q && !r2_ovf && !r2_same_q && !q_abort_busy_i[r2_queue_q];
    r2_full        = (rec_cnt_q[r2_queue_q] == RecCntW'(RecDepth));
    r2_wr_ptr      = rec_wr_ptr_q[r2_queue_q];
    r2_newest_ptr  = r2_wr_ptr - 1'b1;
    db_ovf_valid_o = r2_ovf;
    db_ovf_queue_o = r2_queue_q;
  end

  // -----------------------------------------------------------------------------------------
  // Record RAMs: tail and stamp, word {queue, pointer}
  // -----------------------------------------------------------------------------------------
  logic                        rec_tail_we;
  logic                        rec_stamp_we;
  logic [$clog2(RecWords)-1:0] rec_wr_addr;
  logic [$clog2(RecWords)-1:0] rec_rd_addr;
  logic                        rec_valid_q;

  always_comb begin
    rec_tail_we  = r2_accept;
    rec_stamp_we = r2_accept && !r2_full;
    rec_wr_addr  = {r2_queue_q, (r2_full ? r2_newest_ptr : r2_wr_ptr)};
    rec_rd_addr  = {rec_rd_queue_i, rec_rd_ptr_q[rec_rd_queue_i]};
  end

  amp_ram_2p #(
      .Words(RecWords),
      .DataW(IdxW)
  ) u_rec_tail_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rec_rd_en_i),
      .rd_addr_i(rec_rd_addr),
      .rd_data_o(rec_tail_o),
      .wr_en_i  (rec_tail_we),
      .wr_addr_i(rec_wr_addr),
      .wr_data_i(r2_new_tail_q)
  );

  amp_ram_2p #(
      .Words(RecWords),
      .DataW(32)
  ) u_rec_stamp_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rec_rd_en_i),
      .rd_addr_i(rec_rd_addr),
      .rd_data_o(rec_stamp_o),
      .wr_en_i  (rec_stamp_we),
      .wr_addr_i(rec_wr_addr),
      .wr_data_i(r2_stamp_q)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (rec_rd_en_i) begin
      rec_valid_q <= (rec_cnt_q[rec_rd_queue_i] != '0);
    end
  end

  assign rec_valid_o = rec_valid_q;

  // -----------------------------------------------------------------------------------------
  // Per-queue state. An abort wins over the fetch's head updates; those are ignored while the
  // queue aborts, so an issue or error already in flight cannot undo head = tail.
  // -----------------------------------------------------------------------------------------
  always_comb begin
    head_d       = head_q;
    tail_d       = tail_q;
    rec_wr_ptr_d = rec_wr_ptr_q;
    rec_rd_ptr_d = rec_rd_ptr_q;
    rec_cnt_d    = rec_cnt_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic push;
      logic pop;
      push = r2_accept && !r2_full && (r2_queue_q == QIdxW'(q));
      pop  = pop_valid_i && (pop_queue_i == QIdxW'(q)) && !q_abort_busy_i[q];
      if (r2_accept && (r2_queue_q == QIdxW'(q))) tail_d[q] = r2_new_tail_q;
      if (push) rec_wr_ptr_d[q] = rec_wr_ptr_q[q] + 1'b1;
      if (pop) rec_rd_ptr_d[q] = rec_rd_ptr_q[q] + 1'b1;
      if (push && !pop) rec_cnt_d[q] = rec_cnt_q[q] + 1'b1;
      if (pop && !push) rec_cnt_d[q] = rec_cnt_q[q] - 1'b1;
      if (adv_valid_i && (adv_queue_i == QIdxW'(q)) && !q_abort_busy_i[q]) begin
        head_d[q] = adv_head_i;
      end
      if (rew_valid_i && (rew_queue_i == QIdxW'(q)) && !q_abort_busy_i[q]) begin
        head_d[q] = rew_head_i;
      end
      if (abort_start_valid_i && (abort_start_queue_i == QIdxW'(q))) begin
        head_d[q]       = tail_q[q];
        rec_rd_ptr_d[q] = rec_wr_ptr_q[q];
        rec_cnt_d[q]    = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      rec_wr_ptr_q <= '0;
      rec_rd_ptr_q <= '0;
      rec_cnt_q    <= '0;
    end else begin
      head_q       <= head_d;
      tail_q       <= tail_d;
      rec_wr_ptr_q <= rec_wr_ptr_d;
      rec_rd_ptr_q <= rec_rd_ptr_d;
      rec_cnt_q    <= rec_cnt_d;
    end
  end

  assign head_o = head_q;
  assign tail_o = tail_q;

endmodule
