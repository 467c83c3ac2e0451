// Zstandard compressed-block definitions of the block decoder (amp_zstd_blk and its
// sub-units): block and word geometry, the sequence token between amp_zstd_seq and
// amp_zstd_resolve, the literal source of a block, the resolved token between amp_zstd_resolve
// and amp_zstd_exec, and the baselines and extra bits of the literal length and match length
// codes ("Zstandard Compression Format", section "Sequence codes for lengths and offsets").
// doc/units/zstd_decoder.rst, section "Compressed blocks".
package amp_zstd_blk_pkg;

  /* verilator lint_off UNUSEDPARAM */

  // Block geometry: bytes (the format's block maximum, 131072, needs 18 bits), bits, words
  localparam int unsigned BlkByteW = 18;
  localparam int unsigned BlkBitW = BlkByteW + 3;
  localparam int unsigned BlkWordBytes = 16;
  localparam int unsigned BlkWords = 8192;
  localparam int unsigned BlkWordW = 13;
  localparam int unsigned BlkDataW = BlkWordBytes * 8;
  // A walk position in block bytes, with room for the sums of header fields past the end
  localparam int unsigned BlkPosW = BlkByteW + 2;
  // Signed bit counts of a backward window (bits left may go a few bits below 0)
  localparam int unsigned BwdLeftW = BlkBitW + 1;
  // Literal RAM: a stream of a four-stream section starts at word 2048 * stream
  localparam int unsigned LitStreamWordW = 11;

  // Huffman table copies: four entries (amp_zstd_pkg::huf_entry_t) a word, entry 4 * word +
  // lane in lane order, 512 words for the 2**HufAddrW entries
  localparam int unsigned HufWordLanes = 4;
  localparam int unsigned HufLaneW = 2;
  localparam int unsigned HufWordW = HufWordLanes * $bits(amp_zstd_pkg::huf_entry_t);
  localparam int unsigned HufWordAddrW = amp_zstd_pkg::HufAddrW - HufLaneW;

  // Sequence token kinds
  typedef enum logic [1:0] {
    TokSeq,  // one sequence
    TokEnd,  // the bitstream ended exactly after the last sequence (or no sequences)
    TokErr   // the bitstream failed (ZSTD_SEQ_STREAM) before the next sequence
  } tok_kind_e;

  typedef struct packed {
    tok_kind_e   kind;
    logic [31:0] offset_value;  // Offset_Value: 1..3 repeat offsets, else offset + 3
    logic [16:0] match_len;     // 3 .. 131074
    logic [16:0] lit_len;       // 0 .. 131071
  } seq_tok_t;

  // Where a block's literals are
  typedef enum logic [1:0] {
    LitSrcBlk,  // raw literals in the block RAM
    LitSrcRle,  // one byte repeated
    LitSrcRam   // decoded literals in the literal RAM
  } lit_src_e;

  // Resolved token kinds, from the executor's resolve stage (amp_zstd_resolve) to its execute
  // stage (amp_zstd_exec)
  typedef enum logic [1:0] {
    RsSeq,  // a sequence that passed its checks
    RsEnd,  // the block's end: its last literals
    RsFail  // the first failure (its code), after the tokens before it
  } rs_kind_e;

  // A resolved token: the checks' outcome, the offset after the repeat-offset rules and the far
  // flag (offset past the lane's 32 KiB history); the end token carries the block's last
  // literals in lit_len
  typedef struct packed {
    rs_kind_e          kind;
    logic              is_far;
    logic [23:0]       offset;
    logic [16:0]       match_len;
    logic [16:0]       lit_len;
    amp_pkg::amp_err_e code;
  } rs_ent_t;

  // Literal length code: baseline (codes 0..35)
  function automatic logic [16:0] ll_base(input logic [5:0] code);
    logic [16:0] b;
    if (code < 6'd16) begin
      b = 17'(code);
    end else begin
      unique case (code)
        6'd16:   b = 17'd16;
        6'd17:   b = 17'd18;
        6'd18:   b = 17'd20;
        6'd19:   b = 17'd22;
        6'd20:   b = 17'd24;
        6'd21:   b = 17'd28;
        6'd22:   b = 17'd32;
        6'd23:   b = 17'd40;
        6'd24:   b = 17'd48;
        6'd25:   b = 17'd64;
        6'd26:   b = 17'd128;
        6'd27:   b = 17'd256;
        6'd28:   b = 17'd512;
        6'd29:   b = 17'd1024;
        6'd30:   b = 17'd2048;
        6'd31:   b = 17'd4096;
        6'd32:   b = 17'd8192;
        6'd33:   b = 17'd16384;
        6'd34:   b = 17'd32768;
        default: b = 17'd65536;
      endcase
    end
    return b;
  endfunction

  // Literal length code: extra bits
  function automatic logic [4:0] ll_bits(input logic [5:0] code);
    logic [4:0] n;
    if (code < 6'd16) begin
      n = 5'd0;
    end else begin
      unique case (code)
        6'd16, 6'd17, 6'd18, 6'd19: n = 5'd1;
        6'd20, 6'd21:               n = 5'd2;
        6'd22, 6'd23:               n = 5'd3;
        6'd24:                      n = 5'd4;
        6'd25:                      n = 5'd6;
        default:                    n = 5'(code - 6'd19);  // 26..35: 7..16
      endcase
    end
    return n;
  endfunction

  // Match length code: baseline (codes 0..52)
  function automatic logic [16:0] ml_base(input logic [5:0] code);
    logic [16:0] b;
    if (code < 6'd32) begin
      b = 17'(code) + 17'd3;
    end else begin
      unique case (code)
        6'd32:   b = 17'd35;
        6'd33:   b = 17'd37;
        6'd34:   b = 17'd39;
        6'd35:   b = 17'd41;
        6'd36:   b = 17'd43;
        6'd37:   b = 17'd47;
        6'd38:   b = 17'd51;
        6'd39:   b = 17'd59;
        6'd40:   b = 17'd67;
        6'd41:   b = 17'd83;
        6'd42:   b = 17'd99;
        6'd43:   b = 17'd131;
        6'd44:   b = 17'd259;
        6'd45:   b = 17'd515;
        6'd46:   b = 17'd1027;
        6'd47:   b = 17'd2051;
        6'd48:   b = 17'd4099;
        6'd49:   b = 17'd8195;
        6'd50:   b = 17'd16387;
        6'd51:   b = 17'd32771;
        default: b = 17'd65539;
      endcase
    end
    return b;
  endfunction

  // Match length code: extra bits
  function automatic logic [4:0] ml_bits(input logic [5:0] code);
    logic [4:0] n;
    if (code < 6'd32) begin
      n = 5'd0;
    end else begin
      unique case (code)
        6'd32, 6'd33, 6'd34, 6'd35: n = 5'd1;
        6'd36, 6'd37:               n = 5'd2;
        6'd38, 6'd39:               n = 5'd3;
        6'd40, 6'd41:               n = 5'd4;
        6'd42:                      n = 5'd5;
        default:                    n = 5'(code - 6'd36);  // 43..52: 7..16
      endcase
    end
    return n;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
