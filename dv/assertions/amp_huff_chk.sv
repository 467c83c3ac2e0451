// amp_huff_chk: checker for amp_huff_builder, bound by module name (amp_huff_bind.sv).
// Checks that histogram ready goes to one lane at a time; that each RAM shared by the lanes'
// output stages grants one read a cycle, only to a requester; that the header packer's field
// FIFO, written on room counted ahead, is never written full; that the sorter never drains a
// key of the open segment and never inserts into a full array; and that the tree's node
// queue stays within its array. The result port of each lane is checked by amp_huff_out_chk.
// Inputs only.
module amp_huff_chk #(
    parameter int unsigned NumLanes = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    // Lane handshakes and shared RAM reads
    input logic [NumLanes-1:0] hist_ready,
    input logic [NumLanes-1:0] code_rd_req,
    input logic [NumLanes-1:0] code_rd_gnt,
    input logic [NumLanes-1:0] hdr_rd_req,
    input logic [NumLanes-1:0] hdr_rd_gnt,
    // Header packer's field FIFO
    input logic                pack_field_wr_valid,
    input logic                pack_field_wr_ready,
    // Sorter head and last cell
    input logic                sort_out_valid,
    input logic                sort_head_valid,
    input logic [         1:0] sort_head_seg,
    input logic [         1:0] sort_open_seg,
    input logic                sort_ins_fire,
    input logic                sort_drain_fire,
    input logic                sort_last_valid,
    // Tree node queue
    input logic [        31:0] tree_b_cnt,
    input logic [        31:0] tree_b_depth
);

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
  CodeGrant_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      code_rd_gnt
  ) && ((code_rd_gnt & ~code_rd_req) == '0));
  HdrGrant_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      hdr_rd_gnt
  ) && ((hdr_rd_gnt & ~hdr_rd_req) == '0));
  PackFieldRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      pack_field_wr_valid |-> pack_field_wr_ready);
  SortDrainClosed_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      sort_out_valid |-> sort_head_valid && (sort_head_seg != sort_open_seg));
  SortNoOverflow_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      sort_ins_fire && !sort_drain_fire |-> !sort_last_valid);
  TreeQueueBound_A :
  assert property (@(posedge clk_i) disable iff (chk_off) tree_b_cnt <= tree_b_depth);

endmodule
