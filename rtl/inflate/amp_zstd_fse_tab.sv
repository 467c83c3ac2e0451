// amp_zstd_fse_tab: FSE decoding table of one kind, from a table description, a predefined
//   distribution or an RLE symbol ("Zstandard Compression Format", "FSE Table Description",
//   "FSE decoding table", "Default Distributions").
// Function: see doc/units/zstd_tables.rst.
// Latency: see doc/units/zstd_tables.rst (cycle bound).
// Handshakes: start_i (one cycle, idle unit) begins a build; kind_i, mode_i and rle_sym_i are
//   held until done_o or err_o. The description is read from win_i while win_valid_i; adv_o
//   bits are consumed in that cycle. wr_valid_o writes one table cell; done_o or err_o (one
//   cycle) ends the build.
module amp_zstd_fse_tab
  import amp_zstd_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Build request
    input  logic                      start_i,
    input  fse_kind_e                 kind_i,
    input  fse_mode_e                 mode_i,
    input  logic       [ FseSymW-1:0] rle_sym_i,
    // Description bit window (bit 0 the next bit)
    input  logic       [        31:0] win_i,
    input  logic                      win_valid_i,
    input  logic       [         5:0] win_avail_i,
    output logic       [         5:0] adv_o,
    // Table cell writes
    output logic                      wr_valid_o,
    output logic       [FseAddrW-1:0] wr_addr_o,
    output fse_entry_t                wr_entry_o,
    // End of the build
    output logic                      done_o,
    output logic       [ FseLogW-1:0] log_o,
    output logic       [         7:0] desc_bytes_o,
    output logic                      err_o
);

  // Shell: ports only; the build follows.
  assign adv_o        = '0;
  assign wr_valid_o   = 1'b0;
  assign wr_addr_o    = '0;
  assign wr_entry_o   = '0;
  assign done_o       = 1'b0;
  assign log_o        = '0;
  assign desc_bytes_o = '0;
  assign err_o        = 1'b0;

  logic unused_in;
  assign unused_in = ^{clk_i, rst_ni, start_i, kind_i, mode_i, rle_sym_i, win_i, win_valid_i,
                       win_avail_i};

endmodule
