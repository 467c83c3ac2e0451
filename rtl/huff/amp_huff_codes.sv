// amp_huff_codes: stage S4 of the Huffman table builder: code table, run-length coding, the
//   code-length code, the three block costs and the choice.
// Function: amp_huff_rle writes the request's code words and run-length symbols and counts
//   fcl; amp_huff_clbuild then builds the code-length code. The costs
//   (doc/compressed_output.rst, "Block cost and the auto choice"), in four register stages of
//   at most one 32-bit add each:
//     dynamic = 17 + 3 ncl + sum fcl * cl_len + extra bits of the run-length symbols
//               + sum f * len + X
//     fixed   = 3 + sum f * (fixed length + extra bits)          (from the read-out)
//     stored  = 35 + pad + 8 B + 40 (pieces - 1), pad = (5 - p) mod 8,
//               pieces = max(1, ceil(B / 65535)) from B = q * 65536 + r = q * 65535 + (q + r)
//   Under auto: stored when at most both others, else fixed when at most dynamic, else
//   dynamic; mode dynamic always takes dynamic. Per lane, p (mod 8) restarts at 0 on the
//   segment's first block and advances by the chosen cost, in request order.
// Latency: code walk, then the code-length code, then 5 cycles.
// Handshakes: in_* and out_* valid/ready; the input (and the length-buffer slot) is released
//   with the output.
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

  typedef enum logic [2:0] {
    StIdle,  // waiting for a request
    StRle,   // code table and run-length symbols
    StCl,    // code-length code
    StCost,  // cost register stages
    StOut    // result held until taken
  } state_e;

  state_e                                          state_q;
  state_e                                          state_d;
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

  amp_huff_rle #(
      .K(K)
  ) u_rle (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (state_q == StIdle && in_valid_i),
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

  amp_huff_clbuild u_clbuild (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (state_q == StRle && rle_done),
      .fcl_i        (fcl),
      .done_o       (cl_done),
      .cl_len_o     (cl_len),
      .cl_code_rev_o(cl_code_rev),
      .ncl_o        (ncl),
      .cl_cost_o    (cl_cost),
      .busy_o       (cl_busy)
  );

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (in_valid_i) state_d = StRle;
      StRle:   if (rle_done) state_d = StCl;
      StCl:    if (cl_done) state_d = StCost;
      StCost:  if (cost_step_q == 3'd4) state_d = StOut;
      StOut:   if (out_ready_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      cost_step_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StCost) cost_step_q <= cost_step_q + 1'b1;
      else cost_step_q <= '0;
    end
  end

  assign lane_idx = LaneIdxW'(in_req_i.lane);
  assign p_cur    = in_req_i.blk_first ? 3'd0 : p_q[lane_idx];
  // Stored padding: the bits from p + 3 up to the byte boundary, (5 - p) mod 8.
  assign pad   = 3'd5 - p_cur;

  // Cost stages. Step 0: header part of the dynamic cost, data part, stored piece count from
  // B = q * 65536 + r. Step 1: dynamic sum; piece-count correction. Step 2: stored base.
  // Step 3: stored cost. Step 4: choice.
  always_ff @(posedge clk_i) begin
    if (state_q == StCost) begin
      unique case (cost_step_q)
        3'd0: begin
          dyn_hdr_q <= CostW'(HdrFixedBits) + CostW'(ncl) * CostW'(3) + cl_cost + rle_extra_bits;
          dyn_data_q <= in_data_cost_i + in_req_i.extra_bits;
          pieces_q <= in_req_i.blk_bytes[31:16];
          rest_q <= 17'(in_req_i.blk_bytes[15:0]) + 17'(in_req_i.blk_bytes[31:16]);
        end
        3'd1: begin
          dyn_q <= dyn_hdr_q + dyn_data_q;
          if (rest_q >= 17'd65535) begin
            pieces_q <= pieces_q + 1'b1;
            rest_q   <= rest_q - 17'd65535;
          end
        end
        3'd2: begin
          stored_base_q <= CostW'(35) + CostW'(pad) + (in_req_i.blk_bytes << 3);
          if (rest_q != '0) pieces_q <= pieces_q + 1'b1;
        end
        3'd3: begin
          stored_q <= stored_base_q +
                      ((pieces_q == '0) ? '0 : CostW'(pieces_q - 1'b1) * CostW'(40));
        end
        default: begin
          if (in_req_i.lane_dyn) begin
            choice_q <= amp_pkg::HuffDynamic;
            cost_q   <= dyn_q;
          end else if (stored_q <= in_req_i.fixed_cost && stored_q <= dyn_q) begin
            choice_q <= amp_pkg::HuffStored;
            cost_q   <= stored_q;
          end else if (in_req_i.fixed_cost <= dyn_q) begin
            choice_q <= amp_pkg::HuffFixed;
            cost_q   <= in_req_i.fixed_cost;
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
    end else if (state_q == StOut && out_ready_i) begin
      p_q[lane_idx] <= p_cur + cost_q[2:0];
    end
  end

  always_comb begin
    out_res_o.lane        = in_req_i.lane;
    out_res_o.choice      = choice_q;
    out_res_o.cost        = cost_q;
    out_res_o.nlit        = in_req_i.nlit;
    out_res_o.ndist       = in_req_i.ndist;
    out_res_o.ncl         = ncl;
    out_res_o.cl_len      = cl_len;
    out_res_o.cl_code_rev = cl_code_rev;
    out_res_o.rle_count   = rle_count;
  end

  assign out_valid_o = (state_q == StOut);
  assign in_ready_o  = (state_q == StOut) && out_ready_i;
  assign busy_o      = (state_q != StIdle) || rle_busy || cl_busy;

endmodule
