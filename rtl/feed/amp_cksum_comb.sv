// amp_cksum_comb: CRC-32 and Adler-32 of a concatenation A || B from the checksums of A and B
//   and the length n of B (doc/units/checksum.rst, "Checksum combine").
// Function: CRC-32 = (crc(A) * x**(8n) mod P) xor crc(B), the product taken over the set bits
//   of n with the constant T[k] = x**(8 * 2**k), one step of two cycles per bit of n: the
//   carry-less 32x32 product in the first, its reduction mod P in the second;
//   Adler-32: s1 = s1a + s1b - 1, s2 = s2a + s2b + (n mod 65521) * (s1a - 1), modulo 65521 by
//   folding (2**16 = 15 mod 65521) and conditional subtractions, the 16x16 multiply as two
//   16x8 partial products in one stage and their sum in the next.
// Latency: fixed, a request taken in cycle t has res_valid_o high from cycle t + 65.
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

  // One CRC step per bit of n, two cycles a step (product, then reduction).
  localparam int unsigned NumSteps = 32;
  localparam int unsigned StepW = $clog2(NumSteps);
  localparam int unsigned NumCycles = 2 * NumSteps;
  localparam int unsigned CycleW = $clog2(NumCycles);
  // Generator x**32 + ... in normal bit order, without the x**32 term.
  localparam logic [31:0] CrcPolyNormal = 32'h04C1_1DB7;
  localparam logic [16:0] AdlerMod = 17'd65521;
  // Cycle numbers of the Adler-32 pipeline (all before the last CRC step).
  localparam logic [CycleW-1:0] CycLenFold2 = CycleW'(1);
  localparam logic [CycleW-1:0] CycLenSub = CycleW'(2);
  localparam logic [CycleW-1:0] CycMulPart = CycleW'(3);
  localparam logic [CycleW-1:0] CycMulSum = CycleW'(4);
  localparam logic [CycleW-1:0] CycPrdFold1 = CycleW'(5);
  localparam logic [CycleW-1:0] CycPrdFold2 = CycleW'(6);
  localparam logic [CycleW-1:0] CycPrdSub = CycleW'(7);
  localparam logic [CycleW-1:0] CycSum = CycleW'(8);
  localparam logic [CycleW-1:0] CycSub2 = CycleW'(9);
  localparam logic [CycleW-1:0] CycSub1 = CycleW'(10);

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

  // Carry-less product a * b (63 bits).
  function automatic logic [62:0] crc_clmul(input logic [31:0] a, input logic [31:0] b);
    logic [62:0] c;
    c = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        c[i+j] = c[i+j] ^ (a[i] & b[j]);
      end
    end
    return c;
  endfunction

  // c mod P: the terms x**32 .. x**62 replaced by their residues.
  function automatic logic [31:0] crc_reduce(input logic [62:0] c);
    logic [31:0] r;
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
    for (int unsigned k = 1; k < NumSteps; k++) t[k] = crc_reduce(crc_clmul(t[k-1], t[k-1]));
    return t;
  endfunction

  localparam amp_pow_tab_t PowTab = crc_pow_table();

  function automatic logic [31:0] bit_rev32(input logic [31:0] v);
    logic [31:0] r;
    for (int unsigned i = 0; i < 32; i++) r[i] = v[31-i];
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control: cycle_q counts the 64 cycles of a combine; step = cycle_q / 2, and the low bit
  // tells the product cycle (0) from the reduction cycle (1) of a CRC step.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StDone
  } amp_comb_state_e;

  amp_comb_state_e              state_q;
  amp_comb_state_e              state_d;
  logic            [CycleW-1:0] cycle_q;
  logic                         req_fire;
  logic                         run;
  logic                         run_product;
  logic                         run_reduce;

  always_comb begin
    req_ready_o = (state_q == StIdle) && !clear_i;
    req_fire    = req_valid_i && req_ready_o;
    run         = (state_q == StRun);
    run_product = run && !cycle_q[0];
    run_reduce  = run && cycle_q[0];
    res_valid_o = (state_q == StDone);
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (req_fire) state_d = StRun;
      StRun:   if (cycle_q == CycleW'(NumCycles - 1)) state_d = StDone;
      StDone:  if (res_ready_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
    if (clear_i) state_d = StIdle;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cycle_q <= '0;
    end else begin
      state_q <= state_d;
      if (req_fire || clear_i) begin
        cycle_q <= '0;
      end else if (run) begin
        cycle_q <= cycle_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CRC-32: the accumulator (normal bit order) times T[step] when bit step of n is set. The
  // product cycle registers the carry-less product of the accumulator and pow_q (T[step],
  // registered a step ahead, so no table select sits in front of the AND plane); the
  // reduction cycle reduces it mod P and, when len_q's low bit is set, writes it back. len_q
  // shifts right once a step, so the step's bit of n is always its bit 0.
  // ---------------------------------------------------------------------------------------------
  logic [     31:0] len_q;
  logic [     31:0] pow_q;
  logic [     62:0] crc_prod_q;
  logic [     31:0] crc_acc_q;
  logic [     31:0] crc_b_q;
  logic [StepW-1:0] step_next;

  assign step_next = StepW'(cycle_q[CycleW-1:1] + 1'b1);

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      len_q     <= req_len_b_i;
      pow_q     <= PowTab[0];
      crc_b_q   <= req_crc_b_i;
      crc_acc_q <= bit_rev32(req_crc_a_i);
    end else if (run_reduce) begin
      len_q <= len_q >> 1;
      pow_q <= PowTab[step_next];
      if (len_q[0]) begin
        crc_acc_q <= crc_reduce(crc_prod_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_product) begin
      crc_prod_q <= crc_clmul(crc_acc_q, pow_q);
    end
  end

  assign res_crc_o = bit_rev32(crc_acc_q) ^ crc_b_q;

  // ---------------------------------------------------------------------------------------------
  // Adler-32: a register per quantity, each loaded in its cycle
  // ---------------------------------------------------------------------------------------------
  logic [15:0] s2a_q;
  logic [15:0] s2b_q;
  logic [15:0] s1a_m1_q;  // s1a - 1 mod 65521
  logic [19:0] rem_q;  // n mod 65521, folded and reduced in place
  logic [23:0] prod_lo_q;  // rem * (s1a - 1)[7:0]
  logic [23:0] prod_hi_q;  // rem * (s1a - 1)[15:8]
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
      unique case (cycle_q)
        CycLenFold2: rem_q <= fold16(32'(rem_q));
        CycLenSub: begin
          rem_q <= 20'(cond_sub(18'(rem_q), 18'(AdlerMod)));
          s1_q  <= cond_sub(s1_q, 18'(AdlerMod));
        end
        CycMulPart: begin
          prod_lo_q <= 24'(rem_q[15:0]) * 24'(s1a_m1_q[7:0]);
          prod_hi_q <= 24'(rem_q[15:0]) * 24'(s1a_m1_q[15:8]);
          s1_q      <= cond_sub(s1_q, 18'(AdlerMod));
        end
        CycMulSum:   prod_q <= 32'(prod_lo_q) + {prod_hi_q, 8'b0};
        CycPrdFold1: prod_q <= 32'(fold16(prod_q));
        CycPrdFold2: prod_q <= 32'(fold16(prod_q));
        CycPrdSub:   prod_q <= 32'(cond_sub(18'(prod_q), 18'(AdlerMod)));
        CycSum:      s2_q <= 18'(s2a_q) + 18'(s2b_q) + 18'(prod_q);
        CycSub2:     s2_q <= cond_sub(s2_q, 18'(AdlerMod) << 1);
        CycSub1:     s2_q <= cond_sub(s2_q, 18'(AdlerMod));
        default:     ;
      endcase
    end
  end

  assign res_adler_o = {s2_q[15:0], s1_q[15:0]};

  logic unused_adler;
  assign unused_adler = ^{s1_q[17:16], s2_q[17:16]};

endmodule
