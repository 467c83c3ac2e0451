// amp_lane_history: the last WIN bytes of a segment, as words of W bytes in two RAM banks.
// Function: word w (window w mod WIN/W) lives in bank w mod 2 at row w / 2. A write stores one
//   window. A read of word A returns words A and A+1 (modulo WIN/W) side by side, A in the low
//   half, by reading one word from each bank in the same cycle; any W bytes starting inside
//   word A can then be cut from the pair by the reader.
// Latency: read pair valid one cycle after rd_en_i; it holds until the next read. A read and a
//   write of one word in one cycle leave the read word undefined; the reader never reads the
//   word being written (doc/units/match_selector.rst).
// Handshakes: none; one read and one write a cycle.
module amp_lane_history #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned Win = amp_cfg_pkg::window_bytes(Config),
    localparam int unsigned Words = Win / W,
    localparam int unsigned WordW = $clog2(Words),
    localparam int unsigned BankWords = Words / 2,
    localparam int unsigned RowW = WordW - 1
) (
    // Clock and synchronous active-low reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Write port: one window
    input  logic                  wr_en_i,
    input  logic [WordW-1:0]      wr_word_i,
    input  logic [    W-1:0][7:0] wr_data_i,
    // Read port: words A and A+1
    input  logic                  rd_en_i,
    input  logic [WordW-1:0]      rd_word_i,
    output logic [  2*W-1:0][7:0] rd_pair_o
);

  if (Words < 4 || (Words & (Words - 1)) != 0) begin : gen_check_words
    $fatal(1, "amp_lane_history: WIN / W must be a power of two of at least 4");
  end

  logic [WordW-1:0]             rd_word_next;
  logic [ RowW-1:0]             rd_row_even;
  logic [ RowW-1:0]             rd_row_odd;
  logic [      1:0][W-1:0][7:0] bank_rdata;
  logic [      1:0]             bank_we;
  logic                         rd_odd_q;

  // Word A is even: even bank row A/2, odd bank row A/2. Word A is odd: odd bank row A/2, even
  // bank row (A+1)/2.
  always_comb begin
    rd_word_next = rd_word_i + 1'b1;
    rd_row_odd   = rd_word_i[WordW-1:1];
    rd_row_even  = rd_word_i[0] ? rd_word_next[WordW-1:1] : rd_word_i[WordW-1:1];
    bank_we[0]   = wr_en_i && !wr_word_i[0];
    bank_we[1]   = wr_en_i && wr_word_i[0];
  end

  for (genvar k = 0; k < 2; k++) begin : gen_bank
    amp_ram_2p #(
        .Words(BankWords),
        .DataW(W * 8)
    ) u_bank_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i((k == 0) ? rd_row_even : rd_row_odd),
        .rd_data_o(bank_rdata[k]),
        .wr_en_i  (bank_we[k]),
        .wr_addr_i(wr_word_i[WordW-1:1]),
        .wr_data_i(wr_data_i)
    );
  end

  // Which bank holds word A of the last read
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_odd_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_odd_q <= rd_word_i[0];
    end
  end

  assign rd_pair_o = rd_odd_q ? {bank_rdata[0], bank_rdata[1]} : {bank_rdata[1], bank_rdata[0]};

  // Bit 0 of the next word only selects the bank, which is the other one.
  logic unused_next;
  assign unused_next = rd_word_next[0];

endmodule
