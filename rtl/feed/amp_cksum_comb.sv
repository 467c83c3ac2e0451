// amp_cksum_comb: CRC-32 and Adler-32 of a concatenation A || B from the checksums of A and B
//   and the length n of B (doc/units/checksum.rst, "Checksum combine").
// Function: CRC-32 = (crc(A) * x**(8n) mod P) xor crc(B), the product taken over the set bits
//   of n, one carry-less 32x32 product mod P a cycle with the constant T[k] = x**(8 * 2**k);
//   Adler-32: s1 = s1a + s1b - 1, s2 = s2a + s2b + (n mod 65521) * (s1a - 1), modulo 65521 by
//   folding (2**16 = 15 mod 65521) and conditional subtractions, the multiply in its own stage.
// Latency: fixed, a request taken in cycle t has res_valid_o high from cycle t + 33.
// Handshakes: req_valid_i/req_ready_o and res_valid_o/res_ready_i are AXI-style; one combine
//   in flight (req_ready_o only when idle). clear_i returns the unit to idle.
module amp_cksum_comb (
    // Clock and synchronous active-low reset
    input  logic        clk_i,
    input  logic        rst_ni,
    // Drop the combine in progress and a result not yet taken
    input  logic        clear_i,
    // Request: checksums of A and B, length of B in bytes
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  logic [31:0] req_crc_a_i,
    input  logic [31:0] req_adler_a_i,
    input  logic [31:0] req_crc_b_i,
    input  logic [31:0] req_adler_b_i,
    input  logic [31:0] req_len_b_i,
    // Result: checksums of A || B, held until taken
    output logic        res_valid_o,
    input  logic        res_ready_i,
    output logic [31:0] res_crc_o,
    output logic [31:0] res_adler_o
);

  localparam int unsigned NumSteps = 32;
  localparam int unsigned StepW = $clog2(NumSteps);
  // Generator x**32 + ... in normal bit order, without the x**32 term.
  localparam logic [31:0] CrcPolyNormal = 32'h04C1_1DB7;
  localparam logic [16:0] AdlerMod = 17'd65521;
  // Step numbers of the Adler-32 pipeline (all before the last CRC step).
  localparam logic [StepW-1:0] StepLenFold2 = StepW'(1);
  localparam logic [StepW-1:0] StepLenSub = StepW'(2);
  localparam logic [StepW-1:0] StepMul = StepW'(3);
  localparam logic [StepW-1:0] StepPrdFold1 = StepW'(4);
  localparam logic [StepW-1:0] StepPrdFold2 = StepW'(5);
  localparam logic [StepW-1:0] StepPrdSub = StepW'(6);
  localparam logic [StepW-1:0] StepSum = StepW'(7);
  localparam logic [StepW-1:0] StepSub2 = StepW'(8);
  localparam logic [StepW-1:0] StepSub1 = StepW'(9);

  // ---------------------------------------------------------------------------------------------
  // Constant functions, normal bit order (bit i is the coefficient of x**i)
  // ---------------------------------------------------------------------------------------------
  // x**m mod P for m = 32 .. 62.
  typedef logic [30:0][31:0] amp_red_tab_t;

  function automatic amp_red_tab_t crc_red_table();
    amp_red_tab_t t;
    logic [31:0] r;
    r = CrcPolyNormal;
    for (int unsigned m = 0; m < 31; m++) begin
      t[m] = r;
      r = {r[30:0], 1'b0} ^ (r[31] ? CrcPolyNormal : 32'h0);
    end
    return t;
  endfunction

  localparam amp_red_tab_t RedTab = crc_red_table();

  // a * b mod P: carry-less product, then the terms x**32 .. x**62 replaced by their residues.
  function automatic logic [31:0] crc_mulmod(input logic [31:0] a, input logic [31:0] b);
    logic [62:0] c;
    logic [31:0] r;
    c = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        c[i+j] = c[i+j] ^ (a[i] & b[j]);
      end
    end
    r = c[31:0];
    for (int unsigned m = 0; m < 31; m++) begin
      r = r ^ (c[32+m] ? RedTab[m] : 32'h0);
    end
    return r;
  endfunction

  typedef logic [NumSteps-1:0][31:0] amp_pow_tab_t;

  // T[k] = x**(8 * 2**k) mod P, by repeated squaring from x**8.
  function automatic amp_pow_tab_t crc_pow_table();
    amp_pow_tab_t t;
    t[0] = 32'h0000_0100;
    for (int unsigned k = 1; k < NumSteps; k++) t[k] = crc_mulmod(t[k-1], t[k-1]);
    return t;
  endfunction

  localparam amp_pow_tab_t PowTab = crc_pow_table();

  function automatic logic [31:0] bit_rev32(input logic [31:0] v);
    logic [31:0] r;
    for (int unsigned i = 0; i < 32; i++) r[i] = v[31-i];
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StDone
  } amp_comb_state_e;

  amp_comb_state_e             state_q;
  amp_comb_state_e             state_d;
  logic            [StepW-1:0] step_q;
  logic                        req_fire;
  logic                        run;

  always_comb begin
    req_ready_o = (state_q == StIdle) && !clear_i;
    req_fire    = req_valid_i && req_ready_o;
    run         = (state_q == StRun);
    res_valid_o = (state_q == StDone);
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (req_fire) state_d = StRun;
      StRun:   if (step_q == StepW'(NumSteps - 1)) state_d = StDone;
      StDone:  if (res_ready_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
    if (clear_i) state_d = StIdle;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      if (req_fire || clear_i) begin
        step_q <= '0;
      end else if (run) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CRC-32: the accumulator (normal bit order) times T[step] when bit step of n is set
  // ---------------------------------------------------------------------------------------------
  logic [31:0] len_q;
  logic [31:0] crc_acc_q;
  logic [31:0] crc_acc_d;
  logic [31:0] crc_b_q;
  logic        crc_acc_en;

  always_comb begin
    crc_acc_d  = crc_mulmod(crc_acc_q, PowTab[step_q]);
    crc_acc_en = run && len_q[step_q];
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      len_q     <= req_len_b_i;
      crc_b_q   <= req_crc_b_i;
      crc_acc_q <= bit_rev32(req_crc_a_i);
    end else if (crc_acc_en) begin
      crc_acc_q <= crc_acc_d;
    end
  end

  assign res_crc_o = bit_rev32(crc_acc_q) ^ crc_b_q;

  // ---------------------------------------------------------------------------------------------
  // Adler-32: a register per quantity, each loaded in its step
  // ---------------------------------------------------------------------------------------------
  logic [15:0] s2a_q;
  logic [15:0] s2b_q;
  logic [15:0] s1a_m1_q;  // s1a - 1 mod 65521
  logic [19:0] rem_q;  // n mod 65521, folded and reduced in place
  logic [31:0] prod_q;  // product, then folded and reduced in place
  logic [17:0] s1_q;  // s1a + s1b + 65520, reduced in place
  logic [17:0] s2_q;  // s2a + s2b + product term, reduced in place

  function automatic logic [19:0] fold16(input logic [31:0] x);
    return 20'(x[15:0]) + 20'(x[31:16]) * 20'd15;
  endfunction

  function automatic logic [17:0] cond_sub(input logic [17:0] x, input logic [17:0] m);
    return (x >= m) ? (x - m) : x;
  endfunction

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      s2a_q    <= req_adler_a_i[31:16];
      s2b_q    <= req_adler_b_i[31:16];
      s1a_m1_q <= (req_adler_a_i[15:0] == '0) ? 16'(AdlerMod - 1'b1) : req_adler_a_i[15:0] - 1'b1;
      rem_q    <= fold16(req_len_b_i);
      s1_q     <= 18'(req_adler_a_i[15:0]) + 18'(req_adler_b_i[15:0]) + 18'(AdlerMod - 1'b1);
    end else if (run) begin
      unique case (step_q)
        StepLenFold2: rem_q <= fold16(32'(rem_q));
        StepLenSub: begin
          rem_q <= 20'(cond_sub(18'(rem_q), 18'(AdlerMod)));
          s1_q  <= cond_sub(s1_q, 18'(AdlerMod));
        end
        StepMul: begin
          prod_q <= 32'(rem_q[15:0]) * 32'(s1a_m1_q);
          s1_q   <= cond_sub(s1_q, 18'(AdlerMod));
        end
        StepPrdFold1: prod_q <= 32'(fold16(prod_q));
        StepPrdFold2: prod_q <= 32'(fold16(prod_q));
        StepPrdSub: prod_q <= 32'(cond_sub(18'(prod_q), 18'(AdlerMod)));
        StepSum: s2_q <= 18'(s2a_q) + 18'(s2b_q) + 18'(prod_q);
        StepSub2: s2_q <= cond_sub(s2_q, 18'(AdlerMod) << 1);
        StepSub1: s2_q <= cond_sub(s2_q, 18'(AdlerMod));
        default: ;
      endcase
    end
  end

  assign res_adler_o = {s2_q[15:0], s1_q[15:0]};

  logic unused_adler;
  assign unused_adler = ^{s1_q[17:16], s2_q[17:16]};

endmodule
