// amp_dbg_halt: halt and step control of the debug and performance unit.
// Function: DBG_HALT.MODE = HALT_JOB halts the queue manager's dispatch (halt_o) and a step
//   lets one job go (step_o). HALT_BLOCK halts the dispatch too and raises hold on every lane
//   (compression, then inflate); a step goes to exactly one lane: the lowest-numbered lane
//   that is held and busy (standing before a block of its job) runs its next block; with no
//   such lane the step lets one job be dispatched and is kept until a lane stands before that
//   job's first block, and that lane (the lowest-numbered one, the first cycle any does) runs
//   it. HALTED is the mode's condition (job: dispatch idle and engines idle; block: dispatch
//   idle, every lane held, no step kept) seen SettleCycles cycles in a row, counted again
//   after every step.
// Latency: halt_o, hold and step one cycle after the mode write or the step request (a kept
//   step one cycle after its lane stands); HALTED SettleCycles + 1 cycles after its condition.
// Handshakes: none; step_req_i, step_o, blk_step_o and step_evt_o are one-cycle pulses.
module amp_dbg_halt #(
    parameter int unsigned NumLanes = 6
) (
    // Clock and synchronous active-low reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // DBG_HALT.MODE and a DBG_STEP write of 1
    input  logic [         1:0] mode_i,
    input  logic                step_req_i,
    // Queue manager: dispatch holds no job in hand-over; the engines hold no job
    input  logic                disp_idle_i,
    input  logic                engines_idle_i,
    // Queue manager's dispatch halt and job step
    output logic                halt_o,
    output logic                step_o,
    // Block hold and step of every lane (compression lanes, then inflate lanes)
    output logic                blk_hold_o,
    output logic [NumLanes-1:0] blk_step_o,
    input  logic [NumLanes-1:0] blk_held_i,
    input  logic [NumLanes-1:0] blk_busy_i,
    // DBG_STATUS, and the trace's events (halted rises, a step) with the mode
    output logic                halted_o,
    output logic [         1:0] where_o,
    output logic                halted_rise_o,
    output logic                step_evt_o
);

  // DBG_HALT.MODE and DBG_STATUS.WHERE encodings (register map)
  localparam logic [1:0] HaltNone = 2'd0;
  localparam logic [1:0] HaltJob = 2'd1;
  localparam logic [1:0] HaltBlock = 2'd2;
  localparam logic [1:0] WhereNone = 2'd0;
  localparam logic [1:0] WhereJob = 2'd1;
  localparam logic [1:0] WhereBlock = 2'd2;
  // Cycles the halt condition must hold: covers a lane's held falling up to 3 cycles after a
  // step and a job's hand-over between the dispatch and an engine.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  if (NumLanes < 1) begin : gen_check_lanes
    $fatal(1, "amp_dbg_halt: NumLanes must be at least 1");
  end

  logic [         1:0] mode_q;
  logic                job_mode;
  logic                block_mode;
  logic                cond;
  logic [ SettleW-1:0] settle_q;
  logic                halted_q;
  logic                halted_d;
  logic                job_step_q;
  logic [NumLanes-1:0] blk_step_q;
  logic [NumLanes-1:0] blk_step_d;
  logic                step_evt_q;
  logic                kept_q;
  logic                kept_d;
  logic [NumLanes-1:0] blk_ready;
  logic [NumLanes-1:0] blk_pick;
  logic                blk_any;
  logic                step_blk;
  logic                step_job;

  // Lowest set bit of a vector, one-hot
  function automatic logic [NumLanes-1:0] lowest_one(input logic [NumLanes-1:0] vec);
    logic [NumLanes-1:0] below;
    below = vec << 1;
    for (int unsigned shift = 1; shift < NumLanes; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  // Mode register: a copy of DBG_HALT.MODE, so that hold and halt_o come from flops.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= HaltNone;
    end else begin
      mode_q <= mode_i;
    end
  end

  assign job_mode   = (mode_q == HaltJob);
  assign block_mode = (mode_q == HaltBlock);

  // Halt condition of the mode
  always_comb begin
    cond = 1'b0;
    if (job_mode) cond = disp_idle_i && engines_idle_i;
    if (block_mode) cond = disp_idle_i && (&blk_held_i) && !kept_q;
  end

  // Settle count: the condition in SettleCycles cycles in a row, none of them a step's.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!cond || step_req_i || job_step_q || (|blk_step_q)) begin
      settle_q <= '0;
    end else if (settle_q != SettleW'(SettleCycles)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign halted_d = cond && (settle_q == SettleW'(SettleCycles)) && !job_step_q && !(|blk_step_q);

  // Block step target: the lowest-numbered lane standing held before a block of its job. A
  // step with no such lane dispatches one job and is kept for the first lane that stands
  // before a block of it; the kept step is dropped when the mode leaves HALT_BLOCK.
  always_comb begin
    blk_ready  = blk_held_i & blk_busy_i;
    blk_pick   = lowest_one(blk_ready);
    blk_any    = (blk_ready != '0);
    step_blk   = step_req_i && (mode_i == HaltBlock) && block_mode;
    step_job   = step_req_i && (mode_i == HaltJob);
    blk_step_d = '0;
    kept_d     = kept_q;
    if (mode_i != HaltBlock) begin
      kept_d = 1'b0;
    end else if (kept_q && blk_any) begin
      blk_step_d = blk_pick;
      kept_d     = 1'b0;
    end else if (step_blk && !kept_q) begin
      if (blk_any) begin
        blk_step_d = blk_pick;
      end else begin
        kept_d = 1'b1;
      end
    end
  end

  // Step pulses: the job step to the queue manager (HALT_JOB, or the dispatch of a kept block
  // step), the block step to one lane.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halted_q   <= 1'b0;
      job_step_q <= 1'b0;
      blk_step_q <= '0;
      kept_q     <= 1'b0;
      step_evt_q <= 1'b0;
    end else begin
      halted_q   <= halted_d;
      job_step_q <= step_job || (kept_d && !kept_q);
      blk_step_q <= blk_step_d;
      kept_q     <= kept_d;
      step_evt_q <= step_job || step_blk;
    end
  end

  assign halt_o        = job_mode || block_mode;
  assign step_o        = job_step_q;
  assign blk_hold_o    = block_mode;
  assign blk_step_o    = blk_step_q;
  assign halted_o      = halted_q && (job_mode || block_mode);
  assign where_o       = !halted_o ? WhereNone : (block_mode ? WhereBlock : WhereJob);
  assign halted_rise_o = halted_d && !halted_q;
  assign step_evt_o    = step_evt_q;

endmodule
