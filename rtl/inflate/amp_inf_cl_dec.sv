// amp_inf_cl_dec: decodes one code-length symbol (DEFLATE Compressed Data Format
//   Specification, section 3.2.7) from 14 stream bits, without a table.
// Function: the code-length code is given per symbol as its code in stream order (the first
//   code bit in bit 0), a mask of its length and its bit count with the repeat's extra bits.
//   19 parallel compares of the low 7 bits find the one symbol whose code is a prefix (the
//   code is complete, so exactly one matches; an empty code is given as symbol 0 with an empty
//   mask). The repeat count follows from the extra bits after the code: 1 for a length (0 to
//   15), 3 to 6 (16), 3 to 10 (17), 11 to 138 (18).
// Latency: combinational.
// Handshakes: none.
module amp_inf_cl_dec
  import amp_inf_pkg::*;
(
    // Code-length code, one entry per symbol
    input  logic [     ClSyms-1:0]                sym_vld_i,
    input  logic [     ClSyms-1:0][ClMaxBits-1:0] sym_code_i,
    input  logic [     ClSyms-1:0][ClMaxBits-1:0] sym_mask_i,
    input  logic [     ClSyms-1:0][          2:0] sym_len_i,
    input  logic [     ClSyms-1:0][          3:0] sym_nbits_i,
    // Stream bits: the code and up to 7 extra bits
    input  logic [2*ClMaxBits-1:0]                bits_i,
    // Decoded symbol
    output logic [            4:0]                sym_o,
    output logic [            3:0]                nbits_o,
    output logic [            7:0]                count_o
);

  localparam logic [4:0] SymRepeat = 5'd16;
  localparam logic [4:0] SymZeros3 = 5'd17;
  localparam logic [4:0] SymZeros11 = 5'd18;

  logic [ClSyms-1:0] hit;
  logic [       2:0] code_len;
  logic [       6:0] extra;

  for (genvar s = 0; s < ClSyms; s++) begin : gen_cmp
    assign hit[s] = sym_vld_i[s] &&
        (((bits_i[ClMaxBits-1:0] ^ sym_code_i[s]) & sym_mask_i[s]) == '0);
  end

  // One-hot to the symbol, its code length and its bit count
  always_comb begin
    sym_o    = '0;
    nbits_o  = '0;
    code_len = '0;
    for (int unsigned s = 0; s < ClSyms; s++) begin
      if (hit[s]) begin
        sym_o    = sym_o | 5'(s);
        nbits_o  = nbits_o | sym_nbits_i[s];
        code_len = code_len | sym_len_i[s];
      end
    end
  end

  // Repeat count from the extra bits that follow the code
  always_comb begin
    extra = 7'(bits_i >> code_len);
    unique case (sym_o)
      SymRepeat: count_o = 8'd3 + 8'(extra[1:0]);
      SymZeros3: count_o = 8'd3 + 8'(extra[2:0]);
      SymZeros11: count_o = 8'd11 + 8'(extra);
      default: count_o = 8'd1;
    endcase
  end

endmodule
