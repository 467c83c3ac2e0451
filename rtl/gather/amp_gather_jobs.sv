// amp_gather_jobs: gather information of a path's jobs (doc/units/gather.rst, "Job
//   information").
// Function: sits on the job interface between the queue manager and the path's engines.
//   For each descriptor-cache slot it keeps the job's gather flag, list address and entry
//   count, written when the job is accepted; a requester that takes a segment command of
//   slot s reads slot s's entry (cfg_o) for its gather translator. A translator's bad-list
//   level marks its job's slot; the job's result then carries ErrGatherList unless it was
//   aborted. The engines get the descriptor unchanged: the translators make the job's source
//   look contiguous, and a unit whose work differs in a gather job (an inflate lane's far
//   reads of its destination) decides on the gather flag.
// Latency: none added: requests and results pass combinationally (one slot multiplexer on the
//   result's error code).
// Handshakes: job_in and job_out per amp_job_if, connected through. take_i is the requester's
//   command handshake; a slot is reused only after its job's result, so an entry outlives the
//   reads of its job.
module amp_gather_jobs #(
    parameter int unsigned NumReq = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    // Jobs from the queue manager, and to the path's engines
           amp_job_if.engine                                                      job_in,
           amp_job_if.manager                                                     job_out,
    // Per requester: command taken, its job's cache slot, the job's gather information
    input  logic                            [NumReq-1:0]                          take_i,
    input  logic                            [NumReq-1:0][amp_pkg::CacheSlotW-1:0] slot_i,
    output amp_gather_pkg::amp_gather_cfg_t [NumReq-1:0]                          cfg_o,
    // Per requester: its translator found a bad list (level until its next load)
    input  logic                            [NumReq-1:0]                          gerr_i
);

  import amp_gather_pkg::*;

  localparam int unsigned NumSlots = amp_cfg_pkg::DescCacheEntries;
  localparam int unsigned SlotW = amp_pkg::CacheSlotW;

  if (NumReq < 1) begin : gen_check_req
    $fatal(1, "amp_gather_jobs: NumReq must be at least 1");
  end

  amp_gather_cfg_t [NumSlots-1:0]            slot_cfg_q;
  logic            [NumSlots-1:0]            slot_bad_q;
  logic            [NumSlots-1:0]            slot_bad_set;
  logic            [  NumReq-1:0][SlotW-1:0] req_slot_q;
  logic            [  NumReq-1:0]            gerr_q;
  logic                                      intake;
  amp_gather_cfg_t                           in_cfg;
  logic            [   SlotW-1:0]            in_slot;
  logic            [   SlotW-1:0]            done_slot;

  // ------------------------------------------------------------------------------------------
  // Requests: through
  // ------------------------------------------------------------------------------------------
  always_comb begin
    job_out.req_valid = job_in.req_valid;
    job_in.req_ready = job_out.req_ready;
    job_in.req_class_ready = job_out.req_class_ready;
    job_out.req_desc = job_in.req_desc;
    job_out.req_tag = job_in.req_tag;
    job_out.abort_valid = job_in.abort_valid;
    job_out.abort_queue = job_in.abort_queue;
    intake = job_in.req_valid && job_out.req_ready;
    in_slot = job_in.req_tag.slot;
  end

  // A job that reads a context record (middle, or last alone) asks for the record first, in
  // one or more ranges: they are not source ranges.
  always_comb begin
    in_cfg.gather = job_in.req_desc.flags[amp_pkg::FlagGatherBit];
    in_cfg.pass_record = job_in.req_desc.flags[amp_pkg::FlagMiddleBit] ||
                        (job_in.req_desc.flags[amp_pkg::FlagLastBit] &&
                         !job_in.req_desc.flags[amp_pkg::FlagFirstBit]);
    in_cfg.list_addr = job_in.req_desc.src_addr[AddrW-1:0];
    in_cfg.count = job_in.req_desc.gather_count;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_cfg_q <= '0;
    end else if (intake) begin
      slot_cfg_q[in_slot] <= in_cfg;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Requesters: the slot of the command taken; a rising bad-list level marks that slot (a
  // level that stays up after the job's result cannot mark the slot's next job)
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    // A requester that takes its job in the cycle of the intake (an inflate lane) gets the
    // descriptor's values directly.
    assign cfg_o[r] = (intake && (slot_i[r] == in_slot)) ? in_cfg : slot_cfg_q[slot_i[r]];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        req_slot_q[r] <= '0;
      end else if (take_i[r]) begin
        req_slot_q[r] <= slot_i[r];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        gerr_q[r] <= 1'b0;
      end else begin
        gerr_q[r] <= gerr_i[r];
      end
    end
  end

  always_comb begin
    slot_bad_set = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (gerr_i[r] && !gerr_q[r]) slot_bad_set[req_slot_q[r]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_bad_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (intake && in_slot == SlotW'(s)) begin
          slot_bad_q[s] <= 1'b0;
        end else if (slot_bad_set[s]) begin
          slot_bad_q[s] <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Results: ErrGatherList for a job whose list was found bad, unless it was aborted
  // ------------------------------------------------------------------------------------------
  always_comb begin
    done_slot          = job_out.done_tag.slot;
    job_in.done_valid  = job_out.done_valid;
    job_out.done_ready = job_in.done_ready;
    job_in.done_tag    = job_out.done_tag;
    job_in.done_result = job_out.done_result;
    if (slot_bad_q[done_slot] && job_out.done_result.err_code != amp_pkg::ErrAborted) begin
      job_in.done_result.err_code = amp_pkg::ErrGatherList;
    end
  end

endmodule
