// tb_cksum_comb: unit-test harness of amp_cksum_comb.
// Function: passes the combine unit's ports through unchanged, so that the bench's build can
//   take the Config parameter that every unit bench is built with (the unit has none).
// Latency: none added (wires only). Handshakes: those of amp_cksum_comb, unchanged.
module tb_cksum_comb #(
    parameter int unsigned Config = 0
) (
    // Clock and synchronous active-low reset
    input  logic        clk_i,
    input  logic        rst_ni,
    // Clear of the combine in progress
    input  logic        clear_i,
    // Request: checksums of A and B, length of B
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  logic [31:0] req_crc_a_i,
    input  logic [31:0] req_adler_a_i,
    input  logic [31:0] req_crc_b_i,
    input  logic [31:0] req_adler_b_i,
    input  logic [31:0] req_len_b_i,
    // Result: checksums of A followed by B
    output logic        res_valid_o,
    input  logic        res_ready_i,
    output logic [31:0] res_crc_o,
    output logic [31:0] res_adler_o
);

  if (Config > 1) begin : gen_config_check
    $fatal(1, "tb_cksum_comb: Config %0d is not a shipped configuration", Config);
  end

  amp_cksum_comb u_comb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_crc_a_i  (req_crc_a_i),
      .req_adler_a_i(req_adler_a_i),
      .req_crc_b_i  (req_crc_b_i),
      .req_adler_b_i(req_adler_b_i),
      .req_len_b_i  (req_len_b_i),
      .res_valid_o  (res_valid_o),
      .res_ready_i  (res_ready_i),
      .res_crc_o    (res_crc_o),
      .res_adler_o  (res_adler_o)
  );

endmodule
