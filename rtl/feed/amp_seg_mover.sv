// amp_seg_mover: in-memory move of a staged segment's output down to its final place
//   (doc/units/segment_scheduler.rst, "Output placement").
// Function: for a move command (src, dst, len) with dst <= src, requests the read range
//   [src, src + len) and opens the write [dst, dst + len) (capacity len), then passes every
//   read beat on as a write beat. A write beat exists only after its read data returned, and
//   both run in increasing address order, so a byte is never overwritten before it was read.
//   A read error ends the write with an empty last beat; the move then reports the read error,
//   otherwise the write's result.
// Latency: command to read request and write command 1 cycle; a read beat is offered to the
//   write DMA in the cycle it arrives (no register in between).
// Throughput: one DataW beat a cycle in each direction.
// Handshakes: cmd_*, done_*, rd (amp_rd_if) and wr (amp_wr_if) are AXI-style.
module amp_seg_mover #(
    localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Move command
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  logic               [AddrW-1:0] cmd_src_i,
    input  logic               [AddrW-1:0] cmd_dst_i,
    input  logic               [     31:0] cmd_len_i,
    // Move result
    output logic                           done_valid_o,
    input  logic                           done_ready_i,
    output amp_pkg::amp_err_e              done_err_o,
    // Read-DMA and write-DMA requesters
           amp_rd_if.requester             rd,
           amp_wr_if.requester             wr
);

  import amp_pkg::*;

  typedef enum logic [2:0] {
    MvIdle,
    MvIssue,
    MvData,
    MvWait,
    MvDone
  } amp_mv_state_e;

  amp_mv_state_e             state_q;
  amp_mv_state_e             state_d;
  logic                      rd_pend_q;
  logic                      wr_pend_q;
  logic          [AddrW-1:0] src_q;
  logic          [AddrW-1:0] dst_q;
  logic          [     31:0] len_q;
  amp_err_e                  err_q;
  logic                      cmd_fire;
  logic                      rd_fire;
  logic                      wr_fire;
  logic                      beat_fire;
  logic                      rsp_bad;

  always_comb begin
    cmd_ready_o  = (state_q == MvIdle);
    cmd_fire     = cmd_valid_i && cmd_ready_o;
    rd.req_valid = (state_q == MvIssue) && rd_pend_q;
    rd.req_addr  = src_q;
    rd.req_len   = len_q;
    rd_fire      = rd.req_valid && rd.req_ready;
    wr.cmd_valid = (state_q == MvIssue) && wr_pend_q;
    wr.cmd_addr  = dst_q;
    wr.cmd_cap   = len_q;
    wr_fire      = wr.cmd_valid && wr.cmd_ready;
    rd.abort     = 1'b0;
  end

  // Data: read beats straight to the write stream; the write command is queued ahead of its
  // data, so the read data never waits for it.
  always_comb begin
    rsp_bad       = (rd.rsp_err != RespOkay);
    wr.dat_valid  = (state_q == MvData) && rd.rsp_valid;
    wr.dat_data   = rd.rsp_data;
    wr.dat_bytes  = rsp_bad ? '0 : rd.rsp_bytes;
    wr.dat_last   = rd.rsp_last;
    rd.rsp_ready  = (state_q == MvData) && wr.dat_ready;
    beat_fire     = wr.dat_valid && wr.dat_ready;
    wr.done_ready = (state_q == MvWait);
    done_valid_o  = (state_q == MvDone);
    done_err_o    = err_q;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MvIdle:  if (cmd_fire) state_d = MvIssue;
      MvIssue: if ((!rd_pend_q || rd_fire) && (!wr_pend_q || wr_fire)) state_d = MvData;
      MvData:  if (beat_fire && rd.rsp_last) state_d = MvWait;
      MvWait:  if (wr.done_valid) state_d = MvDone;
      MvDone:  if (done_ready_i) state_d = MvIdle;
      default: state_d = MvIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= MvIdle;
      rd_pend_q <= 1'b0;
      wr_pend_q <= 1'b0;
      err_q     <= ErrNone;
    end else begin
      state_q <= state_d;
      if (cmd_fire) begin
        rd_pend_q <= 1'b1;
        wr_pend_q <= 1'b1;
        err_q     <= ErrNone;
      end else begin
        if (rd_fire) rd_pend_q <= 1'b0;
        if (wr_fire) wr_pend_q <= 1'b0;
        if (beat_fire && rsp_bad && (err_q == ErrNone)) begin
          err_q <= (rd.rsp_err == RespDecerr) ? ErrRdDecerr : ErrRdSlverr;
        end else if ((state_q == MvWait) && wr.done_valid && (err_q == ErrNone)) begin
          err_q <= wr.done_err;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      src_q <= cmd_src_i;
      dst_q <= cmd_dst_i;
      len_q <= cmd_len_i;
    end
  end

  logic unused_wr;
  assign unused_wr = ^{wr.done_bytes, rd.idle};

endmodule
