// amp_zstd_huf_tab: Huffman decoding table from a list of weights ("Zstandard Compression
//   Format", "Huffman Tree Description", "Huffman decoding table").
// Function: see doc/units/zstd_tables.rst.
// Latency: see doc/units/zstd_tables.rst (cycle bound).
// Handshakes: start_i (one cycle, idle unit) begins a list; weights arrive on w_valid_i /
//   w_ready_o, w_last_i with the last given weight. wr_valid_o writes one table entry;
//   done_o or err_o (one cycle) ends the build.
module amp_zstd_huf_tab
  import amp_zstd_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Build request
    input  logic                        start_i,
    // Weights of symbols 0, 1, 2, ... (the last weight is implied)
    input  logic                        w_valid_i,
    output logic                        w_ready_o,
    input  logic       [HufWeightW-1:0] w_i,
    input  logic                        w_last_i,
    // Table entry writes
    output logic                        wr_valid_o,
    output logic       [  HufAddrW-1:0] wr_addr_o,
    output huf_entry_t                  wr_entry_o,
    // End of the build
    output logic                        done_o,
    output logic       [           3:0] max_bits_o,
    output logic                        err_o
);

  // Shell: ports only; the build follows.
  assign w_ready_o  = 1'b0;
  assign wr_valid_o = 1'b0;
  assign wr_addr_o  = '0;
  assign wr_entry_o = '0;
  assign done_o     = 1'b0;
  assign max_bits_o = '0;
  assign err_o      = 1'b0;

  logic unused_in;
  assign unused_in = ^{clk_i, rst_ni, start_i, w_valid_i, w_i, w_last_i};

endmodule
