// Job dispatch and completion between the queue manager and an engine (compression path or an
// inflate lane).
//
// req_*: one validated descriptor and its tag. done_*: the job's result, in any order relative
// to other engines; the queue manager restores per-queue order. abort_* (one cycle) names a
// queue whose jobs the engine ends at once with ErrAborted: it stops reading, drains its DMA
// requests (waiting for the read DMA's idle) and then reports done for each aborted job.
// Handshakes are AXI-style; req_ready may depend on req_desc only while req_valid is high.
// req_class_ready (engine to manager, one level per amp_pkg::amp_job_class_e) says whether the
// engine could take a job of that class now, whether or not a request is presented; the queue
// manager picks its next job on it.
interface amp_job_if (
    input logic clk_i,
    input logic rst_ni
);
  logic                                                  req_valid;
  logic                                                  req_ready;
  logic                     [amp_pkg::NumJobClasses-1:0] req_class_ready;
  amp_pkg::amp_desc_t                                    req_desc;
  amp_pkg::amp_job_tag_t                                 req_tag;

  logic                                                  done_valid;
  logic                                                  done_ready;
  amp_pkg::amp_job_tag_t                                 done_tag;
  amp_pkg::amp_job_result_t                              done_result;

  logic                                                  abort_valid;
  logic                     [    amp_pkg::QueueIdxW-1:0] abort_queue;

  modport manager(
      output req_valid,
      input req_ready,
      input req_class_ready,
      output req_desc,
      output req_tag,
      input done_valid,
      output done_ready,
      input done_tag,
      input done_result,
      output abort_valid,
      output abort_queue
  );

  modport engine(
      input req_valid,
      output req_ready,
      output req_class_ready,
      input req_desc,
      input req_tag,
      output done_valid,
      input done_ready,
      output done_tag,
      output done_result,
      input abort_valid,
      input abort_queue
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input req_valid,
      input req_ready,
      input req_class_ready,
      input req_desc,
      input req_tag,
      input done_valid,
      input done_ready,
      input done_tag,
      input done_result,
      input abort_valid,
      input abort_queue
  );
endinterface
