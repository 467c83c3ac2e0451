// amp_cksum: CRC-32 (gzip spec.) and Adler-32 (zlib spec.) of a byte stream, up to Bytes bytes a
//   cycle, any byte count on any beat.
// Function: each beat's k bytes are moved to the top byte lanes (Bytes-k .. Bytes-1), which
//   makes every lane's contribution independent of k: CRC state' = M**k * state + sum of fixed
//   per-lane matrices (M: one zero byte); Adler s1' = s1 + S, s2' = s2 + k * s1 + WS with
//   S = sum of bytes and WS = sum of (Bytes - lane) * byte, modulo 65521 by folding
//   (2**16 = 15 mod 65521) and one conditional subtraction.
// Pipeline: 1 input register, 2 alignment, 3-4 CRC data term and Adler S/WS in two tree
//   levels, 5 CRC and s1 loop, 6-8 the beat's s2 term (multiply, fold, subtract), 9 s2 loop.
// Latency: crc_o is final 5 cycles and adler_o 9 cycles after the last beat; busy_o is high
//   from in_valid_i until both are final.
// Handshakes: none. Every in_valid_i beat is taken. clear_i discards the beats in flight and
//   sets the initial values; a beat given with clear_i belongs to the new stream. load_i (no
//   beat in flight, not with clear_i) sets the state that continues a stream whose checksums
//   so far are load_crc_i and load_adler_i (unconnected: no load).
module amp_cksum #(
    parameter int unsigned Bytes = 32
) (
    // Clock and synchronous active-low reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Stream control
    input  logic                       clear_i,
    // State load: continue a stream from its checksums so far
    input  logic                       load_i = 1'b0,
    input  logic [               31:0] load_crc_i = 32'h0,
    input  logic [               31:0] load_adler_i = 32'h1,
    // Byte input, packed from bit 0
    input  logic                       in_valid_i,
    input  logic [        Bytes*8-1:0] in_data_i,
    input  logic [$clog2(Bytes+1)-1:0] in_bytes_i,
    // Results
    output logic [               31:0] crc_o,
    output logic [               31:0] adler_o,
    output logic                       busy_o
);

  localparam int unsigned BytesW = $clog2(Bytes + 1);
  localparam int unsigned DataW = Bytes * 8;
  localparam int unsigned GroupBytes = 4;
  localparam int unsigned NumGroups = Bytes / GroupBytes;
  localparam int unsigned NumQuads = Bytes / 4 + 1;
  localparam int unsigned QuadW = $clog2(NumQuads);
  localparam int unsigned NumPowers = (NumQuads > 4) ? NumQuads : 4;
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam int unsigned SumW = 16;  // S <= 32 * 255
  localparam int unsigned WSumW = 20;  // WS <= 255 * 32 * 33 / 2
  localparam int unsigned TermW = 23;  // k * s1 + WS < 33 * 65521 + 2**20
  localparam logic [16:0] AdlerMod = 17'd65521;
  localparam int unsigned NumStages = 8;

  if (Bytes < 4 || Bytes > 32 || (Bytes % 4) != 0) begin : gen_check_bytes
    $fatal(1, "amp_cksum: Bytes must be a multiple of 4 from 4 to 32");
  end

  // ---------------------------------------------------------------------------------------------
  // Constant CRC matrices, as rows: bit o of a product is the XOR of the input bits its row
  // selects.
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] crc_zero_bits(input logic [31:0] state, input int unsigned n);
    logic [31:0] r;
    r = state;
    for (int unsigned i = 0; i < n; i++) begin
      r = (r >> 1) ^ (r[0] ? CrcPoly : 32'h0);
    end
    return r;
  endfunction

  // Data term of a beat: lane j is followed by Bytes-1-j bytes in the same beat.
  function automatic logic [31:0][DataW-1:0] data_rows();
    logic [31:0][DataW-1:0] rows;
    logic [31:0]            col;
    for (int unsigned o = 0; o < 32; o++) rows[o] = '0;
    for (int unsigned j = 0; j < Bytes; j++) begin
      for (int unsigned t = 0; t < 8; t++) begin
        col = crc_zero_bits(32'h1 << t, 8 * (Bytes - j));
        for (int unsigned o = 0; o < 32; o++) rows[o][j*8+t] = col[o];
      end
    end
    return rows;
  endfunction

  // State term: M**(step * idx) for idx = 0 .. count-1.
  function automatic logic [NumPowers-1:0][31:0][31:0] power_rows(input int unsigned step,
                                                                  input int unsigned count);
    logic [NumPowers-1:0][31:0][31:0] rows;
    logic [         31:0]             col;
    for (int unsigned a = 0; a < NumPowers; a++) rows[a] = '0;
    for (int unsigned a = 0; a < count; a++) begin
      for (int unsigned t = 0; t < 32; t++) begin
        col = crc_zero_bits(32'h1 << t, 8 * step * a);
        for (int unsigned o = 0; o < 32; o++) rows[a][o][t] = col[o];
      end
    end
    return rows;
  endfunction

  localparam logic [31:0][DataW-1:0] DataRows = data_rows();
  localparam logic [NumPowers-1:0][31:0][31:0] QuadRows = power_rows(4, NumQuads);
  localparam logic [NumPowers-1:0][31:0][31:0] ByteRows = power_rows(1, 4);

  // ---------------------------------------------------------------------------------------------
  // Stage valids. A clear empties the pipeline; the input stage then takes the beat of the
  // clear cycle.
  // ---------------------------------------------------------------------------------------------
  logic [NumStages:1] vld_q;
  logic [NumStages:1] vld_d;

  always_comb begin
    vld_d = {vld_q[NumStages-1:1], in_valid_i};
    if (clear_i) vld_d = {{(NumStages - 1) {1'b0}}, in_valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vld_q <= '0;
    end else begin
      vld_q <= vld_d;
    end
  end

  // Stage 1: input register, bytes above the count cleared.
  logic [ DataW-1:0] st1_data_q;
  logic [ DataW-1:0] st1_data_d;
  logic [BytesW-1:0] st1_bytes_q;

  always_comb begin
    for (int unsigned j = 0; j < Bytes; j++) begin
      st1_data_d[j*8+:8] = (BytesW'(j) < in_bytes_i) ? in_data_i[j*8+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      st1_data_q  <= st1_data_d;
      st1_bytes_q <= in_bytes_i;
    end
  end

  // Stage 2: bytes moved up by Bytes - k lanes.
  logic [ DataW-1:0] st2_data_q;
  logic [ DataW-1:0] st2_data_d;
  logic [BytesW-1:0] st2_bytes_q;
  logic [BytesW-1:0] st1_shift;

  always_comb begin
    st1_shift  = BytesW'(Bytes) - st1_bytes_q;
    st2_data_d = st1_data_q << {st1_shift, 3'b000};
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[1]) begin
      st2_data_q  <= st2_data_d;
      st2_bytes_q <= st1_bytes_q;
    end
  end

  // Stage 3: per group of four lanes, the CRC data term and the Adler sums.
  logic [NumGroups-1:0][     31:0] st3_crc_q;
  logic [NumGroups-1:0][     31:0] st3_crc_d;
  logic [NumGroups-1:0][ SumW-1:0] st3_sum_q;
  logic [NumGroups-1:0][ SumW-1:0] st3_sum_d;
  logic [NumGroups-1:0][WSumW-1:0] st3_wsum_q;
  logic [NumGroups-1:0][WSumW-1:0] st3_wsum_d;
  logic [   BytesW-1:0]            st3_bytes_q;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned o = 0; o < 32; o++) begin
        st3_crc_d[g][o] = ^(DataRows[o][g*32+:32] & st2_data_q[g*32+:32]);
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      st3_sum_d[g]  = '0;
      st3_wsum_d[g] = '0;
      for (int unsigned i = 0; i < GroupBytes; i++) begin
        st3_sum_d[g] = st3_sum_d[g] + SumW'(st2_data_q[(g*GroupBytes+i)*8+:8]);
        st3_wsum_d[g] = st3_wsum_d[g] + WSumW'(st2_data_q[(g*GroupBytes+i)*8+:8]) *
            WSumW'(Bytes - g * GroupBytes - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[2]) begin
      st3_crc_q   <= st3_crc_d;
      st3_sum_q   <= st3_sum_d;
      st3_wsum_q  <= st3_wsum_d;
      st3_bytes_q <= st2_bytes_q;
    end
  end

  // Stage 4: the groups combined.
  logic [      31:0] st4_crc_q;
  logic [      31:0] st4_crc_d;
  logic [  SumW-1:0] st4_sum_q;
  logic [  SumW-1:0] st4_sum_d;
  logic [ WSumW-1:0] st4_wsum_q;
  logic [ WSumW-1:0] st4_wsum_d;
  logic [BytesW-1:0] st4_bytes_q;

  always_comb begin
    st4_crc_d  = '0;
    st4_sum_d  = '0;
    st4_wsum_d = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      st4_crc_d  = st4_crc_d ^ st3_crc_q[g];
      st4_sum_d  = st4_sum_d + st3_sum_q[g];
      st4_wsum_d = st4_wsum_d + st3_wsum_q[g];
    end
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[3]) begin
      st4_crc_q   <= st4_crc_d;
      st4_sum_q   <= st4_sum_d;
      st4_wsum_q  <= st4_wsum_d;
      st4_bytes_q <= st3_bytes_q;
    end
  end

  // Stage 5, CRC loop: state' = M**(b) * M**(4a) * state + data term, k = 4a + b.
  logic [        31:0]       crc_q;
  logic [        31:0]       crc_d;
  logic [        31:0]       crc_quad;
  logic [   QuadW-1:0]       st4_quad;
  logic [         1:0]       st4_rest;

  // Every power is a constant matrix, so each product is an XOR tree of the state bits; the
  // beat's count selects one product (a multiplexer on the results, not on the matrices, so no
  // table of matrices is built).
  logic [NumQuads-1:0][31:0] quad_prod;
  logic [         3:0][31:0] rest_prod;

  always_comb begin
    st4_quad = QuadW'(st4_bytes_q >> 2);
    st4_rest = st4_bytes_q[1:0];
    for (int unsigned a = 0; a < NumQuads; a++) begin
      for (int unsigned o = 0; o < 32; o++) quad_prod[a][o] = ^(QuadRows[a][o] & crc_q);
    end
    crc_quad = '0;
    for (int unsigned a = 0; a < NumQuads; a++) begin
      if (st4_quad == QuadW'(a)) crc_quad = quad_prod[a];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      for (int unsigned o = 0; o < 32; o++) rest_prod[b][o] = ^(ByteRows[b][o] & crc_quad);
    end
    crc_d = rest_prod[st4_rest] ^ st4_crc_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (clear_i) begin
      crc_q <= CrcInit;
    end else if (load_i) begin
      crc_q <= ~load_crc_i;
    end else if (vld_q[4]) begin
      crc_q <= crc_d;
    end
  end

  // Stage 5, s1 loop: s1 + S below 2 * 65521, so one conditional subtraction reduces it.
  logic [15:0] s1_q;
  logic [15:0] s1_d;
  logic [16:0] s1_sum;

  always_comb begin
    s1_sum = 17'(s1_q) + 17'(st4_sum_q);
    s1_d   = (s1_sum >= AdlerMod) ? 16'(s1_sum - AdlerMod) : s1_sum[15:0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_q <= 16'd1;
    end else if (clear_i) begin
      s1_q <= 16'd1;
    end else if (load_i) begin
      s1_q <= load_adler_i[15:0];
    end else if (vld_q[4]) begin
      s1_q <= s1_d;
    end
  end

  // Stage 5 register of the s2 path: s1 before the beat, WS and k.
  logic [      15:0] st5_s1_q;
  logic [ WSumW-1:0] st5_wsum_q;
  logic [BytesW-1:0] st5_bytes_q;

  always_ff @(posedge clk_i) begin
    if (vld_q[4]) begin
      st5_s1_q    <= s1_q;
      st5_wsum_q  <= st4_wsum_q;
      st5_bytes_q <= st4_bytes_q;
    end
  end

  // Stage 6: term = k * s1 + WS.
  logic [TermW-1:0] st6_term_q;
  logic [TermW-1:0] st6_term_d;

  always_comb begin
    st6_term_d = TermW'(st5_bytes_q) * TermW'(st5_s1_q) + TermW'(st5_wsum_q);
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[5]) st6_term_q <= st6_term_d;
  end

  // Stage 7: fold lo + 15 * hi (below 65536 + 15 * 127).
  logic [16:0] st7_fold_q;
  logic [16:0] st7_fold_d;
  logic [TermW-17:0] st6_hi;

  always_comb begin
    st6_hi     = st6_term_q[TermW-1:16];
    st7_fold_d = 17'(st6_term_q[15:0]) + (17'(st6_hi) << 4) - 17'(st6_hi);
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[6]) st7_fold_q <= st7_fold_d;
  end

  // Stage 8: one conditional subtraction gives the term below 65521.
  logic [15:0] st8_term_q;
  logic [15:0] st8_term_d;
  always_comb begin
    st8_term_d = (st7_fold_q >= AdlerMod) ? 16'(st7_fold_q - AdlerMod) : st7_fold_q[15:0];
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[7]) st8_term_q <= st8_term_d;
  end

  // Stage 9, s2 loop.
  logic [15:0] s2_q;
  logic [15:0] s2_d;
  logic [16:0] s2_sum;

  always_comb begin
    s2_sum = 17'(s2_q) + 17'(st8_term_q);
    s2_d   = (s2_sum >= AdlerMod) ? 16'(s2_sum - AdlerMod) : s2_sum[15:0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_q <= 16'd0;
    end else if (clear_i) begin
      s2_q <= 16'd0;
    end else if (load_i) begin
      s2_q <= load_adler_i[31:16];
    end else if (vld_q[8]) begin
      s2_q <= s2_d;
    end
  end

  assign crc_o   = crc_q ^ 32'hFFFF_FFFF;
  assign adler_o = {s2_q, s1_q};
  assign busy_o  = in_valid_i || (vld_q != '0);

endmodule
