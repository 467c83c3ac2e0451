// amp_seg_mover: in-memory moves of staged segment output down to its final place
//   (doc/units/segment_scheduler.rst, "Output placement").
// Function: each move command (src, dst, len) with dst <= src requests the read range
//   [src, src + len) and opens the write [dst, dst + len) (capacity len); every read beat is
//   passed on as a write beat. Up to MaxMoves moves are in flight, their reads queued in the
//   read DMA and their writes in the write DMA; both return in command order. Hazard: a later
//   move writes over the source of the move before it; its write beats are formed from its own
//   read data, which the read DMA delivers only after every beat of the earlier ranges, so no
//   byte is overwritten before it was read. A read error ends that move's write with an empty
//   last beat. A move's result is its write's error response if it took one (its bytes lie
//   before any read error's, first in stream order), else the read error, and the bytes its
//   write kept (done_bytes: len, or those before the failed burst or the read error). Each
//   command carries a tag (the job-table entry that issued it), returned with its result.
// Latency: command to read request and write command 1 cycle; the next command is taken once
//   both DMAs took the previous one; a read beat is offered to the write DMA in the cycle it
//   arrives; write done to done_valid_o in the same cycle.
// Throughput: one DataW beat a cycle in each direction.
// Handshakes: cmd_*, done_*, rd (amp_rd_if) and wr (amp_wr_if) are AXI-style; results in
//   command order.
module amp_seg_mover #(
    parameter  int unsigned MaxMoves = 4,
    parameter  int unsigned TagW     = 1,
    localparam int unsigned AddrW    = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned CountW   = $clog2(MaxMoves + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Move commands
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  logic               [AddrW-1:0] cmd_src_i,
    input  logic               [AddrW-1:0] cmd_dst_i,
    input  logic               [     31:0] cmd_len_i,
    input  logic               [ TagW-1:0] cmd_tag_i,
    // Move results, in command order
    output logic                           done_valid_o,
    input  logic                           done_ready_i,
    output amp_pkg::amp_err_e              done_err_o,
    output logic               [     31:0] done_bytes_o,
    output logic               [ TagW-1:0] done_tag_o,
    // Moves in flight (taken, result not yet taken)
    output logic                           busy_o,
    // Read-DMA and write-DMA requesters
           amp_rd_if.requester             rd,
           amp_wr_if.requester             wr
);

  import amp_pkg::*;

  if (MaxMoves < 1) begin : gen_check_moves
    $fatal(1, "amp_seg_mover: MaxMoves must be at least 1");
  end
  if (TagW < 1) begin : gen_check_tag
    $fatal(1, "amp_seg_mover: TagW must be at least 1");
  end

  logic                  rd_pend_q;
  logic                  wr_pend_q;
  logic     [ AddrW-1:0] src_q;
  logic     [ AddrW-1:0] dst_q;
  logic     [      31:0] len_q;
  logic     [CountW-1:0] moves_q;
  logic                  cmd_fire;
  logic                  rd_fire;
  logic                  wr_fire;
  logic                  beat_fire;
  logic                  rsp_bad;
  logic                  range_end;
  logic                  done_fire;
  amp_err_e              beat_err;
  amp_err_e              range_err_q;
  amp_err_e              range_err;

  // ---------------------------------------------------------------------------------------------
  // Issue: one command is held in the request registers until both DMAs took it
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cmd_ready_o  = !rd_pend_q && !wr_pend_q && (moves_q < CountW'(MaxMoves));
    cmd_fire     = cmd_valid_i && cmd_ready_o;
    rd.req_valid = rd_pend_q;
    rd.req_addr  = src_q;
    rd.req_len   = len_q;
    rd_fire      = rd.req_valid && rd.req_ready;
    wr.cmd_valid = wr_pend_q;
    wr.cmd_addr  = dst_q;
    wr.cmd_cap   = len_q;
    wr_fire      = wr.cmd_valid && wr.cmd_ready;
    rd.abort     = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      wr_pend_q <= 1'b0;
    end else begin
      rd_pend_q <= cmd_fire || (rd_pend_q && !rd_fire);
      wr_pend_q <= cmd_fire || (wr_pend_q && !wr_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      src_q <= cmd_src_i;
      dst_q <= cmd_dst_i;
      len_q <= cmd_len_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      moves_q <= '0;
    end else begin
      moves_q <= moves_q + CountW'(cmd_fire) - CountW'(done_fire);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Data: read beats straight to the write stream. A write command is taken by the write DMA
  // no later than its read request, so its data never waits for it beyond the DMA's own
  // command queue.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rsp_bad      = (rd.rsp_err != RespOkay);
    beat_err     = (rd.rsp_err == RespDecerr) ? ErrRdDecerr : ErrRdSlverr;
    wr.dat_valid = rd.rsp_valid;
    wr.dat_data  = rd.rsp_data;
    wr.dat_bytes = rsp_bad ? '0 : rd.rsp_bytes;
    wr.dat_last  = rd.rsp_last;
    rd.rsp_ready = wr.dat_ready;
    beat_fire    = wr.dat_valid && wr.dat_ready;
    range_end    = beat_fire && rd.rsp_last;
  end

  // First read error of the range in progress.
  always_comb begin
    range_err = range_err_q;
    if (beat_fire && rsp_bad && (range_err_q == ErrNone)) range_err = beat_err;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      range_err_q <= ErrNone;
    end else if (range_end) begin
      range_err_q <= ErrNone;
    end else begin
      range_err_q <= range_err;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Results: the read error of each finished range waits for its write's done report
  // ---------------------------------------------------------------------------------------------
  logic                              ef_ready;
  logic                              ef_valid;
  logic     [  $bits(amp_err_e)-1:0] ef_data;
  amp_err_e                          ef_err;
  logic     [$clog2(MaxMoves+1)-1:0] ef_level;
  logic                              unused_ef;

  amp_fifo_sync #(
      .Width($bits(amp_err_e)),
      .Depth(MaxMoves)
  ) u_err_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(range_end),
      .wr_ready_o(ef_ready),
      .wr_data_i (range_err),
      .rd_valid_o(ef_valid),
      .rd_ready_i(done_fire),
      .rd_data_o (ef_data),
      .level_o   (ef_level)
  );

  // Tags in command order: a move's result is the oldest one in flight, so the tag FIFO's head
  // is its tag. The FIFO holds one entry per move in flight, so it never refuses a command.
  logic                          tf_ready;
  logic                          tf_valid;
  logic [$clog2(MaxMoves+1)-1:0] tf_level;

  amp_fifo_sync #(
      .Width(TagW),
      .Depth(MaxMoves)
  ) u_tag_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(cmd_fire),
      .wr_ready_o(tf_ready),
      .wr_data_i (cmd_tag_i),
      .rd_valid_o(tf_valid),
      .rd_ready_i(done_fire),
      .rd_data_o (done_tag_o),
      .level_o   (tf_level)
  );

  always_comb begin
    ef_err        = amp_err_e'(ef_data);
    done_valid_o  = wr.done_valid && ef_valid;
    wr.done_ready = done_ready_i && ef_valid;
    done_fire     = done_valid_o && done_ready_i;
    // A write error lies before the read error of the same move (every byte written was read
    // without error), so it is the move's first error.
    done_err_o    = (wr.done_err != ErrNone) ? wr.done_err : ef_err;
    done_bytes_o  = wr.done_bytes;
    busy_o        = (moves_q != '0);
  end

  // The FIFO holds one entry per move in flight, so it never refuses a range end.
  assign unused_ef = ^{ef_ready, ef_level, tf_ready, tf_valid, tf_level, rd.idle};

endmodule
