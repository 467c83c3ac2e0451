// amp_rdma_split: request queue and burst splitter of one read-DMA requester.
// Function: queues byte ranges (request FIFO of 1), computes each range's length record
//   (offset, tail bytes, spill) and last beat address, and offers the range's INCR bursts one a
//   cycle: each burst is the part of the range inside one 8-beat aligned block, so no burst
//   crosses 4 KiB. A range's record enters the range FIFO when the range loads, before its
//   first burst. cancel_i (registered here) stops the current range when its sequence number
//   matches.
// Latency: request to first burst offer 3 cycles (FIFO, length register, splitter load). The
//   next range loads in the cycle the last burst of the current one is granted.
// Handshakes: req_* AXI-style, req_ready_o from registers only (request FIFO empty, flush_i):
//   one range taken every other cycle at most;
//   bst_valid_o is held until bst_grant_i (the burst then advances; the grant is the last
//   select of the splitter's registers); rng_* AXI-style. flush_i (a registered abort state)
//   empties every stage: the request FIFO one entry a cycle.
module amp_rdma_split #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataBytes = amp_cfg_pkg::axi_data_w(Config) / 8,
    localparam int unsigned OffW = $clog2(DataBytes),
    localparam int unsigned TailW = OffW + 1,
    localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned LenW = 32,
    localparam int unsigned BeatAddrW = AddrW - OffW,
    localparam int unsigned BurstLenW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats),
    localparam int unsigned SeqW = 4
) (
    // Clock and synchronous active-low reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Abort in progress: drop everything queued
    input  logic                 flush_i,
    // Requester's range requests
    input  logic                 req_valid_i,
    output logic                 req_ready_o,
    input  logic [    AddrW-1:0] req_addr_i,
    input  logic [     LenW-1:0] req_len_i,
    // Burst offered to the AR arbiter
    output logic                 bst_valid_o,
    input  logic                 bst_grant_i,
    output logic [BeatAddrW-1:0] bst_addr_o,
    output logic [BurstLenW-1:0] bst_nbm1_o,
    output logic                 bst_last_o,
    output logic [     SeqW-1:0] bst_seq_o,
    // Stop issuing the range with this sequence number (read error at the order head)
    input  logic                 cancel_i,
    input  logic [     SeqW-1:0] cancel_seq_i,
    // Range records, in request order, to the order logic
    output logic                 rng_valid_o,
    input  logic                 rng_ready_i,
    output logic [     OffW-1:0] rng_off_o,
    output logic [    TailW-1:0] rng_tail_o,
    output logic                 rng_spill_o,
    // Nothing queued, loaded or recorded
    output logic                 empty_o
);

  localparam int unsigned ReqFifoDepth = 1;
  localparam int unsigned RangeDepth = 8;
  localparam int unsigned ReqW = AddrW + LenW;
  localparam int unsigned RngW = OffW + TailW + 1;
  localparam int unsigned BlkW = BeatAddrW - BurstLenW;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_rdma_split: unknown Config");
  end
  if ((1 << SeqW) < 2 * RangeDepth) begin : gen_check_seq
    $fatal(1, "amp_rdma_split: sequence numbers must outnumber the open ranges");
  end

  logic                              rq_wr_valid;
  logic                              unused_rq_wr_ready;
  logic [$clog2(ReqFifoDepth+1)-1:0] rq_level;
  logic                              rq_rd_valid;
  logic                              rq_rd_ready;
  logic [                  ReqW-1:0] rq_rd_data;
  logic [                 AddrW-1:0] rq_addr;
  logic [                  LenW-1:0] rq_len;

  // Length register (stage L)
  logic                              l_valid_q;
  logic                              l_valid_d;
  logic                              l_load;
  logic [                 AddrW-1:0] l_addr_q;
  logic [                  LenW-1:0] l_len_m1_q;

  // Splitter (stage S)
  logic                              act_q;
  logic                              act_d;
  logic [             BeatAddrW-1:0] cur_q;
  logic [             BeatAddrW-1:0] cur_d;
  logic                              cur_en;
  logic [             BeatAddrW-1:0] last_q;
  logic [                  SeqW-1:0] seq_cur_q;
  logic [                  SeqW-1:0] seq_next_q;
  logic                              same_blk;
  logic                              cancel_q;
  logic [                  SeqW-1:0] cancel_seq_q;
  logic                              cancel_hit;
  logic                              load_ok;
  logic                              s_load_idle;
  logic                              s_load_gnt;
  logic                              s_load;
  logic [             BeatAddrW-1:0] cur_idle_d;
  logic [             BeatAddrW-1:0] cur_gnt_d;
  logic [                 AddrW-1:0] end_addr;
  logic                              unused_end_off;
  logic [                  OffW-1:0] l_off;
  logic [                 TailW-1:0] l_tail;
  logic                              l_spill;
  logic [                    OffW:0] off_sum;
  logic [                  BlkW-1:0] cur_blk_inc;

  logic                              unused_rf_wr_ready;
  logic                              rf_room;
  logic                              rf_rd_ready;
  logic [                  RngW-1:0] rf_wr_data;
  logic [                  RngW-1:0] rf_rd_data;
  logic [  $clog2(RangeDepth+1)-1:0] rf_level;

  // Request FIFO: closed while an abort drains; emptied one entry a cycle meanwhile. Ready
  // comes from the FIFO's level and the registered flush only, never from this cycle's read
  // (which depends on the AR grant): no input-to-output path through the unit.
  always_comb begin
    req_ready_o = (rq_level != ($clog2(ReqFifoDepth + 1))'(ReqFifoDepth)) && !flush_i;
    rq_wr_valid = req_valid_i && req_ready_o;
    rq_addr     = rq_rd_data[ReqW-1:LenW];
    rq_len      = rq_rd_data[LenW-1:0];
  end

  amp_fifo_sync #(
      .Width(ReqW),
      .Depth(ReqFifoDepth)
  ) u_req_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(rq_wr_valid),
      .wr_ready_o(unused_rq_wr_ready),
      .wr_data_i ({req_addr_i, req_len_i}),
      .rd_valid_o(rq_rd_valid),
      .rd_ready_i(rq_rd_ready),
      .rd_data_o (rq_rd_data),
      .level_o   (rq_level)
  );

  // Stage L takes the FIFO head when it is empty or hands its range to the splitter now.
  always_comb begin
    l_load      = rq_rd_valid && !flush_i && (!l_valid_q || s_load);
    rq_rd_ready = flush_i || !l_valid_q || s_load;
    l_valid_d   = l_valid_q;
    if (flush_i) begin
      l_valid_d = 1'b0;
    end else if (l_load) begin
      l_valid_d = 1'b1;
    end else if (s_load) begin
      l_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      l_valid_q <= 1'b0;
    end else begin
      l_valid_q <= l_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l_load) l_addr_q <= rq_addr;
  end

  always_ff @(posedge clk_i) begin
    if (l_load) l_len_m1_q <= rq_len - LenW'(1);
  end

  // Range record and last byte address of the range in stage L. The spill flag is the carry of
  // offset + (len - 1) mod DB: the last output beat then needs one more input beat.
  always_comb begin
    l_off    = l_addr_q[OffW-1:0];
    l_tail   = TailW'(l_len_m1_q[OffW-1:0]) + TailW'(1);
    off_sum  = (OffW + 1)'(l_off) + (OffW + 1)'(l_len_m1_q[OffW-1:0]);
    l_spill  = off_sum[OffW];
    end_addr = l_addr_q + AddrW'(l_len_m1_q);
    unused_end_off = ^end_addr[OffW-1:0];
  end

  // Current burst: the rest of the block, or up to the last beat when the block is the last.
  always_comb begin
    same_blk = (cur_q[BeatAddrW-1:BurstLenW] == last_q[BeatAddrW-1:BurstLenW]);
    if (same_blk) begin
      bst_nbm1_o = last_q[BurstLenW-1:0] - cur_q[BurstLenW-1:0];
    end else begin
      bst_nbm1_o = ~cur_q[BurstLenW-1:0];
    end
    bst_valid_o = act_q && !flush_i;
    bst_addr_o  = cur_q;
    bst_last_o  = same_blk;
    bst_seq_o   = seq_cur_q;
    cur_blk_inc = cur_q[BeatAddrW-1:BurstLenW] + BlkW'(1);
  end

  // Cancel from the order logic, registered: one more burst of the errored range may be
  // granted meanwhile; the order logic drops it (same sequence number).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= cancel_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cancel_i) cancel_seq_q <= cancel_seq_i;
  end

  // The splitter loads a range when idle, when its last burst is granted, or when cancelled.
  // Both cases are computed from registers; the AR grant, which comes late through the ID rule
  // and the arbiter, only selects between them.
  always_comb begin
    cancel_hit  = act_q && cancel_q && (cancel_seq_q == seq_cur_q);
    load_ok     = l_valid_q && !flush_i && rf_room;
    s_load_idle = load_ok && (!act_q || cancel_hit);
    s_load_gnt  = load_ok && (same_blk || cancel_hit);
    s_load      = bst_grant_i ? s_load_gnt : s_load_idle;
  end

  always_comb begin
    act_d = act_q;
    if (flush_i) begin
      act_d = 1'b0;
    end else if (s_load) begin
      act_d = 1'b1;
    end else if ((bst_grant_i && same_blk) || cancel_hit) begin
      act_d = 1'b0;
    end
  end

  always_comb begin
    cur_idle_d = l_addr_q[AddrW-1:OffW];
    cur_gnt_d  = s_load_gnt ? l_addr_q[AddrW-1:OffW] : {cur_blk_inc, {BurstLenW{1'b0}}};
    cur_en     = bst_grant_i || s_load_idle;
    cur_d      = bst_grant_i ? cur_gnt_d : cur_idle_d;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
    end else begin
      act_q <= act_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_en) cur_q <= cur_d;
  end

  always_ff @(posedge clk_i) begin
    if (s_load) last_q <= end_addr[AddrW-1:OffW];
  end

  always_ff @(posedge clk_i) begin
    if (s_load) seq_cur_q <= seq_next_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_next_q <= '0;
    end else if (s_load) begin
      seq_next_q <= seq_next_q + SeqW'(1);
    end
  end

  // Range FIFO: written at the load, read by the order logic at the end of each range; its
  // room comes from the level (registered), not from this cycle's read
  always_comb begin
    rf_room     = (rf_level != ($clog2(RangeDepth + 1))'(RangeDepth));
    rf_wr_data  = {l_off, l_tail, l_spill};
    rf_rd_ready = rng_ready_i || flush_i;
    rng_off_o   = rf_rd_data[RngW-1:TailW+1];
    rng_tail_o  = rf_rd_data[TailW:1];
    rng_spill_o = rf_rd_data[0];
  end

  amp_fifo_sync #(
      .Width(RngW),
      .Depth(RangeDepth)
  ) u_rng_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(s_load),
      .wr_ready_o(unused_rf_wr_ready),
      .wr_data_i (rf_wr_data),
      .rd_valid_o(rng_valid_o),
      .rd_ready_i(rf_rd_ready),
      .rd_data_o (rf_rd_data),
      .level_o   (rf_level)
  );

  assign empty_o = !rq_rd_valid && !l_valid_q && !act_q && !rng_valid_o;

endmodule
