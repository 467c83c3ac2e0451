// amp_lane_hash: multiplicative hash of the W positions of one window.
// Function: for each position p of the window, x = b[p] | b[p+1] << 8 | b[p+2] << 16, with
//   b[p+3] << 24 added when four_i is high (level default), and
//   h = ((x * 0x9E3779B1) mod 2**32) >> (32 - log2(HE)); bank = h mod NB, row = h div NB.
//   hashed_i says which positions are hashed (position + 3 or + 4 <= E, by the caller).
// Latency: two cycles (H1: four byte-by-constant products; H2: their 32-bit sum).
// Handshakes: none; each stage's registers load when a window enters it.
module amp_lane_hash #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config),
    localparam int unsigned HE = amp_cfg_pkg::hash_entries(Config),
    localparam int unsigned BankW = $clog2(NB),
    localparam int unsigned HashW = $clog2(HE),
    localparam int unsigned RowW = HashW - BankW
) (
    // Clock and synchronous active-low reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Window bytes 0 .. W+2 (the next window's first three bytes included); four_i: hash four
    // bytes (level default), else three; hashed_i[p]: position p is hashed (p + 4 <= E with
    // four_i, p + 3 <= E without)
    input  logic                    job_valid_i,
    input  logic                    four_i,
    input  logic [W+2:0][      7:0] bytes_i,
    input  logic [W-1:0]            hashed_i,
    // Hash of every position, two cycles later
    output logic                    job_valid_o,
    output logic [W-1:0]            hashed_o,
    output logic [W-1:0][BankW-1:0] bank_o,
    output logic [W-1:0][ RowW-1:0] row_o
);

  localparam logic [31:0] HashMul = 32'h9E37_79B1;

  if (W < 2 || NB < 2 || HashW <= BankW || HashW > 32) begin : gen_check_params
    $fatal(1, "amp_lane_hash: unsupported W, NB or HE");
  end

  // H1: products of each byte by the constant, cut to the bits that reach bit 31
  logic [W-1:0][31:0] prod0_d;
  logic [W-1:0][23:0] prod1_d;
  logic [W-1:0][15:0] prod2_d;
  logic [W-1:0][ 7:0] prod3_d;
  logic [W-1:0][31:0] prod0_q;
  logic [W-1:0][23:0] prod1_q;
  logic [W-1:0][15:0] prod2_q;
  logic [W-1:0][ 7:0] prod3_q;
  logic [W-1:0]       hashed1_q;
  logic               valid1_q;

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      prod0_d[p] = 32'(bytes_i[p]) * HashMul;
      prod1_d[p] = 24'(32'(bytes_i[p+1]) * HashMul);
      prod2_d[p] = 16'(32'(bytes_i[p+2]) * HashMul);
      prod3_d[p] = four_i ? 8'(32'(bytes_i[p+3]) * HashMul) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= job_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      prod0_q   <= prod0_d;
      prod1_q   <= prod1_d;
      prod2_q   <= prod2_d;
      prod3_q   <= prod3_d;
      hashed1_q <= hashed_i;
    end
  end

  // H2: sum modulo 2**32, top HashW bits split into bank and row
  logic [W-1:0][     31:0] sum_d;
  logic [W-1:0][HashW-1:0] hash_d;
  logic [W-1:0][HashW-1:0] hash_q;
  logic [W-1:0]            hashed2_q;
  logic                    valid2_q;

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      sum_d[p]  = prod0_q[p] + {prod1_q[p], 8'h00} + {prod2_q[p], 16'h0000}
                + {prod3_q[p], 24'h00_0000};
      hash_d[p] = sum_d[p][31-:HashW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      hash_q    <= hash_d;
      hashed2_q <= hashed1_q;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      bank_o[p] = hash_q[p][BankW-1:0];
      row_o[p]  = hash_q[p][HashW-1:BankW];
    end
  end

  assign job_valid_o = valid2_q;
  assign hashed_o    = hashed2_q;

  // Only the top HashW bits of each sum are used.
  logic unused_sum;
  assign unused_sum = ^sum_d;

endmodule
