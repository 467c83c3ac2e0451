// amp_huff_codes: stage S4 of the Huffman table builder: code table, run-length coding, the
//   code-length code, the block costs and the choice; two parts serving different requests.
// Function: part A runs amp_huff_rle (code words, run-length symbols, fcl), then hands the
//   request to part B and takes the next one. Part B builds the code-length code
//   (amp_huff_clbuild) and the costs (doc/compressed_output.rst, "Block cost and the auto
//   choice"), in four register stages of at most one 32-bit add each:
//     dynamic = 17 + 3 ncl + sum fcl * cl_len + extra bits of the run-length symbols
//               + sum f * len + X
//     fixed   = 3 + sum f * (fixed length + extra bits)          (from the read-out)
//     stored  = 35 + pad + 8 B + 40 (pieces - 1), pad = (5 - p) mod 8,
//               pieces = max(1, ceil(B / 65535)) from B = q * 65536 + r = q * 65535 + (q + r)
//   Under auto: stored when at most both others, else fixed when at most dynamic, else
//   dynamic; mode dynamic always takes dynamic. Per lane, p (mod 8) restarts at 0 on the
//   segment's first block and advances by the chosen cost, in request order (part B serves
//   requests in order).
// Latency: part A the code walk; part B the code-length code, then 5 cycles.
// Handshakes: in_* valid/ready: part A takes the request when it starts on it (its fields are
//   registered then); its length-buffer slot is released when part A hands the request on to
//   part B (a_done_o marks that cycle; a_lane_o is part A's lane throughout); out_*
//   valid/ready. b_valid_o and b_lane_o show the request held in part B.
module amp_huff_codes
  import amp_huff_pkg::*;
#(
    parameter int unsigned NumLanes = 4,
    parameter int unsigned K        = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    // Request from the lengths stage
    input  logic                                                                   in_valid_i,
    output logic                                                                   in_ready_o,
    input  amp_huff_req_t                                                          in_req_i,
    input  logic          [                  CostW-1:0]                            in_data_cost_i,
    input  logic          [                        1:0][      MaxLen:1][CodeW-1:0] in_next_code_i,
    // Length buffer read
    output logic          [$clog2((NumBins+K-1)/K)-1:0]                            len_rd_word_o,
    input  logic          [                      K-1:0][      LenW-1:0]            len_rd_data_i,
    // Code RAM write
    output logic                                                                   code_we_o,
    output logic          [$clog2((NumBins+K-1)/K)-1:0]                            code_addr_o,
    output logic          [                      K-1:0][CodeW+LenW-1:0]            code_data_o,
    // Run-length RAM write
    output logic                                                                   rle_we_o,
    output logic          [               RleWordW-1:0]                            rle_word_o,
    output logic          [            RleWordSyms-1:0][ RleEntryW-1:0]            rle_data_o,
    // Part A's request lane, part A done with it (its RAM slot is written), part B's request
    output logic          [                  LaneW-1:0]                            a_lane_o,
    output logic                                                                   a_done_o,
    output logic                                                                   b_valid_o,
    output logic          [                  LaneW-1:0]                            b_lane_o,
    // Result to the output stage
    output logic                                                                   out_valid_o,
    input  logic                                                                   out_ready_i,
    output amp_huff_res_t                                                          out_res_o,
    // A request is in the stage
    output logic                                                                   busy_o
);

  if (NumLanes < 1 || NumLanes > (1 << LaneW)) begin : gen_check_lanes
    $fatal(1, "amp_huff_codes: NumLanes must lie in 1 .. %0d", 1 << LaneW);
  end

  localparam int unsigned LaneIdxW = (NumLanes > 1) ? $clog2(NumLanes) : 1;

  typedef enum logic [1:0] {
    AIdle,  // waiting for a request
    ARle,   // code table and run-length symbols
    AHand   // waiting for part B to take the request
  } a_state_e;

  typedef enum logic [1:0] {
    BIdle,  // no request
    BCl,    // code-length code
    BCost,  // cost register stages
    BOut    // result held until taken
  } b_state_e;

  a_state_e                                        a_state_q;
  a_state_e                                        a_state_d;
  b_state_e                                        b_state_q;
  b_state_e                                        b_state_d;
  logic                                            hand;
  logic                                            a_start;
  // Part A's request, registered at its start.
  amp_huff_req_t                                   a_req_q;
  logic               [   CostW-1:0]               a_data_cost_q;
  logic                                            rle_done;
  logic                                            rle_busy;
  logic               [  ClSyms-1:0][ ClFreqW-1:0] fcl;
  logic               [ RleIdxW-1:0]               rle_count;
  logic               [   CostW-1:0]               rle_extra_bits;
  logic                                            cl_done;
  logic                                            cl_busy;
  logic               [  ClSyms-1:0][         2:0] cl_len;
  logic               [  ClSyms-1:0][ClMaxLen-1:0] cl_code_rev;
  logic               [  ClSymW-1:0]               ncl;
  logic               [   CostW-1:0]               cl_cost;
  // Part B's request.
  amp_huff_req_t                                   b_req_q;
  logic               [   CostW-1:0]               b_data_cost_q;
  logic               [ RleIdxW-1:0]               b_rle_count_q;
  logic               [   CostW-1:0]               b_rle_extra_q;
  logic               [         2:0]               cost_step_q;
  logic               [         2:0]               p_q            [NumLanes];
  logic               [         2:0]               p_cur;
  logic               [         2:0]               pad;
  logic               [LaneIdxW-1:0]               lane_idx;
  // Cost pipeline registers.
  logic               [   CostW-1:0]               dyn_hdr_q;
  logic               [   CostW-1:0]               dyn_data_q;
  logic               [   CostW-1:0]               dyn_q;
  logic               [        15:0]               pieces_q;
  logic               [        16:0]               rest_q;
  logic               [   CostW-1:0]               stored_base_q;
  logic               [   CostW-1:0]               stored_q;
  amp_pkg::amp_huff_e                              choice_q;
  logic               [   CostW-1:0]               cost_q;

  // -------------------------------------------------------------------------------------
  // Part A: code table and run-length symbols
  // -------------------------------------------------------------------------------------
  amp_huff_rle #(
      .K(K)
  ) u_rle (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (a_start),
      .nlit_i          (in_req_i.nlit),
      .next_code_i     (in_next_code_i),
      .len_rd_word_o   (len_rd_word_o),
      .len_rd_data_i   (len_rd_data_i),
      .code_we_o       (code_we_o),
      .code_addr_o     (code_addr_o),
      .code_data_o     (code_data_o),
      .rle_we_o        (rle_we_o),
      .rle_word_o      (rle_word_o),
      .rle_data_o      (rle_data_o),
      .done_o          (rle_done),
      .fcl_o           (fcl),
      .rle_count_o     (rle_count),
      .rle_extra_bits_o(rle_extra_bits),
      .busy_o          (rle_busy)
  );

  // The request moves to part B when the walk is done and part B is free.
  assign a_start = (a_state_q == AIdle) && in_valid_i;
  assign hand = (a_state_q == AHand || (a_state_q == ARle && rle_done)) && (b_state_q == BIdle);

  always_ff @(posedge clk_i) begin
    if (a_start) begin
      a_req_q       <= in_req_i;
      a_data_cost_q <= in_data_cost_i;
    end
  end

  always_comb begin
    a_state_d = a_state_q;
    unique case (a_state_q)
      AIdle:   if (in_valid_i) a_state_d = ARle;
      ARle:    if (rle_done) a_state_d = hand ? AIdle : AHand;
      AHand:   if (hand) a_state_d = AIdle;
      default: a_state_d = AIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) a_state_q <= AIdle;
    else a_state_q <= a_state_d;
  end

  // -------------------------------------------------------------------------------------
  // Part B: code-length code, costs and choice
  // -------------------------------------------------------------------------------------
  amp_huff_clbuild u_clbuild (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (hand),
      .fcl_i        (fcl),
      .done_o       (cl_done),
      .cl_len_o     (cl_len),
      .cl_code_rev_o(cl_code_rev),
      .ncl_o        (ncl),
      .cl_cost_o    (cl_cost),
      .busy_o       (cl_busy)
  );

  always_ff @(posedge clk_i) begin
    if (hand) begin
      b_req_q       <= a_req_q;
      b_data_cost_q <= a_data_cost_q;
      b_rle_count_q <= rle_count;
      b_rle_extra_q <= rle_extra_bits;
    end
  end

  always_comb begin
    b_state_d = b_state_q;
    unique case (b_state_q)
      BIdle:   if (hand) b_state_d = BCl;
      BCl:     if (cl_done) b_state_d = BCost;
      BCost:   if (cost_step_q == 3'd4) b_state_d = BOut;
      BOut:    if (out_ready_i) b_state_d = BIdle;
      default: b_state_d = BIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_state_q   <= BIdle;
      cost_step_q <= '0;
    end else begin
      b_state_q <= b_state_d;
      if (b_state_q == BCost) cost_step_q <= cost_step_q + 1'b1;
      else cost_step_q <= '0;
    end
  end

  assign lane_idx = LaneIdxW'(b_req_q.lane);
  assign p_cur    = b_req_q.blk_first ? 3'd0 : p_q[lane_idx];
  // Stored padding: the bits from p + 3 up to the byte boundary, (5 - p) mod 8.
  assign pad      = 3'd5 - p_cur;

  // Cost stages. Step 0: header part of the dynamic cost, data part, stored piece count from
  // B = q * 65536 + r. Step 1: dynamic sum; piece-count correction. Step 2: stored base.
  // Step 3: stored cost. Step 4: choice.
  always_ff @(posedge clk_i) begin
    if (b_state_q == BCost) begin
      unique case (cost_step_q)
        3'd0: begin
          dyn_hdr_q <= CostW'(HdrFixedBits) + CostW'(ncl) * CostW'(3) + cl_cost + b_rle_extra_q;
          dyn_data_q <= b_data_cost_q + b_req_q.extra_bits;
          pieces_q <= b_req_q.blk_bytes[31:16];
          rest_q <= 17'(b_req_q.blk_bytes[15:0]) + 17'(b_req_q.blk_bytes[31:16]);
        end
        3'd1: begin
          dyn_q <= dyn_hdr_q + dyn_data_q;
          if (rest_q >= 17'd65535) begin
            pieces_q <= pieces_q + 1'b1;
            rest_q   <= rest_q - 17'd65535;
          end
        end
        3'd2: begin
          stored_base_q <= CostW'(35) + CostW'(pad) + (b_req_q.blk_bytes << 3);
          if (rest_q != '0) pieces_q <= pieces_q + 1'b1;
        end
        3'd3: begin
          stored_q <= stored_base_q +
                      ((pieces_q == '0) ? '0 : CostW'(pieces_q - 1'b1) * CostW'(40));
        end
        default: begin
          if (b_req_q.lane_dyn) begin
            choice_q <= amp_pkg::HuffDynamic;
            cost_q   <= dyn_q;
          end else if (stored_q <= b_req_q.fixed_cost && stored_q <= dyn_q) begin
            choice_q <= amp_pkg::HuffStored;
            cost_q   <= stored_q;
          end else if (b_req_q.fixed_cost <= dyn_q) begin
            choice_q <= amp_pkg::HuffFixed;
            cost_q   <= b_req_q.fixed_cost;
          end else begin
            choice_q <= amp_pkg::HuffDynamic;
            cost_q   <= dyn_q;
          end
        end
      endcase
    end
  end

  // Bit position of each lane's next block, modulo 8, advanced as the result leaves.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) p_q[l] <= '0;
    end else if (b_state_q == BOut && out_ready_i) begin
      p_q[lane_idx] <= p_cur + cost_q[2:0];
    end
  end

  always_comb begin
    out_res_o.lane        = b_req_q.lane;
    out_res_o.choice      = choice_q;
    out_res_o.cost        = cost_q;
    out_res_o.nlit        = b_req_q.nlit;
    out_res_o.ndist       = b_req_q.ndist;
    out_res_o.ncl         = ncl;
    out_res_o.cl_len      = cl_len;
    out_res_o.cl_code_rev = cl_code_rev;
    out_res_o.rle_count   = b_rle_count_q;
  end

  assign out_valid_o = (b_state_q == BOut);
  assign in_ready_o  = a_start;
  assign a_lane_o    = a_req_q.lane;
  assign a_done_o    = hand;
  assign b_valid_o   = (b_state_q != BIdle);
  assign b_lane_o    = b_req_q.lane;
  assign busy_o      = (a_state_q != AIdle) || (b_state_q != BIdle) || rle_busy || cl_busy;

endmodule
