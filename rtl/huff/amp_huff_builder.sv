// amp_huff_builder: the Huffman table builder shared by all compression lanes.
// Function: for each block histogram from a lane's token buffer, builds the dynamic
//   literal/length, distance and code-length codes, the exact stored, fixed and dynamic block
//   costs, the coding (dynamic, or the cheapest under huff = auto) and, for a dynamic block,
//   the code table and the header bits after BTYPE (doc/compressed_output.rst).
// Port skeleton: the stages are not yet connected; no histogram is accepted.
// Latency: see doc/units/huffman_builder.rst.
// Handshakes: amp_hist_if and amp_htab_if, AXI-style valid/ready.
module amp_huff_builder #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned K        = amp_cfg_pkg::hist_bins_per_beat(Config)
) (
    // Clock and synchronous active-low reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // Histogram read-out from each lane's token buffer
           amp_hist_if.dst hist  [NumLanes],
    // Code-table result to each lane's encoder
           amp_htab_if.src htab  [NumLanes],
    // A request is being received or is in the pipeline
    output logic           busy_o
);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_huff_builder: unknown Config %0d", Config);
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    logic unused_hist;
    assign hist[l].ready = 1'b0;
    assign unused_hist = ^{clk_i, rst_ni, hist[l].valid, hist[l].freq, hist[l].last, hist[l].mode,
                           hist[l].blk_first, hist[l].blk_bytes, htab[l].ready};
    assign htab[l].valid = 1'b0;
    assign htab[l].kind = amp_pkg::HtabInfo;
    assign htab[l].choice = amp_pkg::HuffDynamic;
    assign htab[l].cost = '0;
    assign htab[l].code_rev = '0;
    assign htab[l].code_len = '0;
    assign htab[l].hdr_bits = '0;
    assign htab[l].hdr_nbits = '0;
    assign htab[l].last = 1'b0;
  end

  assign busy_o = 1'b0;

endmodule
