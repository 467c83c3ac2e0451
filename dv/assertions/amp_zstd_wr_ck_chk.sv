// amp_zstd_wr_ck_chk: checker of amp_zstd_wr_ck, bound by module name (amp_zstd_bind.sv).
// It keeps every frame of the job (end, checksum) in order, without a bound, and marks a frame
// acknowledged once acked_i (while open_i) reaches its end. Asserted:
// - a change of checksum_o is to the checksum of an acknowledged frame, no earlier in the job's
//   order than the one before it (no entry leaves before its burst is answered OKAY);
// - while busy_o is low, checksum_o is the checksum of the last acknowledged frame (XXH64's
//   of no bytes when none is): the record value of "First error";
// - after an entry is dropped at a full FIFO, acked_i no longer changes until the job's end
//   (the unit's premise: the FIFO fills only once the write responses have stopped), and
//   neither does checksum_o.
// Covered: the FIFO level (level, of MaxWrOut + 8 entries) at MaxWrOut or above, as many
// entries as bursts may await B.
// Verification code: the frame lists are queues, searched in loops. Inputs only.
module amp_zstd_wr_ck_chk #(
    parameter int unsigned MaxWrOut = 32,
    localparam int unsigned Depth = MaxWrOut + 8,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              upd_i,
    input logic [      31:0] end_i,
    input logic [      31:0] value_i,
    input logic              open_i,
    input logic [      31:0] acked_i,
    input logic [      31:0] checksum_o,
    input logic              busy_o,
    input logic              drop,
    input logic [LevelW-1:0] level
);

  localparam logic [31:0] XxhEmpty = 32'h51D8_E999;

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic        chk_armed_q;
  logic        chk_off;
  logic [31:0] pend_end            [$];
  logic [31:0] pend_value          [$];
  logic [31:0] acked_value         [$];
  logic [31:0] last_acked_q;
  logic [31:0] ck_prev_q;
  logic        dropped_q;
  logic [31:0] acked_drop_q;
  logic        ack_after_drop_q;
  logic        bad_change_q;
  logic        bad_value_q;
  logic        change_after_drop_q;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Per edge, on the values of the cycle that ends: the change of checksum_o in this cycle
  // (taken from the frames acknowledged up to the cycle before), then this cycle's
  // acknowledgements, the value check, and this cycle's frame.
  always @(posedge clk_i) begin : proc_frames
    logic        found;
    logic [31:0] last;
    found = 1'b0;
    last  = last_acked_q;
    bad_change_q        <= 1'b0;
    bad_value_q         <= 1'b0;
    change_after_drop_q <= 1'b0;
    ack_after_drop_q    <= 1'b0;
    if (!rst_ni || clear_i) begin
      pend_end.delete();
      pend_value.delete();
      acked_value.delete();
      last_acked_q <= XxhEmpty;
      ck_prev_q    <= XxhEmpty;
      dropped_q    <= 1'b0;
    end else begin
      if (checksum_o != ck_prev_q) begin
        while (!found && acked_value.size() > 0) begin
          found = (acked_value.pop_front() == checksum_o);
        end
        bad_change_q        <= !found;
        change_after_drop_q <= dropped_q;
      end
      ck_prev_q <= checksum_o;
      if (open_i) begin
        while (pend_end.size() > 0 && pend_end[0] <= acked_i) begin
          void'(pend_end.pop_front());
          last = pend_value.pop_front();
          acked_value.push_back(last);
        end
      end
      last_acked_q <= last;
      bad_value_q  <= !busy_o && (checksum_o != last);
      if (drop && !dropped_q) acked_drop_q <= acked_i;
      ack_after_drop_q <= dropped_q && (acked_i != acked_drop_q);
      if (drop) dropped_q <= 1'b1;
      if (upd_i) begin
        pend_end.push_back(end_i);
        pend_value.push_back(value_i);
      end
    end
  end

  CkFromAckedFrame_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !bad_change_q);

  CkIsLastAcked_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !bad_value_q);

  AckedStableAfterDrop_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !ack_after_drop_q);

  NoChangeAfterDrop_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !change_after_drop_q);

  FifoAtMaxWrOut_C :
  cover property (@(posedge clk_i) disable iff (chk_off) 32'(level) >= MaxWrOut);

endmodule
