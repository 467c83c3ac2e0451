// tb_huff: unit-test harness of amp_huff_builder with flat ports.
// Function: instantiates one histogram read-out interface and one code-table result interface
//   per compression lane of configuration Config and the builder, and connects every interface
//   signal to a flat port, the lanes packed side by side (lane i in slice i), so that the
//   cocotb testbench can drive and sample them.
// Latency: none added (wires only). Handshakes: those of amp_hist_if and amp_htab_if, unchanged.
module tb_huff #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned K = amp_cfg_pkg::hist_bins_per_beat(Config),
    localparam int unsigned FreqVecW = K * amp_pkg::HistFreqW,
    localparam int unsigned CodeVecW = K * amp_pkg::HuffCodeW,
    localparam int unsigned LenVecW = K * amp_pkg::HuffLenW
) (
    // Clock and synchronous active-low reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Histogram read-out, one per lane
    input  logic [NumLanes-1:0]                           hist_valid_i,
    output logic [NumLanes-1:0]                           hist_ready_o,
    input  logic [NumLanes-1:0][            FreqVecW-1:0] hist_freq_i,
    input  logic [NumLanes-1:0]                           hist_last_i,
    input  logic [NumLanes-1:0][                     7:0] hist_mode_i,
    input  logic [NumLanes-1:0]                           hist_blk_first_i,
    input  logic [NumLanes-1:0][amp_pkg::BlockBytesW-1:0] hist_blk_bytes_i,
    // Code-table results, one per lane
    output logic [NumLanes-1:0]                           htab_valid_o,
    input  logic [NumLanes-1:0]                           htab_ready_i,
    output logic [NumLanes-1:0][                     1:0] htab_kind_o,
    output logic [NumLanes-1:0][                     7:0] htab_choice_o,
    output logic [NumLanes-1:0][ amp_pkg::BlockCostW-1:0] htab_cost_o,
    output logic [NumLanes-1:0][            CodeVecW-1:0] htab_code_rev_o,
    output logic [NumLanes-1:0][             LenVecW-1:0] htab_code_len_o,
    output logic [NumLanes-1:0][                    31:0] htab_hdr_bits_o,
    output logic [NumLanes-1:0][                     5:0] htab_hdr_nbits_o,
    output logic [NumLanes-1:0]                           htab_last_o,
    // Status
    output logic                                          busy_o
);

  // Reset seen by the DUT: held low from time 0 until the testbench has asserted rst_ni at a
  // clock edge. The inputs start from random values, so the simulator may see a clock edge at
  // time 0 with rst_ni high; this keeps that edge inside reset.
  logic tb_armed_q;
  logic dut_rst_n;

  initial tb_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) tb_armed_q <= 1'b1;
  end

  assign dut_rst_n = rst_ni && tb_armed_q;

  amp_hist_if #(
      .K(K)
  ) hist_if[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  amp_htab_if #(
      .K(K)
  ) htab_if[NumLanes] (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    assign hist_if[l].valid     = hist_valid_i[l];
    assign hist_ready_o[l]      = hist_if[l].ready;
    assign hist_if[l].freq      = hist_freq_i[l];
    assign hist_if[l].last      = hist_last_i[l];
    assign hist_if[l].mode      = amp_pkg::amp_huff_e'(hist_mode_i[l]);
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
      .rst_ni(dut_rst_n),
      .hist  (hist_if),
      .htab  (htab_if),
      .busy_o(busy_o)
  );

endmodule
