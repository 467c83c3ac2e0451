// amp_gather_jobs_flat: amp_gather_jobs with flat ports, for unit synthesis and timing and for
//   integrations that do not use SystemVerilog interfaces.
// Function: instantiates the gather job table of the compression path of configuration Config
//   (one requester per feeder and per encoder re-read: 2 x num_cmp_lanes, the larger of the
//   two paths); each interface port of amp_gather_jobs becomes a group of ports named after
//   its signals: in_* (amp_job_if, engine side, from the queue manager) and out_*
//   (amp_job_if, manager side, to the path's engines); the other ports are those of
//   amp_gather_jobs.
// Latency: none added (wires only).
// Handshakes: those of amp_gather_jobs, unchanged.
module amp_gather_jobs_flat #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumReq = 2 * amp_cfg_pkg::num_cmp_lanes(Config)
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Jobs from the queue manager (amp_job_if, engine side)
    input logic in_req_valid_i,
    output logic in_req_ready_o,
    output logic [amp_pkg::NumJobClasses-1:0] in_req_class_ready_o,
    input amp_pkg::amp_desc_t in_req_desc_i,
    input amp_pkg::amp_job_tag_t in_req_tag_i,
    output logic in_done_valid_o,
    input logic in_done_ready_i,
    output amp_pkg::amp_job_tag_t in_done_tag_o,
    output amp_pkg::amp_job_result_t in_done_result_o,
    input logic in_abort_valid_i,
    input logic [amp_pkg::QueueIdxW-1:0] in_abort_queue_i,
    // Jobs to the path's engines (amp_job_if, manager side)
    output logic out_req_valid_o,
    input logic out_req_ready_i,
    input logic [amp_pkg::NumJobClasses-1:0] out_req_class_ready_i,
    output amp_pkg::amp_desc_t out_req_desc_o,
    output amp_pkg::amp_job_tag_t out_req_tag_o,
    input logic out_done_valid_i,
    output logic out_done_ready_o,
    input amp_pkg::amp_job_tag_t out_done_tag_i,
    input amp_pkg::amp_job_result_t out_done_result_i,
    output logic out_abort_valid_o,
    output logic [amp_pkg::QueueIdxW-1:0] out_abort_queue_o,
    // Per requester: command taken, its job's cache slot, the job's gather information
    input logic [NumReq-1:0] take_i,
    input logic [NumReq-1:0][amp_pkg::CacheSlotW-1:0] slot_i,
    output amp_gather_pkg::amp_gather_cfg_t [NumReq-1:0] cfg_o,
    // Per requester: its translator found a bad list (level until its next load)
    input logic [NumReq-1:0] gerr_i
);

  amp_job_if in_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_job_if out_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign in_if.req_valid        = in_req_valid_i;
  assign in_req_ready_o         = in_if.req_ready;
  assign in_req_class_ready_o   = in_if.req_class_ready;
  assign in_if.req_desc         = in_req_desc_i;
  assign in_if.req_tag          = in_req_tag_i;
  assign in_done_valid_o        = in_if.done_valid;
  assign in_if.done_ready       = in_done_ready_i;
  assign in_done_tag_o          = in_if.done_tag;
  assign in_done_result_o       = in_if.done_result;
  assign in_if.abort_valid      = in_abort_valid_i;
  assign in_if.abort_queue      = in_abort_queue_i;

  assign out_req_valid_o        = out_if.req_valid;
  assign out_if.req_ready       = out_req_ready_i;
  assign out_if.req_class_ready = out_req_class_ready_i;
  assign out_req_desc_o         = out_if.req_desc;
  assign out_req_tag_o          = out_if.req_tag;
  assign out_if.done_valid      = out_done_valid_i;
  assign out_done_ready_o       = out_if.done_ready;
  assign out_if.done_tag        = out_done_tag_i;
  assign out_if.done_result     = out_done_result_i;
  assign out_abort_valid_o      = out_if.abort_valid;
  assign out_abort_queue_o      = out_if.abort_queue;

  amp_gather_jobs #(
      .NumReq(NumReq)
  ) u_gather_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .job_in (in_if),
      .job_out(out_if),
      .take_i (take_i),
      .slot_i (slot_i),
      .cfg_o  (cfg_o),
      .gerr_i (gerr_i)
  );

endmodule
