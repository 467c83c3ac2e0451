// amp_seg_split: arithmetic of the segment scheduler's job layer (doc/units/segment_scheduler.rst).
// Function: two sequential calculators that share nothing.
//   Split: from a job's length N, lanes L and priming p, the segment count
//     n = min(L, max(1, ceil(N / 65536))), or ceil(N / 524288) when N > n * 524288 (sequential
//     segments), and for side-by-side segments the unit U = 4096 * ceil(M / n) with
//     M = ceil((N + (n - 1) * p) / 4096); ceil(M / n) by a restoring divider, one quotient bit
//     a cycle (no divide operator).
//   Placement: the staging offset floor(cap * s / N) rounded down to 32 bytes, by a shift-add
//     multiply (one 33-bit add a cycle) and a restoring divide (one 33-bit compare and subtract
//     a cycle), 32 cycles each.
// Latency: split 4 + DivBits cycles from split_start_i to split_done_o; placement 66 cycles
//   from the taken request to place_valid_o.
// Handshakes: split_start_i is a pulse taken when split_busy_o is low; split results are held
//   until the next start. place_req_valid_i/place_req_ready_o is AXI-style; place_valid_o is a
//   level until the next request is taken.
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
    output logic                          split_seq_o,
    output logic [                  31:0] split_unit_o,
    // Placement offset of one segment start
    input  logic                          place_req_valid_i,
    output logic                          place_req_ready_o,
    input  logic [                  31:0] place_start_i,
    input  logic [                  31:0] place_cap_i,
    input  logic [                  31:0] place_len_i,
    output logic                          place_valid_o,
    output logic [                  31:0] place_offset_o
);

  // M below 2**21: (2**32 + 3 * 32768 + 4095) / 4096.
  localparam int unsigned DivBits = 21;
  localparam int unsigned DivStepW = $clog2(DivBits + 1);
  localparam int unsigned LanesW = $clog2(MaxLanes + 1);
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
  typedef enum logic [2:0] {
    SpIdle,
    SpCount,
    SpSeq,
    SpUnit,
    SpRound,
    SpDiv
  } amp_split_state_e;

  amp_split_state_e                state_q;
  amp_split_state_e                state_d;
  logic             [        31:0] len_q;
  logic             [        15:0] prime_q;
  logic             [  LanesW-1:0] lanes_q;
  logic             [        16:0] ceil64k_q;
  logic             [        13:0] count_q;
  logic                            seq_q;
  logic             [        18:0] prime_sum_q;  // (n - 1) * p
  logic             [ DivBits-1:0] quot_q;  // dividend, then quotient, shifted in place
  logic             [    LanesW:0] rem_q;
  logic             [DivStepW-1:0] div_step_q;
  logic                            done_q;
  logic             [        32:0] round_sum;
  logic             [    LanesW:0] rem_shift;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SpIdle:  if (split_start_i) state_d = SpCount;
      SpCount: state_d = SpSeq;
      SpSeq:   state_d = seq_q ? SpIdle : SpUnit;
      SpUnit:  state_d = SpRound;
      SpRound: state_d = SpDiv;
      SpDiv:   if (div_step_q == DivStepW'(DivBits - 1)) state_d = SpIdle;
      default: state_d = SpIdle;
    endcase
  end

  // Restoring division by n: the partial remainder takes the dividend's next bit each cycle.
  always_comb begin
    rem_shift = {rem_q[LanesW-1:0], quot_q[DivBits-1]};
    round_sum = 33'(len_q) + 33'(prime_sum_q) + AlignRound;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SpIdle;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (split_start_i && (state_q == SpIdle)) begin
        done_q <= 1'b0;
      end else if ((state_q == SpSeq && seq_q) || (state_q == SpDiv && state_d == SpIdle)) begin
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
      SpUnit:  quot_q <= DivBits'(round_sum >> 12);
      // Dividend M + n - 1 gives the ceiling.
      SpRound: begin
        quot_q     <= quot_q + DivBits'(count_q[LanesW-1:0] - 1'b1);
        rem_q      <= '0;
        div_step_q <= '0;
      end
      SpDiv: begin
        div_step_q <= div_step_q + 1'b1;
        if (rem_shift >= {1'b0, count_q[LanesW-1:0]}) begin
          rem_q  <= rem_shift - {1'b0, count_q[LanesW-1:0]};
          quot_q <= {quot_q[DivBits-2:0], 1'b1};
        end else begin
          rem_q  <= rem_shift;
          quot_q <= {quot_q[DivBits-2:0], 1'b0};
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    split_busy_o  = (state_q != SpIdle);
    split_done_o  = done_q;
    split_count_o = count_q;
    split_seq_o   = seq_q;
    split_unit_o  = seq_q ? 32'd524288 : {quot_q[19:0], 12'd0};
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
  assign unused_split = ^{quot_q[DivBits-1:20], rem_q[LanesW], count_q[13:LanesW], pl_hi_q[32]};

endmodule
