// amp_match_lane_flat: amp_match_lane with flat ports, for unit synthesis and timing and for
//   integrations that do not use SystemVerilog interfaces.
// Function: instantiates the match-search lane of configuration Config; each interface of
//   amp_match_lane becomes a group of ports named after its signals (seg_*, strm_*, tok_*).
//   The segment command carries only the fields the lane uses: level (default or fast) and
//   prime_len; the stream's user field is not used by the lane and has no port. The debug
//   window's read port of the hash table becomes the win_* ports.
// Latency: none added (wires only).
// Handshakes: those of amp_seg_if, amp_strm_if and amp_tok_if, unchanged.
module amp_match_lane_flat #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned BytesW = $clog2(W + 1),
    localparam int unsigned CountW = $clog2(W + 1),
    localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1),
    localparam int unsigned DropW = $clog2(W + 1),
    localparam int unsigned DbgAddrW = amp_pkg::DbgWinAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Segment command: level and priming bytes
    input  logic                               seg_valid_i,
    output logic                               seg_ready_o,
    input  amp_pkg::amp_level_e                seg_level_i,
    input  logic                [        15:0] seg_prime_len_i,
    // Input bytes, one window a beat (priming bytes first)
    input  logic                               strm_valid_i,
    output logic                               strm_ready_o,
    input  logic                [     W*8-1:0] strm_data_i,
    input  logic                [  BytesW-1:0] strm_bytes_i,
    input  logic                               strm_last_i,
    // Selected tokens
    output logic                               tok_valid_o,
    input  logic                               tok_ready_i,
    output amp_pkg::amp_tok_t   [       W-1:0] tok_o,
    output logic                [  CountW-1:0] tok_count_o,
    output logic                [InBytesW-1:0] tok_in_bytes_o,
    output logic                               tok_last_o,
    // Bank-conflict drops: this cycle's count and the running count (wraps, reset only)
    output logic                [   DropW-1:0] drop_count_o,
    output logic                [        31:0] bank_drops_o,
    // A segment is open or tokens are still in the lane
    output logic                               busy_o,
    // Search-stage stall: an input window waits and the lane has no output credit for it
    output logic                               stall_o,
    // Debug window reads of the hash table (amp_dbg_win_if)
    input  logic                               win_req_valid_i,
    output logic                               win_req_ready_o,
    input  logic                [DbgAddrW-1:0] win_req_addr_i,
    output logic                               win_rsp_valid_o,
    output logic                               win_rsp_err_o,
    output logic                [        31:0] win_rsp_data_o
);

  amp_seg_if seg_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_strm_if #(
      .Bytes(W),
      .UserW(1)
  ) strm_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_tok_if #(
      .N(W)
  ) tok_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_dbg_win_if win_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign win_if.req_valid = win_req_valid_i;
  assign win_req_ready_o  = win_if.req_ready;
  assign win_if.req_addr  = win_req_addr_i;
  assign win_rsp_valid_o  = win_if.rsp_valid;
  assign win_rsp_err_o    = win_if.rsp_err;
  assign win_rsp_data_o   = win_if.rsp_data;

  // Segment command: only the fields the lane uses are driven.
  always_comb begin
    seg_if.seg           = '0;
    seg_if.seg.level     = seg_level_i;
    seg_if.seg.prime_len = seg_prime_len_i;
  end

  assign seg_if.valid   = seg_valid_i;
  assign seg_ready_o    = seg_if.ready;

  assign strm_if.valid  = strm_valid_i;
  assign strm_ready_o   = strm_if.ready;
  assign strm_if.data   = strm_data_i;
  assign strm_if.bytes  = strm_bytes_i;
  assign strm_if.last   = strm_last_i;
  assign strm_if.user   = '0;

  assign tok_valid_o    = tok_if.valid;
  assign tok_if.ready   = tok_ready_i;
  assign tok_o          = tok_if.tok;
  assign tok_count_o    = tok_if.count;
  assign tok_in_bytes_o = tok_if.in_bytes;
  assign tok_last_o     = tok_if.last;

  amp_match_lane #(
      .Config(Config)
  ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seg         (seg_if),
      .strm        (strm_if),
      .tok         (tok_if),
      .drop_count_o(drop_count_o),
      .bank_drops_o(bank_drops_o),
      .busy_o      (busy_o),
      .stall_o     (stall_o),
      .win_hash    (win_if)
  );

endmodule
