// amp_job_if_chk: protocol checker of one job interface (amp_job_if) between the queue manager
// and an engine path, from the interface's definition and the queue manager's page. Handshakes:
// req and done valid held until ready with a stable payload; req_ready only with req_valid.
// Dispatch: a job is taken only while req_class_ready shows its class (compress jobs by
// amp_pkg::cmp_job_class over NumCmpLanes lanes, every other job JobWhole), and never with a
// tag whose cache slot is still at this engine. Done: one per dispatched job, with the tag
// (slot and queue) it was dispatched with; no done for a slot not at the engine. Queue numbers
// below NumQueues. The checker keeps the slots at the engine and their queues.
// Inputs only.
module amp_job_if_chk #(
    parameter int unsigned NumQueues   = 64,
    parameter int unsigned NumCmpLanes = 4
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    // Dispatch
    input logic                                                  req_valid,
    input logic                                                  req_ready,
    input logic                     [amp_pkg::NumJobClasses-1:0] req_class_ready,
    input amp_pkg::amp_desc_t                                    req_desc,
    input amp_pkg::amp_job_tag_t                                 req_tag,
    // Results
    input logic                                                  done_valid,
    input logic                                                  done_ready,
    input amp_pkg::amp_job_tag_t                                 done_tag,
    input amp_pkg::amp_job_result_t                              done_result,
    // Abort
    input logic                                                  abort_valid,
    input logic                     [    amp_pkg::QueueIdxW-1:0] abort_queue
);

  localparam int unsigned Slots = amp_cfg_pkg::DescCacheEntries;

  if (NumQueues == 0 || NumQueues > (1 << amp_pkg::QueueIdxW) || NumCmpLanes == 0)
  begin : gen_param_check
    initial
      $fatal(
          1,
          "amp_job_if_chk: NumQueues %0d or NumCmpLanes %0d not supported",
          NumQueues,
          NumCmpLanes
      );
  end

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  logic                                             req_fire;
  logic                                             done_fire;
  amp_pkg::amp_job_class_e                          req_class;
  // Slots at the engine (dispatched, done not yet taken) and the queue each was dispatched with
  logic                    [             Slots-1:0] at_eng_q;
  logic                    [amp_pkg::QueueIdxW-1:0] queue_q   [Slots];

  always_comb begin
    req_fire = req_valid && req_ready;
    done_fire = done_valid && done_ready;
    req_class = (req_desc.opcode == amp_pkg::OpCompress) ? amp_pkg::cmp_job_class(
        req_desc.lanes, req_desc.src_len, 8'(NumCmpLanes)) : amp_pkg::JobWhole;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      at_eng_q <= '0;
    end else begin
      if (done_fire) at_eng_q[done_tag.slot] <= 1'b0;
      if (req_fire) at_eng_q[req_tag.slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) queue_q[req_tag.slot] <= req_tag.queue;
  end

  // Handshakes
  ReqValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) req_valid && !req_ready |=> req_valid);
  ReqStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) req_valid && !req_ready |=> $stable(
      {req_desc, req_tag}
  ));
  ReqReadyValid_A :
  assert property (@(posedge clk_i) disable iff (chk_off) req_ready |-> req_valid);
  DoneValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid && !done_ready |=> done_valid);
  DoneStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid && !done_ready |=> $stable(
      {done_tag, done_result}
  ));

  // Dispatch: only to an engine that shows the job's class ready; one job per slot at a time
  ReqClassReady_A :
  assert property (@(posedge clk_i) disable iff (chk_off) req_fire |-> req_class_ready[req_class]);
  ReqSlotFree_A :
  assert property (@(posedge clk_i) disable iff (chk_off) req_fire |-> !at_eng_q[req_tag.slot]);
  ReqQueue_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    req_valid |-> 32'(req_tag.queue) < NumQueues);

  // Results: for a job at the engine, with its dispatched queue
  DoneAtEngine_A :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> at_eng_q[done_tag.slot]);
  DoneQueue_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid |-> done_tag.queue == queue_q[done_tag.slot]);

  AbortQueue_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    abort_valid |-> 32'(abort_queue) < NumQueues);
  Known_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !$isunknown(
      {req_valid, req_ready, req_class_ready, done_valid, done_ready, abort_valid}
  ));

  // Cover points: a presented job the engine does not take yet; a job ended by an abort
  ReqWait_C :
  cover property (@(posedge clk_i) disable iff (chk_off) req_valid && !req_ready);
  DoneAborted_C :
  cover property (@(posedge clk_i) disable iff (chk_off)
    done_fire && done_result.err_code == amp_pkg::ErrAborted);

endmodule
