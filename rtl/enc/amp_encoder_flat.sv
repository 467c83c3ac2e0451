// amp_encoder_flat: amp_encoder with flat ports, for unit synthesis and timing and for
//   integrations that do not use SystemVerilog interfaces.
// Function: instantiates the encoder of configuration Config; each interface port becomes a
//   group of ports named after its signals: seg_* (amp_seg_if), blk_* and row_*
//   (amp_tok_row_if), htab_* (amp_htab_if), rd_* (amp_rd_if, requester side), wr_* (amp_wr_if,
//   requester side) and win_* (amp_dbg_win_if); the other ports are those of amp_encoder.
// Latency: none added (wires only).
// Handshakes: those of amp_encoder and amp_htab_if, unchanged.
module amp_encoder_flat #(
    parameter  int unsigned Config  = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W       = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW  = $clog2(W + 1),
    localparam int unsigned DataW   = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned DBytesW = $clog2(DataW / 8 + 1),
    localparam int unsigned K       = amp_cfg_pkg::hist_bins_per_beat(Config)
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Segment command
    input logic seg_valid_i,
    output logic seg_ready_o,
    input amp_pkg::amp_seg_t seg_i,
    // Block records from the token buffer (amp_tok_row_if, blk_*)
    input logic blk_valid_i,
    output logic blk_ready_o,
    input logic blk_seg_end_i,
    input logic [31:0] blk_bytes_i,
    // Token rows from the token buffer (amp_tok_row_if, row_*)
    input logic row_valid_i,
    output logic row_ready_o,
    input amp_pkg::amp_tok_t [W-1:0] row_tok_i,
    input logic [CountW-1:0] row_count_i,
    input logic row_blk_end_i,
    input logic row_seg_end_i,
    // Code-table results of the Huffman table builder (amp_htab_if)
    input logic htab_valid_i,
    output logic htab_ready_o,
    input amp_pkg::amp_htab_kind_e htab_kind_i,
    input amp_pkg::amp_huff_e htab_choice_i,
    input logic [amp_pkg::BlockCostW-1:0] htab_cost_i,
    input logic [K-1:0][amp_pkg::HuffCodeW-1:0] htab_code_rev_i,
    input logic [K-1:0][amp_pkg::HuffLenW-1:0] htab_code_len_i,
    input logic [31:0] htab_hdr_bits_i,
    input logic [5:0] htab_hdr_nbits_i,
    input logic htab_last_i,
    // Read-DMA requester (amp_rd_if) of the source re-read: request, data return, cancel
    output logic rd_req_valid_o,
    input logic rd_req_ready_i,
    output logic [amp_cfg_pkg::AxiAddrW-1:0] rd_req_addr_o,
    output logic [31:0] rd_req_len_o,
    input logic rd_rsp_valid_i,
    output logic rd_rsp_ready_o,
    input logic [DataW-1:0] rd_rsp_data_i,
    input logic [DBytesW-1:0] rd_rsp_bytes_i,
    input logic rd_rsp_last_i,
    input logic [1:0] rd_rsp_err_i,
    output logic rd_abort_o,
    input logic rd_idle_i,
    // Trailer values: Adler-32 (zlib) or CRC-32 (gzip), source length modulo 2**32
    input logic trl_valid_i,
    input logic [31:0] trl_checksum_i,
    input logic [31:0] trl_isize_i,
    // Write-DMA requester (amp_wr_if): command, data, completion
    output logic wr_cmd_valid_o,
    input logic wr_cmd_ready_i,
    output logic [amp_cfg_pkg::AxiAddrW-1:0] wr_cmd_addr_o,
    output logic [31:0] wr_cmd_cap_o,
    output logic wr_dat_valid_o,
    input logic wr_dat_ready_i,
    output logic [DataW-1:0] wr_dat_data_o,
    output logic [DBytesW-1:0] wr_dat_bytes_o,
    output logic wr_dat_last_o,
    input logic wr_done_valid_i,
    output logic wr_done_ready_o,
    input amp_pkg::amp_err_e wr_done_err_i,
    input logic [31:0] wr_done_bytes_i,
    // Segment result
    output logic done_valid_o,
    input logic done_ready_i,
    output amp_pkg::amp_err_e done_err_o,
    output logic [31:0] done_bytes_o,
    // Status
    output logic busy_o,
    output logic blk_wait_o,
    // Code-table window (amp_dbg_win_if)
    input logic win_req_valid_i,
    output logic win_req_ready_o,
    input logic [amp_pkg::DbgWinAddrW-1:0] win_req_addr_i,
    output logic win_rsp_valid_o,
    output logic win_rsp_err_o,
    output logic [31:0] win_rsp_data_o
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

  amp_htab_if #(
      .K(K)
  ) htab_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign htab_if.valid     = htab_valid_i;
  assign htab_ready_o      = htab_if.ready;
  assign htab_if.kind      = htab_kind_i;
  assign htab_if.choice    = htab_choice_i;
  assign htab_if.cost      = htab_cost_i;
  assign htab_if.code_rev  = htab_code_rev_i;
  assign htab_if.code_len  = htab_code_len_i;
  assign htab_if.hdr_bits  = htab_hdr_bits_i;
  assign htab_if.hdr_nbits = htab_hdr_nbits_i;
  assign htab_if.last      = htab_last_i;

  amp_seg_if seg_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign seg_if.valid = seg_valid_i;
  assign seg_ready_o  = seg_if.ready;
  assign seg_if.seg   = seg_i;

  amp_tok_row_if #(
      .N(W)
  ) rows_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign rows_if.blk_valid   = blk_valid_i;
  assign blk_ready_o         = rows_if.blk_ready;
  assign rows_if.blk_seg_end = blk_seg_end_i;
  assign rows_if.blk_bytes   = blk_bytes_i;
  assign rows_if.row_valid   = row_valid_i;
  assign row_ready_o         = rows_if.row_ready;
  assign rows_if.row_tok     = row_tok_i;
  assign rows_if.row_count   = row_count_i;
  assign rows_if.row_blk_end = row_blk_end_i;
  assign rows_if.row_seg_end = row_seg_end_i;

  amp_rd_if #(
      .DataW(DataW)
  ) rd_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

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

  amp_wr_if #(
      .DataW(DataW)
  ) wr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign wr_cmd_valid_o   = wr_if.cmd_valid;
  assign wr_if.cmd_ready  = wr_cmd_ready_i;
  assign wr_cmd_addr_o    = wr_if.cmd_addr;
  assign wr_cmd_cap_o     = wr_if.cmd_cap;
  assign wr_dat_valid_o   = wr_if.dat_valid;
  assign wr_if.dat_ready  = wr_dat_ready_i;
  assign wr_dat_data_o    = wr_if.dat_data;
  assign wr_dat_bytes_o   = wr_if.dat_bytes;
  assign wr_dat_last_o    = wr_if.dat_last;
  assign wr_if.done_valid = wr_done_valid_i;
  assign wr_done_ready_o  = wr_if.done_ready;
  assign wr_if.done_err   = wr_done_err_i;
  assign wr_if.done_bytes = wr_done_bytes_i;

  amp_encoder #(
      .Config(Config)
  ) u_encoder (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .seg(seg_if),
      .rows(rows_if),
      .htab(htab_if),
      .win(win_if),
      .rd(rd_if),
      .trl_valid_i(trl_valid_i),
      .trl_checksum_i(trl_checksum_i),
      .trl_isize_i(trl_isize_i),
      .wr(wr_if),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_err_o(done_err_o),
      .done_bytes_o(done_bytes_o),
      .busy_o(busy_o),
      .blk_wait_o(blk_wait_o)
  );

endmodule
