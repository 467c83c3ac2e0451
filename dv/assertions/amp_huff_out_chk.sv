// amp_huff_out_chk: checker for amp_huff_out (one lane's result port), bound by module name
// (amp_huff_bind.sv). Checks that a beat is held while not taken, and that each result is
// framed as amp_htab_if defines it: HtabInfo first, with last unless the choice is dynamic;
// for a dynamic choice exactly NumWords HtabCode beats, then HtabHdr beats of 32 bits but the
// last, which has 1 to 32 bits and last. Also that the beat FIFO, written on room counted
// ahead rather than on its ready, is never written full (the packer's field FIFO is checked
// by amp_huff_chk). Inputs only.
module amp_huff_out_chk #(
    parameter int unsigned K = 8
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    // Result port
    input logic                               out_valid_o,
    input logic                               out_ready_i,
    input amp_pkg::amp_htab_kind_e            out_kind_o,
    input amp_pkg::amp_huff_e                 out_choice_o,
    input logic                    [    31:0] out_cost_o,
    input logic                    [K*15-1:0] out_code_rev_o,
    input logic                    [ K*4-1:0] out_code_len_o,
    input logic                    [    31:0] out_hdr_bits_o,
    input logic                    [     5:0] out_hdr_nbits_o,
    input logic                               out_last_o,
    // FIFO writes
    input logic                               beat_wr_valid,
    input logic                               beat_wr_ready
);

  localparam int unsigned NumWords = (amp_pkg::HistBins + K - 1) / K;

  // Checks start once the checker has seen its reset low at a clock edge (see amp_huff_chk).
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Beat position in the current result: 0 expects HtabInfo, 1..NumWords code beats, past
  // that header beats.
  logic [31:0] pos_q;
  logic        dyn_q;
  logic        fire;

  assign fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pos_q <= '0;
      dyn_q <= 1'b0;
    end else if (fire) begin
      if (out_last_o) pos_q <= '0;
      else pos_q <= pos_q + 1;
      if (pos_q == 0) dyn_q <= (out_choice_o == amp_pkg::HuffDynamic);
    end
  end

  Hold_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_kind_o
  ) && $stable(
      out_choice_o
  ) && $stable(
      out_cost_o
  ) && $stable(
      out_code_rev_o
  ) && $stable(
      out_code_len_o
  ) && $stable(
      out_hdr_bits_o
  ) && $stable(
      out_hdr_nbits_o
  ) && $stable(
      out_last_o
  ));
  InfoFirst_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      out_valid_o && pos_q == 0 |-> out_kind_o == amp_pkg::HtabInfo &&
      (out_last_o == (out_choice_o != amp_pkg::HuffDynamic)));
  CodeBeats_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      out_valid_o && pos_q >= 1 && pos_q <= NumWords |->
      out_kind_o == amp_pkg::HtabCode && !out_last_o);
  HdrBeats_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      out_valid_o && pos_q > NumWords |-> out_kind_o == amp_pkg::HtabHdr &&
      (out_last_o ? (out_hdr_nbits_o >= 6'd1 && out_hdr_nbits_o <= 6'd32) :
                    out_hdr_nbits_o == 6'd32));
  DynamicOnly_A :
  assert property (@(posedge clk_i) disable iff (chk_off) out_valid_o && pos_q != 0 |-> dyn_q);
  BeatRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off) beat_wr_valid |-> beat_wr_ready);

endmodule
