// amp_qm_cmpl: completion records and MSI writes of the queue manager.
// Function: picks a completable cache slot (valid, done, head of its queue's list) with a
//   round-robin arbiter and pops it, builds its completion record (engine result or local
//   result) and writes it through cmpl_wr: one command of 32 bytes and its data beats, with
//   end_stamp the cycle of the command handshake. Each command's done report (in command
//   order) is matched in the done FIFO: a record written without error counts in QDONE_COUNT
//   and, when the descriptor asked for it and the queue's MSI is enabled, queues the MSI (4
//   bytes of MSI_DATA to MSI_ADDR), which has priority at the output; a record write error
//   sets the queue's fault, an MSI write error pulses the error interrupt (the queue goes on).
//   The error interrupt of a record with status error pulses at that record's done report
//   (its last write response, OKAY), never earlier.
// Latency: pop (C0) to cmd_valid: 3 cycles; record done to MSI cmd_valid: 3 cycles; record
//   done to irq_job_err_o: 0 cycles (same cycle as the done handshake).
// Handshakes: cmpl_wr cmd then data, AXI-style; at most DoneDepth commands wait for their done
//   report. done_ready is low only while the MSI FIFO is full and in the cycle of an MSI word
//   read (M0), which shares its RAM port with the QDONE_COUNT increment of a done.
module amp_qm_cmpl #(
    parameter int unsigned NumQueues = 64,
    parameter int unsigned DataW     = 256
) (
    // Clock and synchronous active-low reset
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    // Cycle stamp (cycle counter bits 31..0)
    input  logic                     [                                       31:0] stamp_i,
    // Cache: completable slots, pop, popped slot's contents in the next cycle
    input  logic                     [          amp_cfg_pkg::DescCacheEntries-1:0] cand_i,
    output logic                                                                   pop_valid_o,
    output logic                     [                    amp_pkg::CacheSlotW-1:0] pop_slot_o,
    input  logic                     [                                       47:5] pop_cmpl_addr_i,
    input  logic                     [                                       31:0] pop_job_id_i,
    input  logic                                                                   pop_irq_i,
    input  logic                     [                                       31:0] pop_stamp_i,
    input  amp_pkg::amp_job_result_t                                               pop_result_i,
    input  logic                                                                   pop_local_i,
    input  logic                                                                   pop_nop_i,
    input  amp_pkg::amp_err_e                                                      pop_local_err_i,
    input  logic                     [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] pop_queue_i,
    // Queue MSI enables and the MSI RAM read port (data in the next cycle)
    input  logic                     [                              NumQueues-1:0] q_msi_en_i,
    output logic                                                                   msi_rd_en_o,
    output logic                     [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] msi_rd_queue_o,
    input  logic                     [                                       45:0] msi_addr_i,
    input  logic                     [                                       31:0] msi_data_i,
    // Record written, write fault, queue has completion writes in flight
    output logic                                                                   cnt_inc_valid_o,
    output logic                     [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] cnt_inc_queue_o,
    output logic                                                                   fault_valid_o,
    output logic                     [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] fault_queue_o,
    output logic                     [                              NumQueues-1:0] cmpl_busy_o,
    // A nop's record done report (with or without error): lowers its fence depths; a failed
    // write also faults the queue, whose fault flag then holds the slots behind (cache)
    output logic                                                                   nop_done_valid_o,
    output logic                     [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] nop_done_queue_o,
    // Write requester
           amp_wr_if.requester                                                     cmpl_wr,
    // A record with status error was issued (one-cycle pulse), and its queue
    output logic                                                                   irq_job_err_o,
    output logic                     [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] irq_queue_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned Slots = amp_cfg_pkg::DescCacheEntries;
  localparam int unsigned DoneDepth = 8;
  localparam int unsigned PendW = 5;
  localparam int unsigned RecBeats = amp_pkg::CmplW / DataW;
  localparam int unsigned BeatW = (RecBeats > 1) ? $clog2(RecBeats) : 1;
  localparam int unsigned BytesW = $clog2(DataW / 8 + 1);
  localparam int unsigned MsiBytes = 4;

  if (DataW != 128 && DataW != 256) begin : gen_check_dataw
    $fatal(1, "amp_qm_cmpl: DataW must be 128 or 256");
  end

  typedef enum logic [1:0] {
    OutIdle,
    OutCmd,
    OutData
  } qm_out_e;

  // Done FIFO entry: one command waiting for its done report.
  typedef struct packed {
    logic             is_msi;
    logic             msi_need;
    logic             job_err;
    logic             is_nop;
    logic [QIdxW-1:0] qnum;
  } pend_ent_t;

  // -----------------------------------------------------------------------------------------
  // C0: pick and pop; C1: build the record into the record register
  // -----------------------------------------------------------------------------------------
  logic               [              Slots-1:0] c0_grant;
  logic               [amp_pkg::CacheSlotW-1:0] c0_idx;
  logic                                         c0_any;
  logic                                         c0_go;
  logic                                         c1_valid_q;
  logic                                         c1_adv;
  logic                                         rec_valid_q;
  amp_pkg::amp_cmpl_t                           rec_q;
  amp_pkg::amp_cmpl_t                           rec_d;
  logic               [                   47:5] rec_addr_q;
  logic                                         rec_msi_need_q;
  logic                                         rec_nop_q;
  logic               [              QIdxW-1:0] rec_queue_q;
  logic                                         rec_take;

  always_comb begin
    c0_go       = c0_any && !c1_valid_q;
    pop_valid_o = c0_go;
    pop_slot_o  = c0_idx;
    c1_adv      = c1_valid_q && !rec_valid_q;
  end

  amp_arb_rr #(
      .N(Slots)
  ) u_cmpl_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (cand_i),
      .grant_o      (c0_grant),
      .grant_idx_o  (c0_idx),
      .grant_valid_o(c0_any),
      .accept_i     (c0_go)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else if (c0_go || c1_adv) begin
      c1_valid_q <= c0_go;
    end
  end

  // Record fields: the engine's result, or zero counts with the local code.
  always_comb begin
    amp_pkg::amp_err_e code;
    code                 = pop_local_i ? pop_local_err_i : pop_result_i.err_code;
    rec_d                = '0;
    rec_d.status         = (code == amp_pkg::ErrNone) ? amp_pkg::CmplOk : amp_pkg::CmplError;
    rec_d.err_code       = code;
    rec_d.queue          = 8'(pop_queue_i);
    rec_d.flags          = 8'h80;
    rec_d.job_id         = pop_job_id_i;
    rec_d.consumed       = pop_local_i ? '0 : pop_result_i.consumed;
    rec_d.produced       = pop_local_i ? '0 : pop_result_i.produced;
    rec_d.checksum       = pop_local_i ? '0 : pop_result_i.checksum;
    rec_d.err_bit_offset = pop_local_i ? '0 : pop_result_i.err_bit_offset;
    rec_d.start_stamp    = pop_stamp_i;
    rec_d.end_stamp      = '0;
  end

  // -----------------------------------------------------------------------------------------
  // MSI: M0 reads the MSI word (amp_qm_msi), M1 registers the write
  // -----------------------------------------------------------------------------------------
  logic [$clog2(DoneDepth+1)-1:0] unused_msi_level;
  logic                           msi_fifo_wr_valid;
  logic                           msi_fifo_wr_ready;
  logic [              QIdxW-1:0] msi_fifo_wr_queue;
  logic                           msi_fifo_rd_valid;
  logic [              QIdxW-1:0] msi_fifo_rd_queue;
  logic                           m0_go;
  logic                           m1_valid_q;
  logic [              QIdxW-1:0] m1_queue_q;
  logic                           msi_valid_q;
  logic [                   45:0] msi_addr_q;
  logic [                   31:0] msi_data_q;
  logic [              QIdxW-1:0] msi_queue_q;
  logic                           msi_take;

  amp_fifo_sync #(
      .Width(QIdxW),
      .Depth(DoneDepth)
  ) u_msi_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(msi_fifo_wr_valid),
      .wr_ready_o(msi_fifo_wr_ready),
      .wr_data_i (msi_fifo_wr_queue),
      .rd_valid_o(msi_fifo_rd_valid),
      .rd_ready_i(m0_go),
      .rd_data_o (msi_fifo_rd_queue),
      .level_o   (unused_msi_level)
  );

  // M1 always moves into the MSI register: M0 starts only when both are empty. The MSI word
  // RAM port is shared with the QDONE_COUNT increment of a record done: done_ready is low in
  // the cycle of an M0 read (once per MSI), so the two never meet.
  always_comb begin
    m0_go          = msi_fifo_rd_valid && !m1_valid_q && !msi_valid_q;
    msi_rd_en_o    = m0_go;
    msi_rd_queue_o = msi_fifo_rd_queue;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= m0_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m0_go) m1_queue_q <= msi_fifo_rd_queue;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      msi_valid_q <= 1'b0;
    end else if (m1_valid_q || msi_take) begin
      msi_valid_q <= m1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m1_valid_q) begin
      msi_addr_q  <= msi_addr_i;
      msi_data_q  <= msi_data_i;
      msi_queue_q <= m1_queue_q;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Record register and output stage (command, then data beats)
  // -----------------------------------------------------------------------------------------
  qm_out_e                             out_state_q;
  qm_out_e                             out_state_d;
  logic                                out_is_msi_q;
  logic                                out_msi_need_q;
  logic                                out_job_err_q;
  logic                                out_nop_q;
  logic      [              QIdxW-1:0] out_queue_q;
  logic      [                   47:0] out_addr_q;
  logic      [              BeatW-1:0] out_beat_q;
  logic      [              BeatW-1:0] out_beat_d;
  logic                                out_load;
  logic                                cmd_fire;
  logic                                dat_fire;
  logic                                dat_last;
  logic                                pend_wr_ready;
  logic                                pend_rd_valid;
  pend_ent_t                           pend_wr_ent;
  pend_ent_t                           pend_rd_ent;
  logic                                done_fire;
  logic      [$clog2(DoneDepth+1)-1:0] unused_pend_level;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (c1_adv || rec_take) begin
      rec_valid_q <= c1_adv;
    end
  end

  // The record register also holds the record while it is sent; end_stamp is written at the
  // command handshake.
  always_ff @(posedge clk_i) begin
    if (c1_adv) begin
      rec_q          <= rec_d;
      rec_addr_q     <= pop_cmpl_addr_i;
      rec_msi_need_q <= pop_irq_i && q_msi_en_i[pop_queue_i];
      rec_queue_q    <= pop_queue_i;
      rec_nop_q      <= pop_nop_i;
    end else if (cmd_fire && !out_is_msi_q) begin
      rec_q.end_stamp <= stamp_i;
    end
  end

  // The output loads in idle when a done FIFO entry is free; the MSI goes first. The MSI and
  // record registers hold their write until its last data beat is taken.
  always_comb begin
    out_load = (out_state_q == OutIdle) && pend_wr_ready && (msi_valid_q || rec_valid_q);
    cmd_fire = (out_state_q == OutCmd) && cmpl_wr.cmd_ready;
    dat_last = out_is_msi_q || (out_beat_q == BeatW'(RecBeats - 1));
    dat_fire = (out_state_q == OutData) && cmpl_wr.dat_ready;
    rec_take = dat_fire && dat_last && !out_is_msi_q;
    msi_take = dat_fire && dat_last && out_is_msi_q;
  end

  // Output sequence per write.
  always_comb begin
    out_state_d = out_state_q;
    out_beat_d  = out_beat_q;
    unique case (out_state_q)
      // Waiting for an MSI or a record.
      OutIdle: begin
        out_beat_d = '0;
        if (out_load) out_state_d = OutCmd;
      end
      // Command offered.
      OutCmd: begin
        if (cmd_fire) out_state_d = OutData;
      end
      // Data beats; the last ends the write.
      OutData: begin
        if (dat_fire) begin
          out_beat_d = out_beat_q + 1'b1;
          if (dat_last) out_state_d = OutIdle;
        end
      end
      default: out_state_d = OutIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_state_q <= OutIdle;
      out_beat_q  <= '0;
    end else begin
      out_state_q <= out_state_d;
      out_beat_q  <= out_beat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_is_msi_q   <= msi_valid_q;
      out_msi_need_q <= msi_valid_q ? 1'b0 : rec_msi_need_q;
      out_job_err_q  <= !msi_valid_q && (rec_q.status == amp_pkg::CmplError);
      out_nop_q      <= !msi_valid_q && rec_nop_q;
      out_queue_q    <= msi_valid_q ? msi_queue_q : rec_queue_q;
      out_addr_q     <= msi_valid_q ? {msi_addr_q, 2'd0} : {rec_addr_q, 5'd0};
    end
  end

  always_comb begin
    cmpl_wr.cmd_valid = (out_state_q == OutCmd);
    cmpl_wr.cmd_addr  = out_addr_q;
    cmpl_wr.cmd_cap   = out_is_msi_q ? 32'(MsiBytes) : 32'(amp_pkg::CmplBytes);
    cmpl_wr.dat_valid = (out_state_q == OutData);
    cmpl_wr.dat_last  = dat_last;
    if (out_is_msi_q) begin
      cmpl_wr.dat_data  = DataW'(msi_data_q);
      cmpl_wr.dat_bytes = BytesW'(MsiBytes);
    end else begin
      cmpl_wr.dat_data  = rec_q[out_beat_q*DataW+:DataW];
      cmpl_wr.dat_bytes = BytesW'(DataW / 8);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Done FIFO: commands in flight, matched with the done reports in command order
  // -----------------------------------------------------------------------------------------
  always_comb begin
    pend_wr_ent.is_msi   = out_is_msi_q;
    pend_wr_ent.msi_need = out_msi_need_q;
    pend_wr_ent.job_err  = out_job_err_q;
    pend_wr_ent.is_nop   = out_nop_q;
    pend_wr_ent.qnum     = out_queue_q;
  end

  amp_fifo_sync #(
      .Width($bits(pend_ent_t)),
      .Depth(DoneDepth)
  ) u_pend_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(cmd_fire),
      .wr_ready_o(pend_wr_ready),
      .wr_data_i (pend_wr_ent),
      .rd_valid_o(pend_rd_valid),
      .rd_ready_i(done_fire),
      .rd_data_o (pend_rd_ent),
      .level_o   (unused_pend_level)
  );

  always_comb begin
    logic ok;
    cmpl_wr.done_ready = msi_fifo_wr_ready && !m0_go;
    done_fire          = cmpl_wr.done_valid && cmpl_wr.done_ready;
    ok                 = (cmpl_wr.done_err == amp_pkg::ErrNone);
    msi_fifo_wr_valid  = done_fire && !pend_rd_ent.is_msi && pend_rd_ent.msi_need && ok;
    msi_fifo_wr_queue  = pend_rd_ent.qnum;
    cnt_inc_valid_o    = done_fire && !pend_rd_ent.is_msi && ok;
    cnt_inc_queue_o    = pend_rd_ent.qnum;
    // A failed record write faults the queue. A failed MSI write does not: its record is
    // already in memory, so the queue goes on and the loss is reported on irq_job_err_o.
    fault_valid_o      = done_fire && !pend_rd_ent.is_msi && !ok;
    fault_queue_o      = pend_rd_ent.qnum;
    nop_done_valid_o   = done_fire && !pend_rd_ent.is_msi && pend_rd_ent.is_nop;
    nop_done_queue_o   = pend_rd_ent.qnum;
    // The error interrupt waits for the record's write response: software that takes it finds
    // the record in memory. A record whose write fails raises the queue fault instead.
    irq_job_err_o      = done_fire && (pend_rd_ent.is_msi ? !ok : (pend_rd_ent.job_err && ok));
    irq_queue_o        = pend_rd_ent.qnum;
  end

  // -----------------------------------------------------------------------------------------
  // Completion writes in flight per queue: from the pop to the last done (record or MSI)
  // -----------------------------------------------------------------------------------------
  logic [NumQueues-1:0][PendW-1:0] pend_cnt_q;
  logic [NumQueues-1:0][PendW-1:0] pend_cnt_d;
  logic                            pend_dec;
  logic [    QIdxW-1:0]            pop_queue_now;

  // The queue of the slot popped in C0 is known in C1; the count rises when C1 moves on.
  always_comb begin
    pend_dec      = done_fire && !msi_fifo_wr_valid;
    pop_queue_now = pop_queue_i;
    pend_cnt_d    = pend_cnt_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic inc;
      logic dec;
      inc = c1_adv && (pop_queue_now == QIdxW'(q));
      dec = pend_dec && (pend_rd_ent.qnum == QIdxW'(q));
      if (inc && !dec) pend_cnt_d[q] = pend_cnt_q[q] + 1'b1;
      if (dec && !inc) pend_cnt_d[q] = pend_cnt_q[q] - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_cnt_q <= '0;
    end else begin
      pend_cnt_q <= pend_cnt_d;
    end
  end

  // A popped slot is counted from C1 on; in C1 its queue is busy through c1_valid_q.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      cmpl_busy_o[q] = (pend_cnt_q[q] != '0) || (c1_valid_q && (pop_queue_now == QIdxW'(q)));
    end
  end

  logic unused_sigs;
  assign unused_sigs = ^{c0_grant, pend_rd_valid, cmpl_wr.done_bytes, unused_msi_level,
                         unused_pend_level};

endmodule
