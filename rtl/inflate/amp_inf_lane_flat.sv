// amp_inf_lane_flat: amp_inf_lane with flat ports, for unit synthesis and timing and for
//   integrations that do not use SystemVerilog interfaces.
// Function: instantiates one inflate lane (with its copy engine) of the bus width and read cap
//   of configuration Config (the read cap may be overridden); each
//   interface of amp_inf_lane becomes a group of ports named after its signals: rd_* (read-DMA
//   requester), wr_* (write-DMA requester), blk_* (block-boundary hold and step) and win_*
//   (debug window into the history). Job, result, status and event ports are passed through.
// Latency: none added (wires only).
// Handshakes: those of amp_inf_lane, amp_rd_if, amp_wr_if, amp_dbg_blk_if and amp_dbg_win_if,
//   unchanged.
module amp_inf_lane_flat #(
    parameter  int unsigned Config       = amp_cfg_pkg::ConfigServer,
    // Read cap: chunks in flight and beats per chunk (the configuration's by default)
    parameter  int unsigned RdChunks     = amp_cfg_pkg::inf_rd_chunks(Config),
    parameter  int unsigned RdChunkBeats = amp_cfg_pkg::inf_rd_chunk_beats(Config),
    localparam int unsigned DataW        = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned BytesW       = $clog2(DataW / 8 + 1),
    localparam int unsigned DbgAddrW     = amp_pkg::DbgWinAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Job from the dispatcher
    input  logic                                    job_valid_i,
    output logic                                    job_ready_o,
    input  amp_pkg::amp_desc_t                      job_desc_i,
    input  amp_pkg::amp_job_tag_t                   job_tag_i,
    input  logic                                    abort_i,
    // Result
    output logic                                    done_valid_o,
    input  logic                                    done_ready_i,
    output amp_pkg::amp_job_tag_t                   done_tag_o,
    output amp_pkg::amp_job_result_t                done_result_o,
    // Status; the context record of the stateful job the lane holds
    output logic                                    busy_o,
    output logic                                    ctx_busy_o,
    output logic                     [        47:0] ctx_addr_o,
    // Source reads (amp_rd_if requester)
    output logic                                    rd_req_valid_o,
    input  logic                                    rd_req_ready_i,
    output logic                     [        47:0] rd_req_addr_o,
    output logic                     [        31:0] rd_req_len_o,
    input  logic                                    rd_rsp_valid_i,
    output logic                                    rd_rsp_ready_o,
    input  logic                     [   DataW-1:0] rd_rsp_data_i,
    input  logic                     [  BytesW-1:0] rd_rsp_bytes_i,
    input  logic                                    rd_rsp_last_i,
    input  logic                     [         1:0] rd_rsp_err_i,
    output logic                                    rd_abort_o,
    input  logic                                    rd_idle_i,
    // Destination writes (amp_wr_if requester)
    output logic                                    wr_cmd_valid_o,
    input  logic                                    wr_cmd_ready_i,
    output logic                     [        47:0] wr_cmd_addr_o,
    output logic                     [        31:0] wr_cmd_cap_o,
    output logic                                    wr_dat_valid_o,
    input  logic                                    wr_dat_ready_i,
    output logic                     [   DataW-1:0] wr_dat_data_o,
    output logic                     [  BytesW-1:0] wr_dat_bytes_o,
    output logic                                    wr_dat_last_o,
    input  logic                                    wr_done_valid_i,
    output logic                                    wr_done_ready_o,
    input  amp_pkg::amp_err_e                       wr_done_err_i,
    input  logic                     [        31:0] wr_done_bytes_i,
    input  logic                     [        31:0] wr_ack_beats_i,
    input  logic                                    wr_ack_err_i,
    // Block-boundary hold and step (amp_dbg_blk_if lane side)
    input  logic                                    blk_hold_i,
    input  logic                                    blk_step_i,
    output logic                                    blk_held_o,
    output logic                                    blk_busy_o,
    // Debug window into the history (amp_dbg_win_if target)
    input  logic                                    win_req_valid_i,
    output logic                                    win_req_ready_o,
    input  logic                     [DbgAddrW-1:0] win_req_addr_i,
    output logic                                    win_rsp_valid_o,
    output logic                                    win_rsp_err_o,
    output logic                     [        31:0] win_rsp_data_o,
    // Debug events: literal/length symbols, block end, decode held by the copy engine
    output logic                     [         1:0] evt_symbols_o,
    output logic                                    evt_block_end_o,
    output logic                                    evt_stall_decode_o
);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_inf_lane_flat: unknown Config %0d", Config);
  end

  amp_rd_if #(
      .DataW(DataW)
  ) rd_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_wr_if #(
      .DataW(DataW)
  ) wr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_dbg_blk_if blk_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_dbg_win_if win_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign rd_req_valid_o   = rd_if.req_valid;
  assign rd_if.req_ready  = rd_req_ready_i;
  assign rd_req_addr_o    = rd_if.req_addr;
  assign rd_req_len_o     = rd_if.req_len;
  assign rd_if.rsp_valid  = rd_rsp_valid_i;
  assign rd_rsp_ready_o   = rd_if.rsp_ready;
  assign rd_if.rsp_data   = rd_rsp_data_i;
  assign rd_if.rsp_bytes  = rd_rsp_bytes_i;
  assign rd_if.rsp_last   = rd_rsp_last_i;
  assign rd_if.rsp_err    = rd_rsp_err_i;
  assign rd_abort_o       = rd_if.abort;
  assign rd_if.idle       = rd_idle_i;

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
  assign wr_if.ack_beats  = wr_ack_beats_i;
  assign wr_if.ack_err    = wr_ack_err_i;

  assign blk_if.hold      = blk_hold_i;
  assign blk_if.step      = blk_step_i;
  assign blk_held_o       = blk_if.held;
  assign blk_busy_o       = blk_if.busy;

  assign win_if.req_valid = win_req_valid_i;
  assign win_req_ready_o  = win_if.req_ready;
  assign win_if.req_addr  = win_req_addr_i;
  assign win_rsp_valid_o  = win_if.rsp_valid;
  assign win_rsp_err_o    = win_if.rsp_err;
  assign win_rsp_data_o   = win_if.rsp_data;

  amp_inf_lane #(
      .DataW       (DataW),
      .RdChunks    (RdChunks),
      .RdChunkBeats(RdChunkBeats),
      .MaxWrOut    (amp_cfg_pkg::max_wr_outstanding(Config))
  ) u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready_o),
      .job_desc_i        (job_desc_i),
      .job_tag_i         (job_tag_i),
      .abort_i           (abort_i),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (done_ready_i),
      .done_tag_o        (done_tag_o),
      .done_result_o     (done_result_o),
      .busy_o            (busy_o),
      .ctx_busy_o        (ctx_busy_o),
      .ctx_addr_o        (ctx_addr_o),
      .rd                (rd_if),
      .wr                (wr_if),
      .blk               (blk_if),
      .win_hist          (win_if),
      .evt_symbols_o     (evt_symbols_o),
      .evt_block_end_o   (evt_block_end_o),
      .evt_stall_decode_o(evt_stall_decode_o)
  );

endmodule
