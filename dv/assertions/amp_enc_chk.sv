// amp_enc_chk: checker of the encoder's handshakes, bound to amp_encoder by module name.
// Code-table results (amp_htab_if): valid held until ready with a stable beat; beat order per
// result: HtabInfo first, with `last` exactly when the choice is not dynamic and a choice of
// stored, fixed or dynamic; for a dynamic block ceil(316 / K) HtabCode beats, then HtabHdr
// beats of 32 bits each but the last (1 to 32 bits, with `last`). Block records: a dynamic
// or auto block is taken together with its coding. Re-read: valid held with a stable request,
// every request one stored piece of 1 to 65535 bytes; returned beats held while stalled, full
// but the last of a range. Write data: valid held with
// a stable beat, a full beat unless it is the last, at least one byte in the last.
// Inputs only.
module amp_enc_chk #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned K      = amp_cfg_pkg::hist_bins_per_beat(Config),
    localparam int unsigned DataW  = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned BytesW = $clog2(DataW / 8 + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // Code-table results
    input logic htab_valid,
    input logic htab_ready,
    input amp_pkg::amp_htab_kind_e htab_kind,
    input amp_pkg::amp_huff_e htab_choice,
    input logic [amp_pkg::BlockCostW-1:0] htab_cost,
    input logic [K-1:0][amp_pkg::HuffCodeW-1:0] htab_code_rev,
    input logic [K-1:0][amp_pkg::HuffLenW-1:0] htab_code_len,
    input logic [31:0] htab_hdr_bits,
    input logic [5:0] htab_hdr_nbits,
    input logic htab_last,
    // Block records and codings taken by the sequencer
    input logic blk_fire,
    input logic info_fire,
    input amp_pkg::amp_huff_e seg_huff,
    // Re-read requests
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic [amp_cfg_pkg::AxiAddrW-1:0] rd_req_addr,
    input logic [31:0] rd_req_len,
    input logic rd_rsp_valid,
    input logic rd_rsp_ready,
    input logic [DataW-1:0] rd_rsp_data,
    input logic [BytesW-1:0] rd_rsp_bytes,
    input logic rd_rsp_last,
    // Write data
    input logic wr_dat_valid,
    input logic wr_dat_ready,
    input logic [DataW-1:0] wr_dat_data,
    input logic [BytesW-1:0] wr_dat_bytes,
    input logic wr_dat_last
);

  import amp_pkg::*;

  localparam int unsigned CodeBeats = (HistBins + K - 1) / K;

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Reference of the beat order: 0 expects HtabInfo, 1 .. CodeBeats the code beats, above
  // that header beats.
  logic [31:0] ref_beat_q;
  logic        htab_fire;

  assign htab_fire = htab_valid && htab_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_beat_q <= '0;
    end else if (htab_fire) begin
      ref_beat_q <= htab_last ? '0 : ref_beat_q + 1;
    end
  end

  HtabValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) htab_valid && !htab_ready |=> htab_valid);
  HtabStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) htab_valid && !htab_ready |=> $stable(
      {
        htab_kind,
        htab_choice,
        htab_cost,
        htab_code_rev,
        htab_code_len,
        htab_hdr_bits,
        htab_hdr_nbits,
        htab_last
      }
  ));
  HtabInfoFirst_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    htab_valid && ref_beat_q == 0 |-> htab_kind == HtabInfo &&
    (htab_choice == HuffStored || htab_choice == HuffFixed || htab_choice == HuffDynamic) &&
    htab_last == (htab_choice != HuffDynamic));
  HtabCodeBeats_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    htab_valid && ref_beat_q >= 1 && ref_beat_q <= CodeBeats |-> htab_kind == HtabCode &&
    !htab_last);
  HtabHdrBeats_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    htab_valid && ref_beat_q > CodeBeats |-> htab_kind == HtabHdr && htab_hdr_nbits != '0 &&
    htab_hdr_nbits <= 6'd32 && (htab_last || htab_hdr_nbits == 6'd32));

  // A block of a dynamic or auto segment starts with its record and its coding together.
  BlkWithInfo_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    blk_fire && (seg_huff == HuffDynamic || seg_huff == HuffAuto) |-> info_fire);
  InfoWithBlk_A :
  assert property (@(posedge clk_i) disable iff (chk_off) info_fire |-> blk_fire);

  RdReqHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      {rd_req_addr, rd_req_len}
  ));
  RdRspHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rd_rsp_valid && !rd_rsp_ready |=> rd_rsp_valid &&
    $stable(
      {rd_rsp_data, rd_rsp_bytes, rd_rsp_last}
  ));
  RdRspBytes_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rd_rsp_valid |-> 32'(rd_rsp_bytes) <= DataW / 8 && (rd_rsp_last ||
    32'(rd_rsp_bytes) == DataW / 8));
  RdReqPiece_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rd_req_valid |-> rd_req_len != '0 && rd_req_len <= 32'd65535);

  WrDatHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    wr_dat_valid && !wr_dat_ready |=> wr_dat_valid &&
    $stable(
      {wr_dat_data, wr_dat_bytes, wr_dat_last}
  ));
  WrDatBytes_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    wr_dat_valid |-> (wr_dat_last ? wr_dat_bytes != '0 : 32'(wr_dat_bytes) == DataW / 8) &&
    32'(wr_dat_bytes) <= DataW / 8);

  // Cover points: a dynamic result, a result stalled at the encoder, a re-read request.
  HtabDyn_C :
  cover property (@(posedge clk_i) disable iff (chk_off)
    htab_fire && htab_kind == HtabInfo && htab_choice == HuffDynamic);
  HtabStall_C :
  cover property (@(posedge clk_i) disable iff (chk_off) htab_valid && !htab_ready);
  RdReq_C :
  cover property (@(posedge clk_i) disable iff (chk_off) rd_req_valid && rd_req_ready);

endmodule
