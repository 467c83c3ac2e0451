// Code-table result: the Huffman table builder's answer for one token block, to the encoder of
// the lane that sent the histogram. Beats, in order:
//   HtabInfo  always first: `choice` (HuffStored, HuffFixed or HuffDynamic) and `cost`, the
//             block's exact bit cost in that coding, 3-bit block header included; `last` is set
//             when the choice is not dynamic.
//   HtabCode  dynamic only: ceil(316 / K) beats of K entries in bin order (amp_hist_if), each
//             the code bit-reversed over its length (`code_rev`, ready to pack least significant
//             bit first) and its length (`code_len`, 0 for an unused symbol).
//   HtabHdr   dynamic only: the header bits that follow BTYPE (HLIT, HDIST, HCLEN, the
//             code-length code lengths and the run-length coded lengths), `hdr_nbits` (1..32) of
//             `hdr_bits` a beat, first bit in bit 0; every beat but the last carries 32 bits.
//             The last HtabHdr beat has `last`.
// Handshake is AXI-style.
interface amp_htab_if #(
    parameter int unsigned K = 8
) (
    input logic clk_i,
    input logic rst_ni
);
  logic valid;
  logic ready;
  amp_pkg::amp_htab_kind_e kind;
  amp_pkg::amp_huff_e choice;  // HtabInfo
  logic [amp_pkg::BlockCostW-1:0] cost;  // HtabInfo
  logic [K-1:0][amp_pkg::HuffCodeW-1:0] code_rev;  // HtabCode
  logic [K-1:0][amp_pkg::HuffLenW-1:0] code_len;  // HtabCode
  logic [31:0] hdr_bits;  // HtabHdr
  logic [5:0] hdr_nbits;  // HtabHdr, 1..32
  logic last;

  modport src(
      output valid,
      input ready,
      output kind,
      output choice,
      output cost,
      output code_rev,
      output code_len,
      output hdr_bits,
      output hdr_nbits,
      output last
  );

  modport dst(
      input valid,
      output ready,
      input kind,
      input choice,
      input cost,
      input code_rev,
      input code_len,
      input hdr_bits,
      input hdr_nbits,
      input last
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input valid,
      input ready,
      input kind,
      input choice,
      input cost,
      input code_rev,
      input code_len,
      input hdr_bits,
      input hdr_nbits,
      input last
  );
endinterface
