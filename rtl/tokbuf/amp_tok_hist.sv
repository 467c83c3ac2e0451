// amp_tok_hist: literal/length and distance histograms of the token buffer's blocks.
// Function: two sets of counters (block k counts into set k mod 2): 286 literal/length bins
//   and 30 distance bins of CountBits bits each. Up to W tokens a cycle are counted; tokens of
//   one beat that fall in the same bin are merged before the add (the increment of a bin is
//   the number of the beat's tokens in it), so same-bin collisions cost nothing. Each token
//   names its set, so a beat that crosses a block boundary counts into both. A clear of a set
//   (when its block opens) travels with the beats and sets bin 256 (end of block) to 1 and
//   every other bin of the set to 0.
// Read port: rd_addr_i 0..285 reads literal/length bins, 286..315 distance bins of rd_set_i;
//   the count is on rd_data_o the next cycle. A set is undefined until its first clear.
// Pipeline: 1 input register, 2 symbol numbers (Deflate spec., 3.2.5), 3 counters (decode,
//   merge and add). Latency: a beat is counted 3 cycles after in_valid_i.
// Handshakes: none; every in_valid_i beat is counted.
module amp_tok_hist #(
    parameter  int unsigned Config    = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W         = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountBits = $clog2(amp_cfg_pkg::tok_buf_tokens(Config) + 2),
    localparam int unsigned AddrW     = 9
) (
    // Clock and synchronous active-low reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Tokens and their sets
    input  logic                              in_valid_i,
    input  amp_pkg::amp_tok_t [        W-1:0] in_tok_i,
    input  logic              [        W-1:0] in_en_i,
    input  logic              [        W-1:0] in_set_i,
    // Clear of one set (applied before the beat of the same cycle)
    input  logic                              clr_valid_i,
    input  logic                              clr_set_i,
    // Read port
    input  logic                              rd_en_i,
    input  logic                              rd_set_i,
    input  logic              [    AddrW-1:0] rd_addr_i,
    output logic              [CountBits-1:0] rd_data_o
);

  localparam int unsigned LitLenBins = 286;
  localparam int unsigned DistBins = 30;
  localparam int unsigned EobSym = 256;
  localparam int unsigned IncW = $clog2(W + 1);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_tok_hist: unknown Config");
  end

  // Literal/length symbol of a token, and distance symbol of a match.
  function automatic logic [8:0] litlen_sym(input logic is_match, input logic [8:0] len_lit);
    logic [7:0] u;
    int unsigned m;
    if (!is_match) return {1'b0, len_lit[7:0]};
    if (len_lit == 9'(amp_pkg::MatchLenMax)) return 9'd285;
    u = 8'(len_lit - 9'd3);
    if (u < 8'd8) return 9'd257 + 9'(u);
    m = 0;
    for (int unsigned k = 0; k < 8; k++) if (u[k]) m = k;
    return 9'd257 + 9'(4 * (m - 2) + 4) + 9'({u[m-1], u[m-2]});
  endfunction

  function automatic logic [4:0] dist_sym(input logic [15:0] distance);
    logic [14:0] u;
    int unsigned m;
    u = 15'(distance - 16'd1);
    if (u < 15'd4) return 5'(u);
    m = 0;
    for (int unsigned k = 0; k < 15; k++) if (u[k]) m = k;
    return 5'(2 * (m - 1) + 2) + 5'(u[m-1]);
  endfunction

  // Stage 1: input register.
  logic                      st1_valid_q;
  amp_pkg::amp_tok_t [W-1:0] st1_tok_q;
  logic              [W-1:0] st1_en_q;
  logic              [W-1:0] st1_set_q;
  logic                      st1_clr_q;
  logic                      st1_clr_set_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st1_valid_q <= 1'b0;
      st1_clr_q   <= 1'b0;
    end else begin
      st1_valid_q <= in_valid_i;
      st1_clr_q   <= clr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      st1_tok_q <= in_tok_i;
      st1_en_q  <= in_en_i;
      st1_set_q <= in_set_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clr_valid_i) st1_clr_set_q <= clr_set_i;
  end

  // Stage 2: symbol numbers; a token is counted in set s when its enable and set match.
  logic                st2_valid_q;
  logic [W-1:0][  8:0] st2_lsym_q;
  logic [W-1:0][  4:0] st2_dsym_q;
  logic [  1:0][W-1:0] st2_len_en_q;
  logic [  1:0][W-1:0] st2_dist_en_q;
  logic                st2_clr_q;
  logic                st2_clr_set_q;
  logic [W-1:0][  8:0] st2_lsym_d;
  logic [W-1:0][  4:0] st2_dsym_d;
  logic [  1:0][W-1:0] st2_len_en_d;
  logic [  1:0][W-1:0] st2_dist_en_d;

  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      st2_lsym_d[i] = litlen_sym(st1_tok_q[i].is_match, st1_tok_q[i].len_lit);
      st2_dsym_d[i] = dist_sym(st1_tok_q[i].distance);
      for (int unsigned s = 0; s < 2; s++) begin
        st2_len_en_d[s][i]  = st1_valid_q && st1_en_q[i] && (st1_set_q[i] == 1'(s));
        st2_dist_en_d[s][i] = st2_len_en_d[s][i] && st1_tok_q[i].is_match;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st2_valid_q <= 1'b0;
      st2_clr_q   <= 1'b0;
    end else begin
      st2_valid_q <= st1_valid_q;
      st2_clr_q   <= st1_clr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st1_valid_q) begin
      st2_lsym_q    <= st2_lsym_d;
      st2_dsym_q    <= st2_dsym_d;
      st2_len_en_q  <= st2_len_en_d;
      st2_dist_en_q <= st2_dist_en_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st1_clr_q) st2_clr_set_q <= st1_clr_set_q;
  end

  // Stage 3: per bin, the number of the beat's tokens in it (merged increment), then the add.
  // A clear of the set replaces the old count; the beat of the same cycle still counts.
  // Counters are not reset: the clear at the opening of a block defines them before use.
  logic [CountBits-1:0] len_cnt [2][LitLenBins];
  logic [CountBits-1:0] dist_cnt[2][  DistBins];

  for (genvar s = 0; s < 2; s++) begin : gen_set
    logic clr_this;
    assign clr_this = st2_clr_q && (st2_clr_set_q == 1'(s));

    for (genvar b = 0; b < LitLenBins; b++) begin : gen_len_bin
      logic [     IncW-1:0] inc;
      logic [CountBits-1:0] cnt_q;
      logic [CountBits-1:0] cnt_d;
      always_comb begin
        inc = '0;
        for (int unsigned i = 0; i < W; i++) begin
          inc = inc + IncW'(st2_valid_q && st2_len_en_q[s][i] && (st2_lsym_q[i] == 9'(b)));
        end
        cnt_d = (clr_this ? CountBits'(b == EobSym) : cnt_q) + CountBits'(inc);
      end
      always_ff @(posedge clk_i) begin
        if (clr_this || (inc != '0)) cnt_q <= cnt_d;
      end
      assign len_cnt[s][b] = cnt_q;
    end

    for (genvar b = 0; b < DistBins; b++) begin : gen_dist_bin
      logic [     IncW-1:0] inc;
      logic [CountBits-1:0] cnt_q;
      logic [CountBits-1:0] cnt_d;
      always_comb begin
        inc = '0;
        for (int unsigned i = 0; i < W; i++) begin
          inc = inc + IncW'(st2_valid_q && st2_dist_en_q[s][i] && (st2_dsym_q[i] == 5'(b)));
        end
        cnt_d = (clr_this ? '0 : cnt_q) + CountBits'(inc);
      end
      always_ff @(posedge clk_i) begin
        if (clr_this || (inc != '0)) cnt_q <= cnt_d;
      end
      assign dist_cnt[s][b] = cnt_q;
    end
  end

  // Read port.
  logic [CountBits-1:0] rd_data_d;

  always_comb begin
    rd_data_d = '0;
    if (rd_addr_i < AddrW'(LitLenBins)) begin
      rd_data_d = len_cnt[rd_set_i][rd_addr_i];
    end else if (rd_addr_i < AddrW'(LitLenBins + DistBins)) begin
      rd_data_d = dist_cnt[rd_set_i][5'(rd_addr_i-AddrW'(LitLenBins))];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) rd_data_o <= rd_data_d;
  end

endmodule
