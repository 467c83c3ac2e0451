// amp_huff_lengths: stage S3 of the Huffman table builder: length limit, code lengths and the
//   canonical first codes of the literal/length and distance codes of one request.
// Function: per code (literal/length, then distance): amp_huff_limit limits the level counts
//   to 15; then the sorted leaves are read from a[m-1] down to a[0], one a cycle, and the
//   first bits[1] get length 1, the next bits[2] length 2 and so on; each length is written
//   to the length buffer at its bin and sum f * len is accumulated. Alongside the walk, the
//   canonical first code of each length (Deflate specification, section 3.2.2) is computed,
//   one length a cycle.
// Latency: per code, limit (2 cycles plus one a step) then max(m, 15) + 3 cycles. The
//   literal/length code starts as soon as its counts arrive, before the distance tree is done.
// Handshakes: in_* and out_* valid/ready; the input is released with the output. sl_rd_* is
//   a RAM read (data the next cycle); len_* a write strobe.
module amp_huff_lengths
  import amp_huff_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // From the tree stage: the literal/length code's level and leaf counts, then the
    // distance code's with the request record (both taken together at the end)
    input  logic                                             in_lit_valid_i,
    input  amp_huff_bits_t                                   in_bits_lit_i,
    input  logic           [CountW-1:0]                      in_m_lit_i,
    input  logic                                             in_dist_valid_i,
    input  amp_huff_req_t                                    in_req_i,
    input  amp_huff_bits_t                                   in_bits_dist_i,
    input  logic           [CountW-1:0]                      in_m_dist_i,
    output logic                                             in_ready_o,
    // Sorted-leaf read: code (0 literal/length, 1 distance) and position
    output logic                                             sl_rd_en_o,
    output logic                                             sl_rd_dist_o,
    output logic           [CountW-1:0]                      sl_rd_idx_o,
    input  logic           [  BinW-1:0]                      sl_rd_sym_i,
    input  logic           [ FreqW-1:0]                      sl_rd_freq_i,
    // Code length of a bin
    output logic                                             len_we_o,
    output logic           [  BinW-1:0]                      len_bin_o,
    output logic           [  LenW-1:0]                      len_val_o,
    // Request to the code stage
    output logic                                             out_valid_o,
    input  logic                                             out_ready_i,
    output amp_huff_req_t                                    out_req_o,
    output logic           [ CostW-1:0]                      out_data_cost_o,
    output logic           [       1:0][MaxLen:1][CodeW-1:0] out_next_code_o,
    // A request is in the stage
    output logic                                             busy_o
);

  typedef enum logic [2:0] {
    StIdle,   // waiting for a request
    StLimit,  // length limit of the current code
    StWalk,   // lengths and first codes
    StDrain,  // last length written, product added
    StOut     // result held until taken
  } state_e;

  state_e                                         state_q;
  state_e                                         state_d;
  logic                                           code_q;  // 0 literal/length, 1 distance
  logic                                           lim_start;
  logic                                           lim_done;
  logic   [ NumDepths-1:0][CountW-1:0]            lim_bits;
  logic                                           lim_busy;
  logic   [      MaxLen:0][CountW-1:0]            lb_q;  // limited level counts
  logic   [    CountW-1:0]                        pos_q;  // next sorted position to read
  logic                                           walk_issue_q;  // positions left to read
  logic   [      LenW-1:0]                        cur_len_q;
  logic   [    CountW-1:0]                        cur_left_q;  // positions left at cur_len_q
  logic   [      LenW-1:0]                        next_len;
  logic   [      LenW-1:0]                        first_len;
  logic   [      LenW-1:0]                        nc_len_q;  // next first code to compute
  logic   [       CodeW:0]                        nc_code_q;
  logic   [       CodeW:0]                        nc_code_d;
  logic                                           nc_busy_q;
  logic   [           1:0][  MaxLen:1][CodeW-1:0] next_code_q;
  logic                                           rd_valid_q;  // read data arrives this cycle
  logic   [      LenW-1:0]                        rd_len_q;
  logic                                           prod_valid_q;
  logic   [FreqW+LenW-1:0]                        prod_q;
  logic   [     CostW-1:0]                        cost_q;
  logic                                           issue;
  logic                                           walk_done;
  logic                                           lim_start_next;

  // The distance code's limit starts when the literal/length walk has drained.
  assign lim_start_next = (state_q == StDrain) && !code_q && !rd_valid_q && !prod_valid_q &&
                          in_dist_valid_i;

  // Limit of the current code.
  amp_huff_limit #(
      .NumDepths(NumDepths),
      .CountW   (CountW),
      .Lmax     (MaxLen)
  ) u_limit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(lim_start),
      .bits_i (lim_start_next ? in_bits_dist_i : in_bits_lit_i),
      .done_o (lim_done),
      .bits_o (lim_bits),
      .busy_o (lim_busy)
  );

  // Shortest and next longer lengths in use (16 levels, a small priority encoder each).
  always_comb begin
    first_len = '0;
    next_len  = '0;
    for (int l = MaxLen; l >= 1; l--) begin
      if (lim_bits[l] != '0) first_len = LenW'(l);
      if (lb_q[l] != '0 && l > int'(cur_len_q)) next_len = LenW'(l);
    end
  end

  always_comb begin
    lim_start = (state_q == StIdle && in_lit_valid_i) || lim_start_next;
    issue     = (state_q == StWalk) && walk_issue_q;
    walk_done = (state_q == StWalk) && !walk_issue_q && !nc_busy_q;
    nc_code_d = (nc_code_q + (CodeW + 1)'(lb_q[nc_len_q-1'b1])) << 1;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (in_lit_valid_i) state_d = StLimit;
      StLimit: if (lim_done) state_d = StWalk;
      StWalk:  if (walk_done) state_d = StDrain;
      StDrain:
      if (!rd_valid_q && !prod_valid_q) begin
        if (code_q) state_d = StOut;
        else if (in_dist_valid_i) state_d = StLimit;
      end
      StOut:   if (out_ready_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      code_q       <= 1'b0;
      walk_issue_q <= 1'b0;
      nc_busy_q    <= 1'b0;
      rd_valid_q   <= 1'b0;
      prod_valid_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      rd_valid_q   <= issue;
      prod_valid_q <= rd_valid_q;
      if (state_q == StOut && out_ready_i) code_q <= 1'b0;
      else if (state_q == StDrain && state_d == StLimit) code_q <= 1'b1;
      if (state_q == StLimit && lim_done) begin
        walk_issue_q <= 1'b1;
        nc_busy_q    <= 1'b1;
      end else begin
        if (issue && pos_q == '0) walk_issue_q <= 1'b0;
        if (nc_busy_q && nc_len_q == LenW'(MaxLen)) nc_busy_q <= 1'b0;
      end
    end
  end

  // Walk: positions from m - 1 down, lengths from the shortest up.
  always_ff @(posedge clk_i) begin
    if (state_q == StLimit && lim_done) begin
      lb_q       <= lim_bits[MaxLen:0];
      pos_q      <= (code_q ? in_m_dist_i : in_m_lit_i) - 1'b1;
      cur_len_q  <= first_len;
      cur_left_q <= lim_bits[first_len];
      nc_len_q   <= LenW'(1);
      nc_code_q  <= '0;
    end else if (state_q == StWalk) begin
      if (issue) begin
        pos_q <= pos_q - 1'b1;
        if (cur_left_q == CountW'(1)) begin
          cur_len_q  <= next_len;
          cur_left_q <= lb_q[next_len];
        end else begin
          cur_left_q <= cur_left_q - 1'b1;
        end
      end
      if (nc_busy_q) begin
        next_code_q[code_q][nc_len_q] <= nc_code_d[CodeW-1:0];
        nc_code_q                     <= nc_code_d;
        nc_len_q                      <= nc_len_q + 1'b1;
      end
    end
  end

  // Read data: length write and its cost product; then the accumulation.
  always_ff @(posedge clk_i) begin
    if (issue) rd_len_q <= cur_len_q;
    if (rd_valid_q) prod_q <= sl_rd_freq_i * rd_len_q;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) cost_q <= '0;
    else if (prod_valid_q) cost_q <= cost_q + CostW'(prod_q);
  end

  assign sl_rd_en_o      = issue;
  assign sl_rd_dist_o    = code_q;
  assign sl_rd_idx_o     = pos_q;
  assign len_we_o        = rd_valid_q;
  assign len_bin_o       = sl_rd_sym_i;
  assign len_val_o       = rd_len_q;
  assign in_ready_o      = (state_q == StOut) && out_ready_i;
  assign out_valid_o     = (state_q == StOut);
  assign out_req_o       = in_req_i;
  assign out_data_cost_o = cost_q;
  assign out_next_code_o = next_code_q;
  assign busy_o          = (state_q != StIdle) || lim_busy;

endmodule
