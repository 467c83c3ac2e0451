// amp_huff_chk: checker for amp_huff_builder, bound by module name (amp_huff_bind.sv).
// Checks, per lane: the code-table result holds its beat while not taken, and is framed as
// the interface defines it (HtabInfo first; for a dynamic choice exactly NumWords HtabCode
// beats, then HtabHdr beats of 32 bits but the last, which has 1 to 32 and last). Across
// lanes: histogram ready and result valid go to one lane at a time. Inside: the sorter never
// drains a key of the open segment and never overflows; the tree's node queue stays within
// its array; the output stage's beat and field FIFOs, written on room counted ahead rather
// than on their ready, are never written full. Inputs only.
module amp_huff_chk #(
    parameter int unsigned NumLanes = 4,
    parameter int unsigned K        = 8
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // Lane handshakes
    input logic                    [NumLanes-1:0] hist_ready,
    input logic                    [NumLanes-1:0] htab_valid,
    input logic                    [NumLanes-1:0] htab_ready,
    // The result beat shown to every lane
    input amp_pkg::amp_htab_kind_e                out_kind,
    input amp_pkg::amp_huff_e                     out_choice,
    input logic                    [        31:0] out_cost,
    input logic                    [        31:0] out_hdr_bits,
    input logic                    [         5:0] out_hdr_nbits,
    input logic                                   out_last,
    input logic                    [    K*19-1:0] out_code,
    // Sorter head and last cell
    input logic                                   sort_out_valid,
    input logic                                   sort_head_valid,
    input logic                    [         1:0] sort_head_seg,
    input logic                    [         1:0] sort_open_seg,
    input logic                                   sort_ins_fire,
    input logic                                   sort_drain_fire,
    input logic                                   sort_last_valid,
    // Tree node queue
    input logic                    [        31:0] tree_b_cnt,
    input logic                    [        31:0] tree_b_depth,
    // FIFO writes and readies
    input logic                    [         1:0] fifo_wr_valid,
    input logic                    [         1:0] fifo_wr_ready
);

  localparam int unsigned NumWords = (amp_pkg::HistBins + K - 1) / K;

  // Checks start once the checker has seen its reset low at a clock edge: out of random
  // initial state the design's state is not yet reset before that. (Verification code only:
  // the armed flag is the one value set by an initial block.)
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  HistReadyOneHot_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(hist_ready));
  HtabValidOneHot_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(htab_valid));

  SortDrainClosed_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      sort_out_valid |-> sort_head_valid && (sort_head_seg != sort_open_seg));
  SortNoOverflow_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      sort_ins_fire && !sort_drain_fire |-> !sort_last_valid);
  TreeQueueBound_A :
  assert property (@(posedge clk_i) disable iff (chk_off) tree_b_cnt <= tree_b_depth);

  for (genvar f = 0; f < 2; f++) begin : gen_fifo
    FifoWriteRoom_A :
    assert property (@(posedge clk_i) disable iff (chk_off) fifo_wr_valid[f] |-> fifo_wr_ready[f]);
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    // Beat position in the lane's current result: 0 expects HtabInfo, 1..NumWords code
    // beats, past that header beats.
    logic [31:0] pos_q;
    logic        dyn_q;
    logic        fire;

    assign fire = htab_valid[l] && htab_ready[l];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pos_q <= '0;
        dyn_q <= 1'b0;
      end else if (fire) begin
        if (out_last) pos_q <= '0;
        else pos_q <= pos_q + 1;
        if (pos_q == 0) dyn_q <= (out_choice == amp_pkg::HuffDynamic);
      end
    end

    HtabHold_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
        htab_valid[l] && !htab_ready[l] |=> htab_valid[l] && $stable(
        out_kind
    ) && $stable(
        out_choice
    ) && $stable(
        out_cost
    ) && $stable(
        out_hdr_bits
    ) && $stable(
        out_hdr_nbits
    ) && $stable(
        out_last
    ) && $stable(
        out_code
    ));
    HtabInfoFirst_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
        htab_valid[l] && pos_q == 0 |-> out_kind == amp_pkg::HtabInfo &&
        (out_last == (out_choice != amp_pkg::HuffDynamic)));
    HtabCodeBeats_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
        htab_valid[l] && pos_q >= 1 && pos_q <= NumWords |->
        out_kind == amp_pkg::HtabCode && !out_last);
    HtabHdrBeats_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
        htab_valid[l] && pos_q > NumWords |-> out_kind == amp_pkg::HtabHdr &&
        (out_last ? (out_hdr_nbits >= 6'd1 && out_hdr_nbits <= 6'd32) : out_hdr_nbits == 6'd32));
    HtabDynOnly_A :
    assert property (@(posedge clk_i) disable iff (chk_off) htab_valid[l] && pos_q != 0 |-> dyn_q);
  end

endmodule
