// amp_wdma_stage_chk: checker for the write DMA's shared staging RAM, bound by module name to
// amp_wdma_stage. Per requester: a beat offered stays offered with the same data until taken;
// a region never holds more than RegionBeats beats, and never fewer written than readable
// beats. The grant is one-hot or zero and only to an offering requester with room; a read
// starts only at a region holding a written beat. Inputs only.
module amp_wdma_stage_chk #(
    parameter int unsigned NumReq      = 7,
    parameter int unsigned RegionBeats = 16,
    parameter int unsigned DataW       = 256,
    parameter int unsigned DataBytes   = 32,
    parameter int unsigned ReqIdxW     = 3,
    parameter int unsigned CntW        = 5
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [   NumReq-1:0] in_valid_i,
    input logic [   NumReq-1:0] in_ready_o,
    input logic [    DataW-1:0] in_data_i [NumReq],
    input logic [DataBytes-1:0] in_strb_i [NumReq],
    input logic [   NumReq-1:0] room,
    input logic                 rd_take_o,
    input logic [  ReqIdxW-1:0] rd_req_i,
    input logic [     CntW-1:0] used_q    [NumReq],
    input logic [     CntW-1:0] ready_q   [NumReq]
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state). Verification code only: the armed flag is the one value set by an initial block.
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  GrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(in_ready_o));
  GrantOffered_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (in_ready_o & ~(in_valid_i & room))
                   == '0);
  ReadHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) rd_take_o |-> ready_q[rd_req_i] != '0);

  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    logic [DataW+DataBytes-1:0] beat;

    assign beat = {in_data_i[r], in_strb_i[r]};

    // The offer of the cycle before, held here (a wide $stable is not used: the registered
    // copy gives the same check on any width).
    logic                       held_q;
    logic [DataW+DataBytes-1:0] beat_q;

    always @(posedge clk_i) begin
      held_q <= in_valid_i[r] && !in_ready_o[r];
      beat_q <= beat;
    end

    OfferHeld_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     held_q |-> in_valid_i[r] && (beat == beat_q));
    RegionBound_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     32'(used_q[r]) <= RegionBeats && ready_q[r] <= used_q[r]);
  end

endmodule
