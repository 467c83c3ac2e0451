// amp_zstd_mul64: low 64 bits of a 64 x 64 product plus an addend, over two stages.
// Function: the operands are cut into four 16-bit digits (a_i, b_j). Stage 1 registers the
//   ten 16 x 16 partial products with i + j <= 3 (the others fall above bit 63; the four with
//   i + j = 3 are kept to their low 16 bits). Stage 2 sums them, each shifted by 16 * (i + j),
//   with addend_i, modulo 2**64: a compressor tree of at most eight terms a column and one
//   64-bit carry-propagate add. Stage 2 is combinational: the caller registers prod_o.
// Latency: prod_o holds the product of the operands loaded by en_i, from the next cycle on,
//   with the addend of the current cycle.
// Handshakes: none; en_i loads the partial products (datapath register, no reset).
module amp_zstd_mul64 (
    // Clock
    input  logic        clk_i,
    // Operands, loaded into the partial-product register with en_i
    input  logic        en_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    // Addend of the sum stage, and the result
    input  logic [63:0] addend_i,
    output logic [63:0] prod_o
);

  localparam int unsigned DigitW = 16;
  localparam int unsigned Digits = 4;

  // Partial products by digit weight w = i + j
  logic [31:0] pp0_q;
  logic [31:0] pp1_q [2];
  logic [31:0] pp2_q [3];
  logic [15:0] pp3_q [4];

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

  // Sum stage: every term placed at its weight, modulo 2**64
  always_comb begin
    logic [63:0] w1;
    logic [63:0] w2;
    logic [63:0] w3;
    w1 = (64'(pp1_q[0]) + 64'(pp1_q[1])) << DigitW;
    w2 = (64'(pp2_q[0]) + 64'(pp2_q[1]) + 64'(pp2_q[2])) << (2 * DigitW);
    w3 = {pp3_q[0] + pp3_q[1] + pp3_q[2] + pp3_q[3], 48'h0};
    prod_o = 64'(pp0_q) + w1 + w2 + w3 + addend_i;
  end

  if (Digits * DigitW != 64) begin : gen_check_digits
    $fatal(1, "amp_zstd_mul64: four 16-bit digits make the 64-bit operands");
  end

endmodule
