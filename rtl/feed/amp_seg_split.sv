// amp_seg_split: arithmetic of the segment scheduler's job layer (doc/units/segment_scheduler.rst).
// Function: three sequential calculators that share nothing.
//   Split: from a job's length N, lanes L and priming p, the segment count
//     n = min(L, max(1, ceil(N / 65536))), or ceil(N / 524288) when N > n * 524288 (sequential
//     segments), and M = ceil((N + (n - 1) * p) / 4096).
//   Start: the first source byte of segment k >= 1: k * 524288 (sequential), or (side by side)
//     4096 * ceil(C_k * M / C_n) - (k - 1) * p with the weights w_i = 9 - n + i,
//     C_k = w_0 + .. + w_{k-1}; the product by a shift-add (one 28-bit add a cycle), the
//     ceiling quotient by a restoring divider (one quotient bit a cycle; no divide operator).
//   Placement: the staging offset floor(cap * s / N) rounded down to 32 bytes, by a shift-add
//     multiply (one 33-bit add a cycle) and a restoring divide (one 33-bit compare and subtract
//     a cycle), 32 cycles each.
// Latency: split 4 cycles from split_start_i to split_done_o; start 2 (sequential) or 38
//   cycles from the taken request to start_valid_o; placement 66 cycles.
// Handshakes: split_start_i is a pulse taken when split_busy_o is low; split results are held
//   until the next start. start_req_* and place_req_* are valid/ready (AXI-style); start_valid_o
//   and place_valid_o are levels until the next request is taken.
module amp_seg_split #(
    parameter int unsigned MaxLanes = 4
) (
    // Clock and synchronous active-low reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Split of one job
    input  logic                          split_start_i,
    input  logic [                  31:0] split_len_i,
    input  logic [$clog2(MaxLanes+1)-1:0] split_lanes_i,
    input  logic [                  15:0] split_prime_i,
    output logic                          split_busy_o,
    output logic                          split_done_o,
    output logic [                  13:0] split_count_o,
    // First source byte of segment k (1 .. n - 1) of the job last split
    input  logic                          start_req_valid_i,
    output logic                          start_req_ready_o,
    input  logic [                  13:0] start_idx_i,
    output logic                          start_valid_o,
    output logic [                  31:0] start_o,
    // Placement offset of one segment start
    input  logic                          place_req_valid_i,
    output logic                          place_req_ready_o,
    input  logic [                  31:0] place_start_i,
    input  logic [                  31:0] place_cap_i,
    input  logic [                  31:0] place_len_i,
    output logic                          place_valid_o,
    output logic [                  31:0] place_offset_o
);

  // M below 2**21: (2**32 + 6 * 32768 + 4095) / 4096.
  localparam int unsigned UnitsW = 21;
  localparam int unsigned LanesW = $clog2(MaxLanes + 1);
  // Weights: w_i = WeightTop + 1 - n + i, so C_k and C_n stay below 2**WeightSumW.
  localparam int unsigned WeightTop = 8;
  localparam int unsigned WeightSumW = 6;
  localparam int unsigned SmallW = 8;  // width of the weight arithmetic on n and k (n <= 7)
  localparam int unsigned ProdW = UnitsW + WeightSumW + 1;
  localparam int unsigned ProdStepW = $clog2(WeightSumW + 1);
  localparam int unsigned DivStepW = $clog2(ProdW + 1);
  localparam logic [32:0] SplitBytes = 33'd65535;
  localparam logic [32:0] MaxSegRound = 33'd524287;
  localparam logic [32:0] AlignRound = 33'd4095;
  localparam int unsigned PlaceSteps = 32;
  localparam int unsigned PlaceStepW = $clog2(PlaceSteps);

  if (MaxLanes < 1 || MaxLanes > 7) begin : gen_check_lanes
    $fatal(1, "amp_seg_split: MaxLanes must be 1 to 7");
  end

  // ---------------------------------------------------------------------------------------------
  // Split
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SpIdle,
    SpCount,
    SpSeq,
    SpUnit
  } amp_split_state_e;

  amp_split_state_e              state_q;
  amp_split_state_e              state_d;
  logic             [      31:0] len_q;
  logic             [      15:0] prime_q;
  logic             [LanesW-1:0] lanes_q;
  logic             [      16:0] ceil64k_q;
  logic             [      13:0] count_q;
  logic                          seq_q;
  logic             [      18:0] prime_sum_q;  // (n - 1) * p
  logic             [UnitsW-1:0] units_q;  // M
  logic                          done_q;
  logic             [      32:0] round_sum;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SpIdle:  if (split_start_i) state_d = SpCount;
      SpCount: state_d = SpSeq;
      SpSeq:   state_d = SpUnit;
      SpUnit:  state_d = SpIdle;
      default: state_d = SpIdle;
    endcase
  end

  assign round_sum = 33'(len_q) + 33'(prime_sum_q) + AlignRound;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SpIdle;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (split_start_i && (state_q == SpIdle)) begin
        done_q <= 1'b0;
      end else if (state_q == SpUnit) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SpIdle: begin
        if (split_start_i) begin
          len_q     <= split_len_i;
          prime_q   <= split_prime_i;
          lanes_q   <= split_lanes_i;
          ceil64k_q <= 17'((33'(split_len_i) + SplitBytes) >> 16);
        end
      end
      // n = min(L, max(1, ceil(N / 65536)))
      SpCount: begin
        if (ceil64k_q <= 17'(lanes_q)) begin
          count_q <= (ceil64k_q == '0) ? 14'd1 : 14'(ceil64k_q);
        end else begin
          count_q <= 14'(lanes_q);
        end
        seq_q <= 1'b0;
      end
      // Sequential segments when N > n * 524288.
      SpSeq: begin
        if (33'(len_q) > (33'(count_q) << 19)) begin
          count_q <= 14'((33'(len_q) + MaxSegRound) >> 19);
          seq_q   <= 1'b1;
        end
        prime_sum_q <= 19'(prime_q) * 19'(count_q[LanesW-1:0] - 1'b1);
      end
      SpUnit:  units_q <= UnitsW'(round_sum >> 12);
      default: ;
    endcase
  end

  always_comb begin
    split_busy_o  = (state_q != SpIdle);
    split_done_o  = done_q;
    split_count_o = count_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Start of segment k: C_k * M by shift-add over the bits of C_k, then the ceiling quotient
  // by C_n (dividend C_k * M + C_n - 1), then times 4096 less (k - 1) * p
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    StIdle,
    StMul,
    StRound,
    StDiv,
    StFix,
    StDone
  } amp_start_state_e;

  amp_start_state_e                  st_state_q;
  amp_start_state_e                  st_state_d;
  logic             [          13:0] st_idx_q;
  logic             [WeightSumW-1:0] st_cum_q;  // C_k, shifted right during the product
  logic             [WeightSumW-1:0] st_total;  // C_n
  logic             [WeightSumW-1:0] st_cum;
  logic             [     ProdW-1:0] st_acc_q;  // product, then dividend and quotient
  logic             [     ProdW-1:0] st_mcand_q;  // M, shifted left during the product
  logic             [  WeightSumW:0] st_rem_q;
  logic             [  WeightSumW:0] st_rem_shift;
  logic             [ ProdStepW-1:0] st_mul_step_q;
  logic             [  DivStepW-1:0] st_div_step_q;
  logic             [          32:0] st_prime_off;
  logic             [          31:0] st_start_q;
  logic                              st_req_fire;
  logic             [    SmallW-1:0] st_k;
  logic             [    SmallW-1:0] st_n;

  // C_k = k * (9 - n) + k * (k - 1) / 2 and C_n = n * (17 - n) / 2: products of two 3-bit
  // numbers (n <= 7).
  always_comb begin
    st_n     = SmallW'(count_q[LanesW-1:0]);
    st_k     = SmallW'(start_idx_i[LanesW-1:0]);
    st_cum   = WeightSumW'(st_k * (SmallW'(WeightTop + 1) - st_n) + ((st_k * (st_k - 1'b1)) >> 1));
    st_total = WeightSumW'((st_n * (SmallW'(2 * WeightTop + 1) - st_n)) >> 1);
  end

  always_comb begin
    start_req_ready_o = (st_state_q == StIdle) || (st_state_q == StDone);
    st_req_fire       = start_req_valid_i && start_req_ready_o;
    st_rem_shift      = {st_rem_q[WeightSumW-1:0], st_acc_q[ProdW-1]};
    st_prime_off      = 33'(prime_q) * 33'(st_idx_q[LanesW-1:0] - 1'b1);
  end

  always_comb begin
    st_state_d = st_state_q;
    unique case (st_state_q)
      StIdle:  if (st_req_fire) st_state_d = seq_q ? StFix : StMul;
      StMul:   if (st_mul_step_q == ProdStepW'(WeightSumW - 1)) st_state_d = StRound;
      StRound: st_state_d = StDiv;
      StDiv:   if (st_div_step_q == DivStepW'(ProdW - 1)) st_state_d = StFix;
      StFix:   st_state_d = StDone;
      StDone:  if (st_req_fire) st_state_d = seq_q ? StFix : StMul;
      default: st_state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_state_q <= StIdle;
    end else begin
      st_state_q <= st_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_req_fire) begin
      st_idx_q      <= start_idx_i;
      st_cum_q      <= st_cum;
      st_acc_q      <= '0;
      st_mcand_q    <= ProdW'(units_q);
      st_mul_step_q <= '0;
    end else begin
      unique case (st_state_q)
        StMul: begin
          if (st_cum_q[0]) st_acc_q <= st_acc_q + st_mcand_q;
          st_cum_q      <= st_cum_q >> 1;
          st_mcand_q    <= st_mcand_q << 1;
          st_mul_step_q <= st_mul_step_q + 1'b1;
        end
        StRound: begin
          st_acc_q      <= st_acc_q + ProdW'(st_total - 1'b1);
          st_rem_q      <= '0;
          st_div_step_q <= '0;
          st_cum_q      <= st_total;
        end
        // Restoring division by C_n (kept in st_cum_q): the partial remainder takes the
        // dividend's next bit each cycle, the quotient bit shifts in at the bottom.
        StDiv: begin
          st_div_step_q <= st_div_step_q + 1'b1;
          if (st_rem_shift >= {1'b0, st_cum_q}) begin
            st_rem_q <= st_rem_shift - {1'b0, st_cum_q};
            st_acc_q <= {st_acc_q[ProdW-2:0], 1'b1};
          end else begin
            st_rem_q <= st_rem_shift;
            st_acc_q <= {st_acc_q[ProdW-2:0], 1'b0};
          end
        end
        StFix: begin
          if (seq_q) begin
            st_start_q <= {st_idx_q[12:0], 19'd0};
          end else begin
            st_start_q <= 32'((33'(st_acc_q) << 12) - st_prime_off);
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    start_valid_o = (st_state_q == StDone);
    start_o       = st_start_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Placement: product cap * s in {hi, lo}, then its quotient by N shifted into lo
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PlIdle,
    PlMul,
    PlDiv,
    PlDone
  } amp_place_state_e;

  amp_place_state_e                  pl_state_q;
  amp_place_state_e                  pl_state_d;
  logic             [PlaceStepW-1:0] pl_step_q;
  logic             [          31:0] pl_cap_q;
  logic             [          31:0] pl_len_q;
  logic             [          32:0] pl_hi_q;
  logic             [          31:0] pl_lo_q;
  logic             [          32:0] pl_sum;
  logic             [          32:0] pl_rem_shift;
  logic                              pl_req_fire;
  logic                              pl_last_step;

  always_comb begin
    place_req_ready_o = (pl_state_q == PlIdle) || (pl_state_q == PlDone);
    pl_req_fire       = place_req_valid_i && place_req_ready_o;
    pl_last_step      = (pl_step_q == PlaceStepW'(PlaceSteps - 1));
    pl_sum            = 33'(pl_hi_q[31:0]) + (pl_lo_q[0] ? 33'(pl_cap_q) : 33'd0);
    pl_rem_shift      = {pl_hi_q[31:0], pl_lo_q[31]};
  end

  always_comb begin
    pl_state_d = pl_state_q;
    unique case (pl_state_q)
      PlIdle:  if (pl_req_fire) pl_state_d = PlMul;
      PlMul:   if (pl_last_step) pl_state_d = PlDiv;
      PlDiv:   if (pl_last_step) pl_state_d = PlDone;
      PlDone:  if (pl_req_fire) pl_state_d = PlMul;
      default: pl_state_d = PlIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pl_state_q <= PlIdle;
      pl_step_q  <= '0;
    end else begin
      pl_state_q <= pl_state_d;
      if (pl_req_fire) begin
        pl_step_q <= '0;
      end else if (pl_state_q == PlMul || pl_state_q == PlDiv) begin
        pl_step_q <= pl_step_q + 1'b1;
      end
    end
  end

  // The product is below cap * N, so its upper half is below N and the quotient fits in 32
  // bits: the divide needs only the 32 steps of the lower half.
  always_ff @(posedge clk_i) begin
    if (pl_req_fire) begin
      pl_cap_q <= place_cap_i;
      pl_len_q <= place_len_i;
      pl_hi_q  <= '0;
      pl_lo_q  <= place_start_i;
    end else if (pl_state_q == PlMul) begin
      pl_hi_q <= {1'b0, pl_sum[32:1]};
      pl_lo_q <= {pl_sum[0], pl_lo_q[31:1]};
    end else if (pl_state_q == PlDiv) begin
      if (pl_rem_shift >= 33'(pl_len_q)) begin
        pl_hi_q <= pl_rem_shift - 33'(pl_len_q);
        pl_lo_q <= {pl_lo_q[30:0], 1'b1};
      end else begin
        pl_hi_q <= pl_rem_shift;
        pl_lo_q <= {pl_lo_q[30:0], 1'b0};
      end
    end
  end

  always_comb begin
    place_valid_o  = (pl_state_q == PlDone);
    place_offset_o = {pl_lo_q[31:5], 5'd0};
  end

  logic unused_split;
  assign unused_split = ^{count_q[13:LanesW], pl_hi_q[32], st_idx_q[13], st_rem_q[WeightSumW]};

endmodule
