// amp_zstd_xxh_fin: the final steps of XXH64 (seed 0) after the stripes of a stream.
// Function: from the four lane accumulators (streams of 32 bytes or more, long_i) the
//   convergence and the four merges, or PRIME64_5 (shorter streams); then the length, the
//   0 to 31 bytes left after the last stripe (8-byte lanes, one 4-byte word, single bytes, as
//   XXH64 takes them) and the avalanche. One operation at a time: each multiply goes through
//   one amp_zstd_mul64 in three cycles (the issue cycle registers the operands, FnMul loads
//   the partial products, FnWait reduces, adds and writes the result); each add or XOR takes
//   one cycle.
// Latency: start_i to done_o at most 108 cycles (a stream of 32 bytes or more with 31 bytes
//   left: 3 adds, 4 merges of 9, the length, 3 lanes of 10, a word of 7, 3 bytes of 7, the
//   avalanche), 11 for a stream of no bytes.
// Handshakes: start_i (one cycle, idle unit) with acc_i, len_i, rem_i and rem_n_i held until
//   done_o; done_o is a one-cycle pulse with value_o, which holds until the next start.
//   clear_i returns the unit to idle.
module amp_zstd_xxh_fin (
    // Clock and synchronous active-low reset
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    // Stream state after its last stripe
    input  logic               start_i,
    input  logic               long_i,
    input  logic [  3:0][63:0] acc_i,
    input  logic [ 31:0]       len_i,
    input  logic [255:0]       rem_i,
    input  logic [  4:0]       rem_n_i,
    // Result
    output logic               done_o,
    output logic [ 63:0]       value_o
);

  localparam logic [63:0] Prime1 = 64'h9E37_79B1_85EB_CA87;
  localparam logic [63:0] Prime2 = 64'hC2B2_AE3D_27D4_EB4F;
  localparam logic [63:0] Prime3 = 64'h1656_67B1_9E37_79F9;
  localparam logic [63:0] Prime4 = 64'h85EB_CA77_C2B2_AE63;
  localparam logic [63:0] Prime5 = 64'h27D4_EB2F_1656_67C5;

  typedef enum logic [4:0] {
    FnIdle,
    FnConv1,
    FnConv2,
    FnConv3,
    FnMergeA,
    FnMergeB,
    FnMergeC,
    FnLen,
    FnTail,
    FnLaneA,
    FnLaneB,
    FnLaneC,
    FnWordA,
    FnWordB,
    FnByteA,
    FnByteB,
    FnAval1,
    FnAval2,
    FnAval3,
    FnMul,
    FnWait,
    FnDone
  } fin_state_e;

  // Where a multiply's result goes
  typedef enum logic {
    DstT,
    DstH
  } fin_dst_e;

  fin_state_e        state_q;
  fin_state_e        state_d;
  fin_state_e        ret_q;
  fin_state_e        ret_d;
  fin_dst_e          dst_q;
  fin_dst_e          dst_d;
  logic       [ 5:0] inc_q;
  logic       [ 5:0] inc_d;
  logic       [63:0] h_q;
  logic       [63:0] h_d;
  logic              h_en;
  logic       [63:0] t_q;
  logic              t_en;
  logic       [ 1:0] lane_q;
  logic       [ 1:0] lane_d;
  logic       [ 5:0] pos_q;
  logic       [ 5:0] pos_d;
  logic       [ 5:0] left;
  logic       [63:0] rem_word;
  logic              mul_en;
  logic       [63:0] mul_a;
  logic       [63:0] mul_b;
  logic       [63:0] mul_add;
  logic       [63:0] op_a_q;
  logic       [63:0] op_b_q;
  logic       [63:0] op_add_q;
  logic              op_load;
  logic       [63:0] mul_sum;
  logic       [63:0] mul_carry;
  logic       [63:0] mul_prod;
  logic       [63:0] hx;

  function automatic logic [63:0] rotl64(logic [63:0] x, int unsigned s);
    return (x << s) | (x >> (64 - s));
  endfunction

  // Bytes of the rest from the current position (one shift, 5 multiplexer levels)
  always_comb begin
    rem_word = 64'(rem_i >> {pos_q[4:0], 3'b000});
    left     = 6'(rem_n_i) - pos_q;
    hx       = h_q ^ t_q;
  end

  // Next state and the operation of the cycle
  always_comb begin
    state_d = state_q;
    ret_d   = ret_q;
    dst_d   = dst_q;
    inc_d   = inc_q;
    lane_d  = lane_q;
    pos_d   = pos_q;
    h_d     = h_q;
    h_en    = 1'b0;
    mul_en  = 1'b0;
    mul_a   = '0;
    mul_b   = Prime1;
    mul_add = '0;
    unique case (state_q)
      // Waiting for a stream's end
      FnIdle: begin
        if (start_i) begin
          pos_d   = '0;
          lane_d  = '0;
          h_en    = !long_i;
          h_d     = Prime5;
          state_d = long_i ? FnConv1 : FnLen;
        end
      end
      // Convergence of the four accumulators, one add a cycle
      FnConv1: begin
        h_en    = 1'b1;
        h_d     = rotl64(acc_i[0], 1) + rotl64(acc_i[1], 7);
        state_d = FnConv2;
      end
      FnConv2: begin
        h_en    = 1'b1;
        h_d     = h_q + rotl64(acc_i[2], 12);
        state_d = FnConv3;
      end
      FnConv3: begin
        h_en    = 1'b1;
        h_d     = h_q + rotl64(acc_i[3], 18);
        state_d = FnMergeA;
      end
      // Merge of accumulator lane_q: t = acc * PRIME64_2
      FnMergeA: begin
        mul_en  = 1'b1;
        mul_a   = acc_i[lane_q];
        mul_b   = Prime2;
        dst_d   = DstT;
        inc_d   = '0;
        ret_d   = FnMergeB;
        state_d = FnMul;
      end
      // t = rotl(t, 31) * PRIME64_1
      FnMergeB: begin
        mul_en  = 1'b1;
        mul_a   = rotl64(t_q, 31);
        dst_d   = DstT;
        ret_d   = FnMergeC;
        state_d = FnMul;
      end
      // h = (h ^ t) * PRIME64_1 + PRIME64_4
      FnMergeC: begin
        mul_en  = 1'b1;
        mul_a   = hx;
        mul_add = Prime4;
        dst_d   = DstH;
        lane_d  = lane_q + 2'd1;
        ret_d   = (lane_q == 2'd3) ? FnLen : FnMergeA;
        state_d = FnMul;
      end
      // h += length
      FnLen: begin
        h_en    = 1'b1;
        h_d     = h_q + 64'(len_i);
        state_d = FnTail;
      end
      // The bytes left: 8-byte lanes, then a 4-byte word, then single bytes
      FnTail: begin
        if (left >= 6'd8) begin
          state_d = FnLaneA;
        end else if (left >= 6'd4) begin
          state_d = FnWordA;
        end else if (left != 6'd0) begin
          state_d = FnByteA;
        end else begin
          state_d = FnAval1;
        end
      end
      // t = lane * PRIME64_2
      FnLaneA: begin
        mul_en  = 1'b1;
        mul_a   = rem_word;
        mul_b   = Prime2;
        dst_d   = DstT;
        inc_d   = '0;
        ret_d   = FnLaneB;
        state_d = FnMul;
      end
      // t = rotl(t, 31) * PRIME64_1
      FnLaneB: begin
        mul_en  = 1'b1;
        mul_a   = rotl64(t_q, 31);
        dst_d   = DstT;
        ret_d   = FnLaneC;
        state_d = FnMul;
      end
      // h = rotl(h ^ t, 27) * PRIME64_1 + PRIME64_4
      FnLaneC: begin
        mul_en  = 1'b1;
        mul_a   = rotl64(hx, 27);
        mul_add = Prime4;
        dst_d   = DstH;
        inc_d   = 6'd8;
        ret_d   = FnTail;
        state_d = FnMul;
      end
      // t = word * PRIME64_1
      FnWordA: begin
        mul_en  = 1'b1;
        mul_a   = 64'(rem_word[31:0]);
        dst_d   = DstT;
        inc_d   = '0;
        ret_d   = FnWordB;
        state_d = FnMul;
      end
      // h = rotl(h ^ t, 23) * PRIME64_2 + PRIME64_3
      FnWordB: begin
        mul_en  = 1'b1;
        mul_a   = rotl64(hx, 23);
        mul_b   = Prime2;
        mul_add = Prime3;
        dst_d   = DstH;
        inc_d   = 6'd4;
        ret_d   = FnTail;
        state_d = FnMul;
      end
      // t = byte * PRIME64_5
      FnByteA: begin
        mul_en  = 1'b1;
        mul_a   = 64'(rem_word[7:0]);
        mul_b   = Prime5;
        dst_d   = DstT;
        inc_d   = '0;
        ret_d   = FnByteB;
        state_d = FnMul;
      end
      // h = rotl(h ^ t, 11) * PRIME64_1
      FnByteB: begin
        mul_en  = 1'b1;
        mul_a   = rotl64(hx, 11);
        dst_d   = DstH;
        inc_d   = 6'd1;
        ret_d   = FnTail;
        state_d = FnMul;
      end
      // Avalanche: h = (h ^ h >> 33) * PRIME64_2
      FnAval1: begin
        mul_en  = 1'b1;
        mul_a   = h_q ^ (h_q >> 33);
        mul_b   = Prime2;
        dst_d   = DstH;
        inc_d   = '0;
        ret_d   = FnAval2;
        state_d = FnMul;
      end
      // h = (h ^ h >> 29) * PRIME64_3
      FnAval2: begin
        mul_en  = 1'b1;
        mul_a   = h_q ^ (h_q >> 29);
        mul_b   = Prime3;
        dst_d   = DstH;
        ret_d   = FnAval3;
        state_d = FnMul;
      end
      // h ^= h >> 32
      FnAval3: begin
        h_en    = 1'b1;
        h_d     = h_q ^ (h_q >> 32);
        state_d = FnDone;
      end
      // The registered operands load the partial products
      FnMul: begin
        state_d = FnWait;
      end
      // The multiply's result into h or t; the position moves past the bytes used
      FnWait: begin
        h_en    = (dst_q == DstH);
        h_d     = mul_prod;
        pos_d   = pos_q + inc_q;
        state_d = ret_q;
      end
      // Result
      FnDone: begin
        state_d = FnIdle;
      end
      default: state_d = FnIdle;
    endcase
    if (clear_i) state_d = FnIdle;
  end

  assign t_en = (state_q == FnWait) && (dst_q == DstT);

  // Operand register in front of the multiplier: the operand multiplexers (state, rotations,
  // the byte shift of the rest) take the issue cycle, the 16 x 16 multiplies all of FnMul.
  // The addend is used in FnWait; no operation issues before that, so it holds.
  assign op_load = (state_q == FnMul);

  always_ff @(posedge clk_i) begin
    if (mul_en) begin
      op_a_q   <= mul_a;
      op_b_q   <= mul_b;
      op_add_q <= mul_add;
    end
  end

  amp_zstd_mul64 u_mul (
      .clk_i   (clk_i),
      .en_i    (op_load),
      .a_i     (op_a_q),
      .b_i     (op_b_q),
      .addend_i(op_add_q),
      .sum_o   (mul_sum),
      .carry_o (mul_carry)
  );

  assign mul_prod = mul_sum + mul_carry;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= FnIdle;
      ret_q   <= FnIdle;
      dst_q   <= DstT;
      inc_q   <= '0;
      lane_q  <= '0;
      pos_q   <= '0;
    end else begin
      state_q <= state_d;
      ret_q   <= ret_d;
      dst_q   <= dst_d;
      inc_q   <= inc_d;
      lane_q  <= lane_d;
      pos_q   <= pos_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h_en) h_q <= h_d;
    if (t_en) t_q <= mul_prod;
  end

  assign done_o  = (state_q == FnDone);
  assign value_o = h_q;

endmodule
