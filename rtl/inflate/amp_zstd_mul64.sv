// amp_zstd_mul64: low 64 bits of a 64 x 64 product plus an addend, in carry-save form.
// Function: the operands are cut into four 16-bit digits (a_i, b_j). Stage 1 registers the
//   ten 16 x 16 partial products with i + j <= 3 (the others fall above bit 63; the four with
//   i + j = 3 are kept to their low 16 bits). Stage 2 places them at weight 16 * (i + j) and
//   reduces them with addend_i (eleven terms, at most eight a column) through five levels of
//   3:2 compressors to two vectors, sum_o and carry_o, whose sum modulo 2**64 is the result.
//   Stage 2 is combinational and holds no carry-propagate add: the caller adds the two
//   vectors (one 64-bit add), in the same cycle or after registering them.
// Latency: sum_o and carry_o hold the product of the operands loaded by en_i, from the next
//   cycle on, with the addend of the current cycle.
// Handshakes: none; en_i loads the partial products (datapath register, no reset).
module amp_zstd_mul64 (
    // Clock
    input  logic        clk_i,
    // Operands, loaded into the partial-product register with en_i
    input  logic        en_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    // Addend of the sum stage, and the result as a sum and a carry vector
    input  logic [63:0] addend_i,
    output logic [63:0] sum_o,
    output logic [63:0] carry_o
);

  localparam int unsigned DigitW = 16;
  localparam int unsigned Digits = 4;
  localparam int unsigned ProdW = 64;

  // A 3:2 compressor on whole vectors: a + b + c = sum + carry (modulo 2**64)
  typedef struct packed {
    logic [ProdW-1:0] sum;
    logic [ProdW-1:0] carry;
  } csa_t;

  // Partial products by digit weight w = i + j
  logic [31:0] pp0_q;
  logic [31:0] pp1_q[2];
  logic [31:0] pp2_q[3];
  logic [15:0] pp3_q[4];

  // The terms at their weights
  logic [ProdW-1:0] t0;
  logic [ProdW-1:0] t1[2];
  logic [ProdW-1:0] t2[3];
  logic [ProdW-1:0] t3[4];

  // Compressor levels
  csa_t l1_a;
  csa_t l1_b;
  csa_t l1_c;
  csa_t l2_a;
  csa_t l2_b;
  csa_t l3_a;
  csa_t l3_b;
  csa_t l4;
  csa_t l5;

  function automatic csa_t csa(logic [ProdW-1:0] a, logic [ProdW-1:0] b, logic [ProdW-1:0] c);
    csa_t r;
    logic [ProdW-1:0] maj;
    maj     = (a & b) | (a & c) | (b & c);
    r.sum   = a ^ b ^ c;
    r.carry = maj << 1;
    return r;
  endfunction

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      pp0_q    <= a_i[0+:DigitW] * b_i[0+:DigitW];
      pp1_q[0] <= a_i[0+:DigitW] * b_i[DigitW+:DigitW];
      pp1_q[1] <= a_i[DigitW+:DigitW] * b_i[0+:DigitW];
      pp2_q[0] <= a_i[0+:DigitW] * b_i[2*DigitW+:DigitW];
      pp2_q[1] <= a_i[DigitW+:DigitW] * b_i[DigitW+:DigitW];
      pp2_q[2] <= a_i[2*DigitW+:DigitW] * b_i[0+:DigitW];
      pp3_q[0] <= 16'(a_i[0+:DigitW] * b_i[3*DigitW+:DigitW]);
      pp3_q[1] <= 16'(a_i[DigitW+:DigitW] * b_i[2*DigitW+:DigitW]);
      pp3_q[2] <= 16'(a_i[2*DigitW+:DigitW] * b_i[DigitW+:DigitW]);
      pp3_q[3] <= 16'(a_i[3*DigitW+:DigitW] * b_i[0+:DigitW]);
    end
  end

  // Terms: weight 0 at bits 0 to 31, weight 1 at 16 to 47, weight 2 at 32 to 63, weight 3 at
  // 48 to 63 (the bits above 63 are dropped)
  always_comb begin
    t0 = {32'h0, pp0_q};
    for (int k = 0; k < 2; k++) t1[k] = {16'h0, pp1_q[k], 16'h0};
    for (int k = 0; k < 3; k++) t2[k] = {pp2_q[k], 32'h0};
    for (int k = 0; k < 4; k++) t3[k] = {pp3_q[k], 48'h0};
  end

  // Reduction: 11 terms to 8, 6, 4, 3 and 2 vectors. Terms of the same span share a
  // compressor first, so that the upper columns (eight terms) lose two terms a level.
  always_comb begin
    l1_a = csa(t3[0], t3[1], t3[2]);
    l1_b = csa(t2[0], t2[1], t2[2]);
    l1_c = csa(t1[0], t1[1], t0);
    l2_a = csa(l1_a.sum, l1_a.carry, t3[3]);
    l2_b = csa(l1_b.sum, l1_b.carry, addend_i);
    l3_a = csa(l2_a.sum, l2_a.carry, l2_b.sum);
    l3_b = csa(l2_b.carry, l1_c.sum, l1_c.carry);
    l4   = csa(l3_a.sum, l3_a.carry, l3_b.sum);
    l5   = csa(l4.sum, l4.carry, l3_b.carry);
  end

  assign sum_o   = l5.sum;
  assign carry_o = l5.carry;

  if (Digits * DigitW != ProdW) begin : gen_check_digits
    $fatal(1, "amp_zstd_mul64: four 16-bit digits make the 64-bit operands");
  end

endmodule
