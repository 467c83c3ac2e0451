// tb_match_lane: unit-test harness of amp_match_lane with flat ports.
// Function: instantiates the segment, byte-stream and token-stream interfaces and the lane of
//   configuration Config, and connects each interface signal to a flat port so that the cocotb
//   testbench can drive and sample them. The segment command carries only the fields the lane
//   uses (level, prime_len) and seg_len; the other fields are zero.
// Latency: none added (wires only). Handshakes: those of the lane's interfaces, unchanged.
module tb_match_lane #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned BytesW = $clog2(W + 1),
    localparam int unsigned CountW = $clog2(W + 1),
    localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1),
    localparam int unsigned DropW = $clog2(W + 1),
    localparam int unsigned TokVecW = W * amp_pkg::TokW
) (
    // Clock and synchronous active-low reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Segment command
    input  logic                seg_valid_i,
    output logic                seg_ready_o,
    input  logic [         7:0] seg_level_i,
    input  logic [        15:0] seg_prime_len_i,
    input  logic [        31:0] seg_len_i,
    // Input byte stream
    input  logic                strm_valid_i,
    output logic                strm_ready_o,
    input  logic [     W*8-1:0] strm_data_i,
    input  logic [  BytesW-1:0] strm_bytes_i,
    input  logic                strm_last_i,
    input  logic                strm_user_i,
    // Token stream
    output logic                tok_valid_o,
    input  logic                tok_ready_i,
    output logic [ TokVecW-1:0] tok_data_o,
    output logic [  CountW-1:0] tok_count_o,
    output logic [InBytesW-1:0] tok_in_bytes_o,
    output logic                tok_last_o,
    // Bank-conflict drops and status
    output logic [   DropW-1:0] drop_count_o,
    output logic [        31:0] bank_drops_o,
    output logic                busy_o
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

  amp_seg_if seg_if (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  amp_strm_if #(
      .Bytes(W),
      .UserW(1)
  ) strm_if (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  amp_tok_if #(
      .N(W)
  ) tok_if (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  // Segment command: only level, prime_len and seg_len are set.
  always_comb begin
    seg_if.seg           = '0;
    seg_if.seg.level     = amp_pkg::amp_level_e'(seg_level_i);
    seg_if.seg.prime_len = seg_prime_len_i;
    seg_if.seg.seg_len   = seg_len_i;
  end

  assign seg_if.valid   = seg_valid_i;
  assign seg_ready_o    = seg_if.ready;

  assign strm_if.valid  = strm_valid_i;
  assign strm_ready_o   = strm_if.ready;
  assign strm_if.data   = strm_data_i;
  assign strm_if.bytes  = strm_bytes_i;
  assign strm_if.last   = strm_last_i;
  assign strm_if.user   = strm_user_i;

  assign tok_valid_o    = tok_if.valid;
  assign tok_if.ready   = tok_ready_i;
  assign tok_data_o     = tok_if.tok;
  assign tok_count_o    = tok_if.count;
  assign tok_in_bytes_o = tok_if.in_bytes;
  assign tok_last_o     = tok_if.last;

  // The hash table's debug window is not read by these tests.
  amp_dbg_win_if win_if (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  assign win_if.req_valid = 1'b0;
  assign win_if.req_addr  = '0;

  amp_match_lane #(
      .Config(Config)
  ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (dut_rst_n),
      .seg         (seg_if),
      .strm        (strm_if),
      .tok         (tok_if),
      .drop_count_o(drop_count_o),
      .bank_drops_o(bank_drops_o),
      .busy_o      (busy_o),
      .stall_o     (),
      .win_hash    (win_if)
  );

endmodule
