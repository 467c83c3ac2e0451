// amp_feeder_flat: amp_feeder with flat ports, for unit synthesis and timing and for
//   integrations that do not use SystemVerilog interfaces.
// Function: instantiates the feeder of configuration Config; each interface port of
//   amp_feeder becomes a group of ports named after its signals: seg_* (amp_seg_if), rd_*
//   (amp_rd_if, requester side), strm_* (amp_strm_if, user[0]: priming) and lit_*
//   (amp_tok_if); the other ports are those of amp_feeder.
// Latency: none added (wires only).
// Handshakes: those of amp_feeder, unchanged.
module amp_feeder_flat #(
    parameter  int unsigned Config     = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W          = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned DataW      = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned DBytesW    = $clog2(DataW / 8 + 1),
    localparam int unsigned LaneBytesW = $clog2(W + 1),
    localparam int unsigned InBytesW   = $clog2(W * amp_pkg::MatchLenMax + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Segment command and abort
    input  logic                                          seg_valid_i,
    output logic                                          seg_ready_o,
    input  amp_pkg::amp_seg_t                             seg_i,
    input  logic                                          abort_i,
    // Read-DMA requester (amp_rd_if): request, data return, cancellation
    output logic                                          rd_req_valid_o,
    input  logic                                          rd_req_ready_i,
    output logic              [amp_cfg_pkg::AxiAddrW-1:0] rd_req_addr_o,
    output logic              [                     31:0] rd_req_len_o,
    input  logic                                          rd_rsp_valid_i,
    output logic                                          rd_rsp_ready_o,
    input  logic              [                DataW-1:0] rd_rsp_data_i,
    input  logic              [              DBytesW-1:0] rd_rsp_bytes_i,
    input  logic                                          rd_rsp_last_i,
    input  logic              [                      1:0] rd_rsp_err_i,
    output logic                                          rd_abort_o,
    input  logic                                          rd_idle_i,
    // Lane bytes to the match-search lane (amp_strm_if, W bytes, user[0]: priming)
    output logic                                          strm_valid_o,
    input  logic                                          strm_ready_i,
    output logic              [                  W*8-1:0] strm_data_o,
    output logic              [           LaneBytesW-1:0] strm_bytes_o,
    output logic                                          strm_last_o,
    output logic                                          strm_user_o,
    // Literal tokens of a stored segment (amp_tok_if, W tokens)
    output logic                                          lit_valid_o,
    input  logic                                          lit_ready_i,
    output amp_pkg::amp_tok_t [                    W-1:0] lit_tok_o,
    output logic              [           LaneBytesW-1:0] lit_count_o,
    output logic              [             InBytesW-1:0] lit_in_bytes_o,
    output logic                                          lit_last_o,
    // Segment status
    output logic                                          done_o,
    output amp_pkg::amp_err_e                             done_err_o,
    output logic              [                     31:0] crc_o,
    output logic              [                     31:0] adler_o,
    output logic              [                     31:0] bytes_o,
    output logic                                          busy_o
);

  amp_seg_if seg_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_rd_if #(
      .DataW(DataW),
      .AddrW(amp_cfg_pkg::AxiAddrW),
      .LenW (32)
  ) rd_if (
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
  ) lit_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign seg_if.valid    = seg_valid_i;
  assign seg_ready_o     = seg_if.ready;
  assign seg_if.seg      = seg_i;

  assign rd_req_valid_o  = rd_if.req_valid;
  assign rd_if.req_ready = rd_req_ready_i;
  assign rd_req_addr_o   = rd_if.req_addr;
  assign rd_req_len_o    = rd_if.req_len;
  assign rd_if.rsp_valid = rd_rsp_valid_i;
  assign rd_rsp_ready_o  = rd_if.rsp_ready;
  assign rd_if.rsp_data  = rd_rsp_data_i;
  assign rd_if.rsp_bytes = rd_rsp_bytes_i;
  assign rd_if.rsp_last  = rd_rsp_last_i;
  assign rd_if.rsp_err   = rd_rsp_err_i;
  assign rd_abort_o      = rd_if.abort;
  assign rd_if.idle      = rd_idle_i;

  assign strm_valid_o    = strm_if.valid;
  assign strm_if.ready   = strm_ready_i;
  assign strm_data_o     = strm_if.data;
  assign strm_bytes_o    = strm_if.bytes;
  assign strm_last_o     = strm_if.last;
  assign strm_user_o     = strm_if.user[0];

  assign lit_valid_o     = lit_if.valid;
  assign lit_if.ready    = lit_ready_i;
  assign lit_tok_o       = lit_if.tok;
  assign lit_count_o     = lit_if.count;
  assign lit_in_bytes_o  = lit_if.in_bytes;
  assign lit_last_o      = lit_if.last;

  amp_feeder #(
      .Config(Config)
  ) u_feeder (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .seg       (seg_if),
      .abort_i   (abort_i),
      .rd        (rd_if),
      .strm      (strm_if),
      .lit       (lit_if),
      .done_o    (done_o),
      .done_err_o(done_err_o),
      .crc_o     (crc_o),
      .adler_o   (adler_o),
      .bytes_o   (bytes_o),
      .busy_o    (busy_o)
  );

endmodule
