// amp_tok_buf_flat: amp_tok_buf with flat ports, for unit synthesis and timing and for
//   integrations that do not use SystemVerilog interfaces.
// Function: instantiates the token buffer of configuration Config; each interface port becomes
//   a group of ports named after its signals: seg_* (amp_seg_if), tok_* and lit_* (amp_tok_if),
//   blk_* and row_* (amp_tok_row_if), hist_* (amp_hist_if), dbg_* (amp_dbg_blk_if) and win_*
//   (amp_dbg_win_if); busy_o is amp_tok_buf's.
// Latency: none added (wires only).
// Handshakes: those of amp_tok_buf, unchanged.
module amp_tok_buf_flat #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W        = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned K        = amp_cfg_pkg::hist_bins_per_beat(Config),
    localparam int unsigned CountW   = $clog2(W + 1),
    localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    // Segment command (amp_seg_if)
    input  logic                                                                  seg_valid_i,
    output logic                                                                  seg_ready_o,
    input  amp_pkg::amp_seg_t                                                     seg_i,
    // Tokens of the match-search lane (amp_tok_if)
    input  logic                                                                  tok_valid_i,
    output logic                                                                  tok_ready_o,
    input  amp_pkg::amp_tok_t  [                   W-1:0]                         tok_i,
    input  logic               [              CountW-1:0]                         tok_count_i,
    input  logic               [            InBytesW-1:0]                         tok_in_bytes_i,
    input  logic                                                                  tok_last_i,
    // Literal tokens of a stored segment from the feeder (amp_tok_if)
    input  logic                                                                  lit_valid_i,
    output logic                                                                  lit_ready_o,
    input  amp_pkg::amp_tok_t  [                   W-1:0]                         lit_tok_i,
    input  logic               [              CountW-1:0]                         lit_count_i,
    input  logic               [            InBytesW-1:0]                         lit_in_bytes_i,
    input  logic                                                                  lit_last_i,
    // Block records to the encoder (amp_tok_row_if, blk_*)
    output logic                                                                  blk_valid_o,
    input  logic                                                                  blk_ready_i,
    output logic                                                                  blk_seg_end_o,
    output logic               [amp_pkg::BlockBytesW-1:0]                         blk_bytes_o,
    // Token rows to the encoder (amp_tok_row_if, row_*)
    output logic                                                                  row_valid_o,
    input  logic                                                                  row_ready_i,
    output amp_pkg::amp_tok_t  [                   W-1:0]                         row_tok_o,
    output logic               [              CountW-1:0]                         row_count_o,
    output logic                                                                  row_blk_end_o,
    output logic                                                                  row_seg_end_o,
    // Histogram read-out (amp_hist_if, K bins a beat)
    output logic                                                                  hist_valid_o,
    input  logic                                                                  hist_ready_i,
    output logic               [                   K-1:0][amp_pkg::HistFreqW-1:0] hist_freq_o,
    output logic                                                                  hist_last_o,
    output amp_pkg::amp_huff_e                                                    hist_mode_o,
    output logic                                                                  hist_blk_first_o,
    output logic               [amp_pkg::BlockBytesW-1:0]                         hist_blk_bytes_o,
    // Block-boundary hold and step (amp_dbg_blk_if)
    input  logic                                                                  dbg_hold_i,
    input  logic                                                                  dbg_step_i,
    output logic                                                                  dbg_held_o,
    output logic                                                                  dbg_busy_o,
    // Debug window on the histograms (amp_dbg_win_if)
    input  logic                                                                  win_req_valid_i,
    output logic                                                                  win_req_ready_o,
    input  logic               [amp_pkg::DbgWinAddrW-1:0]                         win_req_addr_i,
    output logic                                                                  win_rsp_valid_o,
    output logic                                                                  win_rsp_err_o,
    output logic               [                    31:0]                         win_rsp_data_o,
    // Status
    output logic                                                                  busy_o
);

  amp_seg_if seg_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_tok_if #(
      .N(W)
  ) tok_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_tok_if #(
      .N(W)
  ) lit_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_tok_row_if #(
      .N(W)
  ) rows_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign seg_if.valid      = seg_valid_i;
  assign seg_ready_o       = seg_if.ready;
  assign seg_if.seg        = seg_i;

  assign tok_if.valid      = tok_valid_i;
  assign tok_ready_o       = tok_if.ready;
  assign tok_if.tok        = tok_i;
  assign tok_if.count      = tok_count_i;
  assign tok_if.in_bytes   = tok_in_bytes_i;
  assign tok_if.last       = tok_last_i;

  assign lit_if.valid      = lit_valid_i;
  assign lit_ready_o       = lit_if.ready;
  assign lit_if.tok        = lit_tok_i;
  assign lit_if.count      = lit_count_i;
  assign lit_if.in_bytes   = lit_in_bytes_i;
  assign lit_if.last       = lit_last_i;

  assign blk_valid_o       = rows_if.blk_valid;
  assign rows_if.blk_ready = blk_ready_i;
  assign blk_seg_end_o     = rows_if.blk_seg_end;
  assign blk_bytes_o       = rows_if.blk_bytes;
  assign row_valid_o       = rows_if.row_valid;
  assign rows_if.row_ready = row_ready_i;
  assign row_tok_o         = rows_if.row_tok;
  assign row_count_o       = rows_if.row_count;
  assign row_blk_end_o     = rows_if.row_blk_end;
  assign row_seg_end_o     = rows_if.row_seg_end;

  amp_hist_if #(
      .K(K)
  ) hist_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_dbg_blk_if dbg_blk_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_dbg_win_if win_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_tok_buf #(
      .Config(Config)
  ) u_tok_buf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .seg     (seg_if),
      .tok     (tok_if),
      .lit     (lit_if),
      .rows    (rows_if),
      .hist    (hist_if),
      .dbg_blk (dbg_blk_if),
      .win_hist(win_if),
      .busy_o  (busy_o)
  );

  always_comb begin
    hist_valid_o     = hist_if.valid;
    hist_if.ready    = hist_ready_i;
    hist_freq_o      = hist_if.freq;
    hist_last_o      = hist_if.last;
    hist_mode_o      = hist_if.mode;
    hist_blk_first_o = hist_if.blk_first;
    hist_blk_bytes_o = hist_if.blk_bytes;
    dbg_blk_if.hold  = dbg_hold_i;
    dbg_blk_if.step  = dbg_step_i;
    dbg_held_o       = dbg_blk_if.held;
    dbg_busy_o       = dbg_blk_if.busy;
    win_if.req_valid = win_req_valid_i;
    win_req_ready_o  = win_if.req_ready;
    win_if.req_addr  = win_req_addr_i;
    win_rsp_valid_o  = win_if.rsp_valid;
    win_rsp_err_o    = win_if.rsp_err;
    win_rsp_data_o   = win_if.rsp_data;
  end

endmodule
