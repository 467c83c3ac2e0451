// amp_tok_buf_chk: checker of the token buffer's histogram read-out and block lock, bound to
// amp_tok_buf by amp_tok_buf_bind. Checks on hist: valid held until ready with the beat and the
// request fields stable, the request fields equal over all beats of one histogram, NumBeats
// beats with last on the final one only, no beat while no block is locked. Checks the lock: no
// dynamic or auto block closes while one is locked, no counted row enters the locked set after
// the closing row until the release. Checks that the read-out never takes a cycle in which a row
// is chosen, that the read-out FIFO and the byte-count FIFO are never written when full, and
// that one byte count is pushed at a time. Row storage: pair slots and readable pairs within
// bounds, never a read choice and a pair write of one half in the same cycle, the pair FIFO
// never written when full. Block hold: held only while hold, a block starts from a held stop
// only after a step, held falls when a block starts. Histogram window: one read outstanding,
// exactly one response a read, rsp_err exactly for an address past the last bin. Inputs only.
module amp_tok_buf_chk #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned K        = amp_cfg_pkg::hist_bins_per_beat(Config),
    localparam int unsigned NumBeats = (286 + 30 + K - 1) / K
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    // Histogram read-out
    input logic                                          hist_valid,
    input logic                                          hist_ready,
    input logic               [K*amp_pkg::HistFreqW-1:0] hist_freq,
    input logic                                          hist_last,
    input amp_pkg::amp_huff_e                            hist_mode,
    input logic                                          hist_blk_first,
    input logic               [amp_pkg::BlockBytesW-1:0] hist_blk_bytes,
    // Lock, close, read-out cycles
    input logic                                          lock,
    input logic                                          close,
    input logic                                          close_set,
    input logic                                          take,
    input logic                                          row_choose,
    // Row in the write register
    input logic                                          row_valid,
    input logic                                          row_set,
    input logic                                          row_blk_end,
    input logic                                          row_count_en,
    // Read-out FIFO and byte-count FIFO writes
    input logic                                          rdo_fifo_wr,
    input logic                                          rdo_fifo_ready,
    input logic                                          seg_bytes_push,
    input logic                                          hist_bytes_push,
    input logic                                          bytes_fifo_ready,
    // Row storage
    input logic               [                    31:0] store_slots,
    input logic               [                    31:0] store_pairs,
    input logic                                          store_rd_issue,
    input logic                                          store_rd_half,
    input logic                                          store_pair_done,
    input logic                                          store_pair_half,
    input logic                                          store_buf_wr,
    input logic                                          store_buf_ready,
    // Block hold
    input logic                                          hold,
    input logic                                          step,
    input logic                                          held,
    input logic                                          blk_start,
    // Histogram window
    input logic                                          win_req_valid,
    input logic                                          win_req_ready,
    input logic               [amp_pkg::DbgWinAddrW-1:0] win_req_addr,
    input logic                                          win_rsp_valid,
    input logic                                          win_rsp_err
);

  localparam int unsigned Rows = amp_cfg_pkg::tok_buf_tokens(
      Config
  ) / amp_cfg_pkg::lane_bytes(
      Config
  );

  // Checks start once the checker has seen its reset low at a clock edge (see
  // amp_credit_cnt_chk). Verification code only: the armed flag is set by an initial block.
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Reference state: beat number, request fields of the first beat, locked set, closing row.
  logic                                          fire;
  int unsigned                                   beat_q;
  amp_pkg::amp_huff_e                            mode_q;
  logic                                          first_q;
  logic               [amp_pkg::BlockBytesW-1:0] bytes_q;
  logic                                          lock_set_q;
  logic                                          closed_q;

  assign fire = hist_valid && hist_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q   <= 0;
      closed_q <= 1'b0;
    end else begin
      if (fire) beat_q <= hist_last ? 0 : beat_q + 1;
      if (!lock) begin
        closed_q <= 1'b0;
      end else if (row_valid && row_count_en && row_blk_end && row_set == lock_set_q) begin
        closed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire && beat_q == 0) begin
      mode_q  <= hist_mode;
      first_q <= hist_blk_first;
      bytes_q <= hist_blk_bytes;
    end
    if (close) lock_set_q <= close_set;
  end

  HistValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) hist_valid && !hist_ready |=> hist_valid);
  HistStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) hist_valid && !hist_ready |=> $stable(
      {hist_freq, hist_last, hist_mode, hist_blk_first, hist_blk_bytes}
  ));
  HistFieldsHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hist_valid && beat_q != 0 |-> hist_mode == mode_q && hist_blk_first == first_q &&
      hist_blk_bytes == bytes_q);
  HistMode_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hist_valid |-> hist_mode == amp_pkg::HuffDynamic || hist_mode == amp_pkg::HuffAuto);
  HistLast_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hist_valid |-> hist_last == (beat_q == NumBeats - 1));
  HistLocked_A :
  assert property (@(posedge clk_i) disable iff (chk_off) hist_valid |-> lock);
  CloseUnlocked_A :
  assert property (@(posedge clk_i) disable iff (chk_off) close |-> !lock);
  LockedSetKept_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    lock && closed_q && row_valid && row_count_en |-> row_set != lock_set_q);
  TakeNoRow_A :
  assert property (@(posedge clk_i) disable iff (chk_off) take |-> !row_choose);
  RdoFifoRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off) rdo_fifo_wr |-> rdo_fifo_ready);
  BytesOnePush_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !(seg_bytes_push && hist_bytes_push));
  BytesRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    seg_bytes_push || hist_bytes_push |-> bytes_fifo_ready);
  StoreSlots_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    store_slots <= Rows && store_pairs <= store_slots);
  StorePort_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    store_rd_issue && store_pair_done |-> store_rd_half != store_pair_half);
  StoreBufRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off) store_buf_wr |-> store_buf_ready);

  // Block hold: stopped_q from a held cycle to the next block start (or hold low); stepped_q
  // from a step while held to the next block start.
  logic stopped_q;
  logic stepped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      stepped_q <= 1'b0;
    end else begin
      if (!hold || blk_start) begin
        stopped_q <= 1'b0;
        stepped_q <= 1'b0;
      end else begin
        if (held) stopped_q <= 1'b1;
        if (held && step) stepped_q <= 1'b1;
      end
    end
  end

  HeldHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off) held |-> hold);
  HoldStep_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    blk_start && hold && stopped_q |-> stepped_q);
  HeldFalls_A :
  assert property (@(posedge clk_i) disable iff (chk_off) blk_start |=> !held);

  // Histogram window: one read outstanding, answered once; rsp_err past the last bin.
  logic win_out_q;
  logic win_far_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_out_q <= 1'b0;
    end else if (win_req_valid && win_req_ready) begin
      win_out_q <= 1'b1;
    end else if (win_rsp_valid) begin
      win_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_req_valid && win_req_ready) win_far_q <= (win_req_addr >= 286 + 30);
  end

  WinOne_A :
  assert property (@(posedge clk_i) disable iff (chk_off) win_req_ready |-> !win_out_q);
  WinRsp_A :
  assert property (@(posedge clk_i) disable iff (chk_off) win_rsp_valid |-> win_out_q);
  WinErr_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    win_rsp_valid |-> win_rsp_err == win_far_q);

  Known_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !$isunknown(
      {
        hist_valid,
        hist_ready,
        lock,
        close,
        take,
        row_choose,
        row_valid,
        held,
        win_req_ready,
        win_rsp_valid,
        store_rd_issue,
        store_pair_done
      }
  ));

endmodule
