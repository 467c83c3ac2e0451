// amp_huff_builder_flat: amp_huff_builder with flat ports, for unit synthesis and timing only.
// Function: instantiates the Huffman table builder of configuration Config; each lane's
//   amp_hist_if becomes the hist_* ports and each amp_htab_if the htab_* ports, lane l in
//   element l of every array.
// Latency: none added (wires only).
// Handshakes: those of amp_hist_if and amp_htab_if, unchanged.
module amp_huff_builder_flat #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned K        = amp_cfg_pkg::hist_bins_per_beat(Config)
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Histogram read-out, per lane
    input logic [NumLanes-1:0] hist_valid_i,
    output logic [NumLanes-1:0] hist_ready_o,
    input logic [NumLanes-1:0][K-1:0][amp_pkg::HistFreqW-1:0] hist_freq_i,
    input logic [NumLanes-1:0] hist_last_i,
    input amp_pkg::amp_huff_e [NumLanes-1:0] hist_mode_i,
    input logic [NumLanes-1:0] hist_blk_first_i,
    input logic [NumLanes-1:0][amp_pkg::BlockBytesW-1:0] hist_blk_bytes_i,
    // Code-table results, per lane
    output logic [NumLanes-1:0] htab_valid_o,
    input logic [NumLanes-1:0] htab_ready_i,
    output amp_pkg::amp_htab_kind_e [NumLanes-1:0] htab_kind_o,
    output amp_pkg::amp_huff_e [NumLanes-1:0] htab_choice_o,
    output logic [NumLanes-1:0][amp_pkg::BlockCostW-1:0] htab_cost_o,
    output logic [NumLanes-1:0][K-1:0][amp_pkg::HuffCodeW-1:0] htab_code_rev_o,
    output logic [NumLanes-1:0][K-1:0][amp_pkg::HuffLenW-1:0] htab_code_len_o,
    output logic [NumLanes-1:0][31:0] htab_hdr_bits_o,
    output logic [NumLanes-1:0][5:0] htab_hdr_nbits_o,
    output logic [NumLanes-1:0] htab_last_o,
    // Builder busy
    output logic busy_o
);

  amp_hist_if #(
      .K(K)
  ) hist_if[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_htab_if #(
      .K(K)
  ) htab_if[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    assign hist_if[l].valid     = hist_valid_i[l];
    assign hist_ready_o[l]      = hist_if[l].ready;
    assign hist_if[l].freq      = hist_freq_i[l];
    assign hist_if[l].last      = hist_last_i[l];
    assign hist_if[l].mode      = hist_mode_i[l];
    assign hist_if[l].blk_first = hist_blk_first_i[l];
    assign hist_if[l].blk_bytes = hist_blk_bytes_i[l];

    assign htab_valid_o[l]      = htab_if[l].valid;
    assign htab_if[l].ready     = htab_ready_i[l];
    assign htab_kind_o[l]       = htab_if[l].kind;
    assign htab_choice_o[l]     = htab_if[l].choice;
    assign htab_cost_o[l]       = htab_if[l].cost;
    assign htab_code_rev_o[l]   = htab_if[l].code_rev;
    assign htab_code_len_o[l]   = htab_if[l].code_len;
    assign htab_hdr_bits_o[l]   = htab_if[l].hdr_bits;
    assign htab_hdr_nbits_o[l]  = htab_if[l].hdr_nbits;
    assign htab_last_o[l]       = htab_if[l].last;
  end

  amp_huff_builder #(
      .Config(Config)
  ) u_builder (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hist  (hist_if),
      .htab  (htab_if),
      .busy_o(busy_o)
  );

endmodule
