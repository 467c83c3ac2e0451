// amp_zstd_xxh64: XXH64 (seed 0) of a byte stream of up to 16 bytes a cycle.
// Function: an input register; a stripe packer (32-byte register, a beat placed at the fill
//   count by a byte shift; a full stripe leaves, the rest stays); the input multiply of the four
//   8-byte lanes by PRIME64_2 (amp_zstd_mul64: partial products, carry-save reduction into a
//   register, then one 64-bit add); the round loop on u = acc + m (the next stripe's m already
//   added): cycle B loads the partial products of rotl(u, 31) * PRIME64_1, cycle C reduces
//   them with the next stripe's m (or none, for the last round) and adds the two vectors into
//   u; then amp_zstd_xxh_fin.
// Latency: a stripe takes two loop cycles; since a beat holds at most 16 bytes, stripes leave
//   the packer at least two cycles apart and the loop keeps pace (16 bytes a cycle). From
//   final_i with the pipeline empty: the last round (2 cycles) and the finalizer (at most 108).
// Handshakes: in_valid_i beats are all taken (no ready). final_i (one cycle, after the
//   stream's last beat) asks for the value; done_o is a one-cycle pulse with value_o, which
//   holds until the next clear. clear_i (no beat given in that cycle) starts a new stream and
//   drops anything in flight.
module amp_zstd_xxh64 (
    // Clock and synchronous active-low reset
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    // Byte stream, packed from bit 0; in_bytes_i 1 to 16
    input  logic         in_valid_i,
    input  logic [127:0] in_data_i,
    input  logic [  4:0] in_bytes_i,
    // Value of the stream so far
    input  logic         final_i,
    output logic         done_o,
    output logic [ 63:0] value_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned StripeBytes = 32;
  localparam logic [63:0] Prime1 = 64'h9E37_79B1_85EB_CA87;
  localparam logic [63:0] Prime2 = 64'hC2B2_AE3D_27D4_EB4F;
  // Lane start values for seed 0: PRIME64_1 + PRIME64_2, PRIME64_2, 0, -PRIME64_1
  localparam logic [Lanes-1:0][63:0] LaneInit = {
    64'h61C8_864E_7A14_3579, 64'h0000_0000_0000_0000, Prime2, 64'h60EA_27EE_ADC0_B5D6
  };

  // Input register
  logic                   in_v_q;
  logic [    127:0]       in_d_q;
  logic [      4:0]       in_n_q;
  logic [    127:0]       in_mask;
  // Packer
  logic [    255:0]       buf_q;
  logic [    255:0]       buf_d;
  logic [      4:0]       fill_q;
  logic [      4:0]       fill_d;
  logic [     31:0]       len_q;
  logic                   stripe_full;
  logic [    255:0]       stripe_d;
  logic                   st_v_q;
  logic [    255:0]       st_q;
  // Input multiply
  logic                   pp_v_q;
  logic [Lanes-1:0][63:0] m_sum;
  logic [Lanes-1:0][63:0] m_carry;
  logic [Lanes-1:0][63:0] m_sum_q;
  logic [Lanes-1:0][63:0] m_carry_q;
  logic                   mp_v_q;
  logic [Lanes-1:0][63:0] m_q;
  logic                   m_v_q;
  // Round loop
  logic [Lanes-1:0][63:0] u_q;
  logic                   u_v_q;
  logic                   rc_q;
  logic                   rc_m_q;
  logic [Lanes-1:0][63:0] r_sum;
  logic [Lanes-1:0][63:0] r_carry;
  logic [Lanes-1:0][63:0] r_prod;
  logic [Lanes-1:0][63:0] r_add;
  logic                   init_go;
  logic                   b_go;
  logic                   b_with_m;
  logic                   m_take;
  logic                   empty;
  logic                   final_q;
  logic                   fin_started_q;
  logic                   fin_start;
  logic                   fin_long;

  if (StripeBytes != 32 || Lanes * 8 != StripeBytes) begin : gen_check_stripe
    $fatal(1, "amp_zstd_xxh64: XXH64 stripes are four 8-byte lanes");
  end

  // ---------------------------------------------------------------------------------------
  // Input register: bytes above the beat's count are zeroed, so that the packer can OR
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      in_mask[8*b+:8] = (5'(b) < in_bytes_i) ? 8'hFF : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      in_v_q <= 1'b0;
    end else begin
      in_v_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_d_q <= in_data_i & in_mask;
      in_n_q <= in_bytes_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Packer: the beat at byte fill_q of a 48-byte field; 32 bytes or more make a stripe
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic [383:0] cat;
    logic [  5:0] sum;
    cat         = {128'b0, buf_q} | ({256'b0, in_d_q} << {fill_q, 3'b000});
    sum         = 6'(fill_q) + 6'(in_n_q);
    stripe_full = in_v_q && (sum >= 6'(StripeBytes));
    stripe_d    = cat[255:0];
    if (sum >= 6'(StripeBytes)) begin
      buf_d  = {128'b0, cat[383:256]};
      fill_d = 5'(sum - 6'(StripeBytes));
    end else begin
      buf_d  = cat[255:0];
      fill_d = 5'(sum);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      buf_q  <= '0;
      fill_q <= '0;
      len_q  <= '0;
    end else if (in_v_q) begin
      buf_q  <= buf_d;
      fill_q <= fill_d;
      len_q  <= len_q + 32'(in_n_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      st_v_q <= 1'b0;
      pp_v_q <= 1'b0;
      mp_v_q <= 1'b0;
    end else begin
      st_v_q <= stripe_full;
      pp_v_q <= st_v_q;
      mp_v_q <= pp_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stripe_full) st_q <= stripe_d;
  end

  // ---------------------------------------------------------------------------------------
  // Input multiply m = lane * PRIME64_2 (not in a loop) in three stages: partial products
  // (st_v_q loads them), carry-save reduction (pp_v_q loads the two vectors), the 64-bit add
  // (mp_v_q loads m). The round loop's multiplies reduce and add in one cycle (cycle C).
  // ---------------------------------------------------------------------------------------
  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    amp_zstd_mul64 u_m_mul (
        .clk_i   (clk_i),
        .en_i    (st_v_q),
        .a_i     (st_q[64*l+:64]),
        .b_i     (Prime2),
        .addend_i(64'h0),
        .sum_o   (m_sum[l]),
        .carry_o (m_carry[l])
    );

    assign r_add[l] = rc_m_q ? m_q[l] : 64'h0;

    amp_zstd_mul64 u_r_mul (
        .clk_i   (clk_i),
        .en_i    (b_go),
        .a_i     ({u_q[l][32:0], u_q[l][63:33]}),
        .b_i     (Prime1),
        .addend_i(r_add[l]),
        .sum_o   (r_sum[l]),
        .carry_o (r_carry[l])
    );

    assign r_prod[l] = r_sum[l] + r_carry[l];
  end

  always_ff @(posedge clk_i) begin
    if (pp_v_q) begin
      m_sum_q   <= m_sum;
      m_carry_q <= m_carry;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      if (mp_v_q) m_q[l] <= m_sum_q[l] + m_carry_q[l];
    end
  end

  // Loop control. The first stripe's m is added to the start values; each later m starts
  // cycle B of the pending stripe's round and is added in its cycle C; the last round
  // (final_i, everything before it through the loop) adds none.
  always_comb begin
    empty     = !in_v_q && !st_v_q && !pp_v_q && !mp_v_q && !m_v_q;
    init_go   = m_v_q && !u_v_q && !rc_q;
    b_with_m  = m_v_q;
    b_go      = u_v_q && !rc_q && (m_v_q || (final_q && empty));
    m_take    = init_go || (rc_q && rc_m_q);
    fin_long  = rc_q && !rc_m_q;
    fin_start = !fin_started_q && (fin_long || (final_q && empty && !u_v_q && !rc_q));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      m_v_q         <= 1'b0;
      u_v_q         <= 1'b0;
      rc_q          <= 1'b0;
      rc_m_q        <= 1'b0;
      final_q       <= 1'b0;
      fin_started_q <= 1'b0;
    end else begin
      if (mp_v_q) begin
        m_v_q <= 1'b1;
      end else if (m_take) begin
        m_v_q <= 1'b0;
      end
      if (init_go) begin
        u_v_q <= 1'b1;
      end else if (fin_long) begin
        u_v_q <= 1'b0;
      end
      rc_q <= b_go;
      if (b_go) rc_m_q <= b_with_m;
      if (final_i) final_q <= 1'b1;
      if (fin_start) fin_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      if (init_go) begin
        u_q[l] <= LaneInit[l] + m_q[l];
      end else if (rc_q) begin
        u_q[l] <= r_prod[l];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Finalizer: lanes (after the last round they are in u_q), length, bytes left, avalanche
  // ---------------------------------------------------------------------------------------
  amp_zstd_xxh_fin u_fin (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .start_i(fin_start),
      .long_i (fin_long),
      .acc_i  (u_q),
      .len_i  (len_q),
      .rem_i  (buf_q),
      .rem_n_i(fill_q),
      .done_o (done_o),
      .value_o(value_o)
  );

endmodule
