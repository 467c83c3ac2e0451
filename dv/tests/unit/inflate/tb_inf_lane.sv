// tb_inf_lane: unit-test harness of amp_inf_lane (with its copy engine) with flat ports.
// Function: instantiates one inflate lane (amp_inf_lane_flat, which connects the lane's
//   interfaces to flat ports) of the bus width of configuration Config and
//   connects its job, result, read-requester and write-requester ports to flat ports that the
//   cocotb testbench drives and samples. The descriptor carries only the fields the lane
//   uses (opcode, format, flags, src_addr, src_len, dst_addr, dst_cap); the others are zero.
//   Two probes of the lane's internals time the block layer: the absolute bit position of
//   the input buffer and the decode loop's start pulse.
// Latency: none added (wires only). Handshakes: those of the lane, unchanged.
module tb_inf_lane #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataW  = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned BytesW = $clog2(DataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input  logic              clk_i,
    input  logic              rst_ni,
    // Job
    input  logic              job_valid_i,
    output logic              job_ready_o,
    input  logic [       7:0] job_format_i,
    input  logic [       7:0] job_flags_i,
    input  logic [      47:0] job_src_addr_i,
    input  logic [      31:0] job_src_len_i,
    input  logic [      47:0] job_dst_addr_i,
    input  logic [      31:0] job_dst_cap_i,
    input  logic              abort_i,
    // Result
    output logic              done_valid_o,
    input  logic              done_ready_i,
    output logic [       7:0] done_err_code_o,
    output logic [      31:0] done_consumed_o,
    output logic [      31:0] done_produced_o,
    output logic [      31:0] done_checksum_o,
    output logic [      31:0] done_err_bit_offset_o,
    output logic              busy_o,
    // Source reads
    output logic              rd_req_valid_o,
    input  logic              rd_req_ready_i,
    output logic [      47:0] rd_req_addr_o,
    output logic [      31:0] rd_req_len_o,
    input  logic              rd_rsp_valid_i,
    output logic              rd_rsp_ready_o,
    input  logic [ DataW-1:0] rd_rsp_data_i,
    input  logic [BytesW-1:0] rd_rsp_bytes_i,
    input  logic              rd_rsp_last_i,
    input  logic [       1:0] rd_rsp_err_i,
    output logic              rd_abort_o,
    input  logic              rd_idle_i,
    // Destination writes
    output logic              wr_cmd_valid_o,
    input  logic              wr_cmd_ready_i,
    output logic [      47:0] wr_cmd_addr_o,
    output logic [      31:0] wr_cmd_cap_o,
    output logic              wr_dat_valid_o,
    input  logic              wr_dat_ready_i,
    output logic [ DataW-1:0] wr_dat_data_o,
    output logic [BytesW-1:0] wr_dat_bytes_o,
    output logic              wr_dat_last_o,
    input  logic              wr_done_valid_i,
    output logic              wr_done_ready_o,
    input  logic [       7:0] wr_done_err_i,
    input  logic [      31:0] wr_done_bytes_i,
    // Probes
    output logic [      31:0] probe_bit_pos_o,
    output logic              probe_dec_start_o
);

  // Reset seen by the DUT: held low from time 0 until the testbench has asserted rst_ni at a
  // clock edge (the inputs start from random values).
  logic tb_armed_q;
  logic dut_rst_n;

  initial tb_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) tb_armed_q <= 1'b1;
  end

  assign dut_rst_n = rst_ni && tb_armed_q;

  amp_pkg::amp_desc_t       desc;
  amp_pkg::amp_job_tag_t    tag;
  amp_pkg::amp_job_tag_t    done_tag;
  amp_pkg::amp_job_result_t result;

  always_comb begin
    desc          = '0;
    desc.opcode   = amp_pkg::OpDecompress;
    desc.format   = amp_pkg::amp_format_e'(job_format_i);
    desc.flags    = job_flags_i;
    desc.src_addr = 64'(job_src_addr_i);
    desc.src_len  = job_src_len_i;
    desc.dst_addr = 64'(job_dst_addr_i);
    desc.dst_cap  = job_dst_cap_i;
    tag           = '0;
  end

  assign done_err_code_o       = result.err_code;
  assign done_consumed_o       = result.consumed;
  assign done_produced_o       = result.produced;
  assign done_checksum_o       = result.checksum;
  assign done_err_bit_offset_o = result.err_bit_offset;

  // Read cap of the bench: 4 chunks of 8 beats (the lane's defaults), not the configuration's
  amp_inf_lane_flat #(
      .Config      (Config),
      .RdChunks    (4),
      .RdChunkBeats(8)
  ) u_lane (
      .clk_i             (clk_i),
      .rst_ni            (dut_rst_n),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready_o),
      .job_desc_i        (desc),
      .job_tag_i         (tag),
      .abort_i           (abort_i),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (done_ready_i),
      .done_tag_o        (done_tag),
      .done_result_o     (result),
      .busy_o            (busy_o),
      .ctx_busy_o        (),
      .ctx_addr_o        (),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_addr_o     (rd_req_addr_o),
      .rd_req_len_o      (rd_req_len_o),
      .rd_rsp_valid_i    (rd_rsp_valid_i),
      .rd_rsp_ready_o    (rd_rsp_ready_o),
      .rd_rsp_data_i     (rd_rsp_data_i),
      .rd_rsp_bytes_i    (rd_rsp_bytes_i),
      .rd_rsp_last_i     (rd_rsp_last_i),
      .rd_rsp_err_i      (rd_rsp_err_i),
      .rd_abort_o        (rd_abort_o),
      .rd_idle_i         (rd_idle_i),
      .wr_cmd_valid_o    (wr_cmd_valid_o),
      .wr_cmd_ready_i    (wr_cmd_ready_i),
      .wr_cmd_addr_o     (wr_cmd_addr_o),
      .wr_cmd_cap_o      (wr_cmd_cap_o),
      .wr_dat_valid_o    (wr_dat_valid_o),
      .wr_dat_ready_i    (wr_dat_ready_i),
      .wr_dat_data_o     (wr_dat_data_o),
      .wr_dat_bytes_o    (wr_dat_bytes_o),
      .wr_dat_last_o     (wr_dat_last_o),
      .wr_done_valid_i   (wr_done_valid_i),
      .wr_done_ready_o   (wr_done_ready_o),
      .wr_done_err_i     (amp_pkg::amp_err_e'(wr_done_err_i)),
      .wr_done_bytes_i   (wr_done_bytes_i),
      // The bench's write sink answers every burst OKAY and reports no acknowledged beats
      .wr_ack_beats_i    ('0),
      .wr_ack_err_i      (1'b0),
      // No block hold, no debug-window reads, events not observed on this bench
      .blk_hold_i        (1'b0),
      .blk_step_i        (1'b0),
      .blk_held_o        (),
      .win_req_valid_i   (1'b0),
      .win_req_ready_o   (),
      .win_req_addr_i    ('0),
      .win_rsp_valid_o   (),
      .win_rsp_err_o     (),
      .win_rsp_data_o    (),
      .evt_symbols_o     (),
      .evt_block_end_o   (),
      .evt_stall_decode_o()
  );

  // Probes (testbench only): the input buffer's absolute bit position and the decode loop's
  // start, from which the tests time each block's header and table build.
  assign probe_bit_pos_o   = u_lane.u_lane.abs_pos;
  assign probe_dec_start_o = u_lane.u_lane.dec_start;

endmodule
