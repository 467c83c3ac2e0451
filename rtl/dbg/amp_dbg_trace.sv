// amp_dbg_trace: on-chip event trace of the debug and performance unit.
// Function: while enabled, formats events (doorbells, dispatches of each path, completions,
//   AXI4 read and write error responses, halts and steps) into 64-bit entries
//   (doc/units/debug_perf.rst), holds each kind in a one-entry holding register and writes one
//   entry a cycle, in fixed priority, into an Entries x 64 RAM that wraps. The trigger (queue:
//   doorbell, dispatch and completion entries; whole 32-bit job ID: dispatch and completion
//   entries; error: completions with an error code and AXI4 error entries) marks its entry;
//   POST_DEPTH entries later (clamped to Entries - 1) the trace stops. An event whose holding
//   register is full is counted as dropped; a matching one fires the trigger all the same.
// Latency: event to its RAM write: 1 cycle when its holding register wins; rd_en_i to
//   rd_data_o: 1 cycle.
// Handshakes: none; events are never stalled. restart_i (one cycle) empties the trace.
// Hazards: a read of the entry written in the same cycle returns either entry; read while
//   stopped or disabled. Entries not written since reset or the last restart read 0.
module amp_dbg_trace #(
    parameter  int unsigned Entries = 512,
    localparam int unsigned IdxW    = $clog2(Entries),
    localparam int unsigned AxiIdW  = amp_cfg_pkg::AxiIdW
) (
    // Clock and synchronous active-low reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Cycle counter
    input  logic                 [      63:0] cycle_i,
    // Control: enable, restart pulse, trigger kind and value, post-trigger depth
    input  logic                              enable_i,
    input  logic                              restart_i,
    input  logic                 [       1:0] trig_kind_i,
    input  logic                 [      23:0] trig_value_i,
    input  logic                 [       7:0] trig_job_hi_i,
    input  logic                 [       9:0] post_depth_i,
    // Events
    input  amp_pkg::amp_qm_evt_t              qm_evt_i,
    input  logic                              rd_err_i,
    input  logic                 [AxiIdW-1:0] rd_err_id_i,
    input  logic                 [       1:0] rd_err_resp_i,
    input  logic                              wr_err_i,
    input  logic                 [AxiIdW-1:0] wr_err_id_i,
    input  logic                 [       1:0] wr_err_resp_i,
    // Halt and step events, with the halt mode for their code field
    input  logic                              halted_i,
    input  logic                              step_i,
    input  logic                 [       1:0] mode_i,
    // Read-back
    input  logic                              rd_en_i,
    input  logic                 [  IdxW-1:0] rd_idx_i,
    output logic                 [      63:0] rd_data_o,
    // Status
    output logic                 [  IdxW-1:0] wr_idx_o,
    output logic                              wrapped_o,
    output logic                              triggered_o,
    output logic                              stopped_o,
    output logic                 [       7:0] drops_o
);

  // Entry kinds (bits 63:60) and trigger kinds (TRACE_TRIG.KIND; TRIG_NONE never matches)
  localparam logic [3:0] KindDoorbell = 4'd1;
  localparam logic [3:0] KindDispatch = 4'd2;
  localparam logic [3:0] KindCmpl = 4'd3;
  localparam logic [3:0] KindAxiErr = 4'd4;
  localparam logic [3:0] KindHalted = 4'd5;
  localparam logic [3:0] KindStep = 4'd6;
  localparam logic [1:0] TrigQueue = 2'd1;
  localparam logic [1:0] TrigJobId = 2'd2;
  localparam logic [1:0] TrigError = 2'd3;
  // Holding registers, in write priority order
  localparam int unsigned HoldRdErr = 0;
  localparam int unsigned HoldWrErr = 1;
  localparam int unsigned HoldCmpl = 2;
  localparam int unsigned HoldDispCmp = 3;
  localparam int unsigned HoldDispInf = 4;
  localparam int unsigned HoldDoorbell = 5;
  localparam int unsigned HoldDebug = 6;
  localparam int unsigned NumHold = 7;
  localparam int unsigned PostW = 10;
  localparam int unsigned DropW = $clog2(NumHold + 1);
  // POST_DEPTH is clamped to the entries after the trigger entry that the RAM holds.
  localparam logic [PostW-1:0] PostMax = PostW'(Entries - 1);

  if (Entries < 2 || (Entries & (Entries - 1)) != 0 || Entries > 1024) begin : gen_check_entries
    $fatal(1, "amp_dbg_trace: Entries must be a power of two from 2 to 1024");
  end

  typedef struct packed {
    logic [3:0]                    kind;
    logic                          trig;
    logic                          path;
    logic [amp_pkg::QueueIdxW-1:0] queue_idx;
    logic [7:0]                    code;
    logic [23:0]                   value;
    logic [19:0]                   stamp;
  } trace_entry_t;

  // -------------------------------------------------------------------------------------------
  // Event formatting and trigger match
  // -------------------------------------------------------------------------------------------
  trace_entry_t [           NumHold-1:0] ev_entry;
  logic         [           NumHold-1:0] ev_valid;
  logic         [           NumHold-1:0] ev_match;
  logic                                  capture_en;

  logic         [                  31:0] trig_job_id;
  logic         [                   7:0] trig_code;
  logic         [amp_pkg::QueueIdxW-1:0] trig_queue;
  logic                                  trig_on_queue;
  logic                                  trig_on_job;
  logic                                  trig_on_error;

  // Trigger operands: the queue index (VALUE's low bits), the whole job ID (TRACE_TRIG_HI's
  // bits 31:24 above VALUE) and the error code (VALUE's low byte, 0 for any error).
  always_comb begin
    trig_job_id   = {trig_job_hi_i, trig_value_i};
    trig_code     = trig_value_i[7:0];
    trig_queue    = trig_value_i[amp_pkg::QueueIdxW-1:0];
    trig_on_queue = (trig_kind_i == TrigQueue);
    trig_on_job   = (trig_kind_i == TrigJobId);
    trig_on_error = (trig_kind_i == TrigError);
  end

  // The job error code an AXI4 error response gives (doc/descriptors.rst), for the trigger.
  function automatic logic [7:0] axi_err_code(input logic write, input logic [1:0] resp);
    logic decerr;
    decerr = (resp == amp_pkg::RespDecerr);
    if (write) return decerr ? 8'(amp_pkg::ErrWrDecerr) : 8'(amp_pkg::ErrWrSlverr);
    return decerr ? 8'(amp_pkg::ErrRdDecerr) : 8'(amp_pkg::ErrRdSlverr);
  endfunction

  always_comb begin
    ev_entry = '0;
    for (int unsigned h = 0; h < NumHold; h++) ev_entry[h].stamp = cycle_i[19:0];
    ev_valid = '0;
    ev_match = '0;
    // AXI4 read and write errors
    ev_valid[HoldRdErr] = rd_err_i;
    ev_entry[HoldRdErr].kind = KindAxiErr;
    ev_entry[HoldRdErr].code = 8'(rd_err_resp_i);
    ev_entry[HoldRdErr].value = 24'(rd_err_id_i);
    ev_match[HoldRdErr] = trig_on_error &&
        (trig_code == 8'd0 || trig_code == axi_err_code(1'b0, rd_err_resp_i));
    ev_valid[HoldWrErr] = wr_err_i;
    ev_entry[HoldWrErr].kind = KindAxiErr;
    ev_entry[HoldWrErr].path = 1'b1;
    ev_entry[HoldWrErr].code = 8'(wr_err_resp_i);
    ev_entry[HoldWrErr].value = 24'(wr_err_id_i);
    ev_match[HoldWrErr] = trig_on_error &&
        (trig_code == 8'd0 || trig_code == axi_err_code(1'b1, wr_err_resp_i));
    // Completions
    ev_valid[HoldCmpl] = qm_evt_i.cmpl_valid;
    ev_entry[HoldCmpl].kind = KindCmpl;
    ev_entry[HoldCmpl].queue_idx = qm_evt_i.cmpl_queue;
    ev_entry[HoldCmpl].code = 8'(qm_evt_i.cmpl_err);
    ev_entry[HoldCmpl].value = qm_evt_i.cmpl_job_id[23:0];
    ev_match[HoldCmpl] = (trig_on_error && (qm_evt_i.cmpl_err != amp_pkg::ErrNone) &&
                          (trig_code == 8'd0 || trig_code == 8'(qm_evt_i.cmpl_err))) ||
                         (trig_on_queue && (qm_evt_i.cmpl_queue == trig_queue)) ||
                         (trig_on_job && (qm_evt_i.cmpl_job_id == trig_job_id));
    // Dispatches
    ev_valid[HoldDispCmp] = qm_evt_i.disp_cmp.valid;
    ev_entry[HoldDispCmp].kind = KindDispatch;
    ev_entry[HoldDispCmp].queue_idx = qm_evt_i.disp_cmp.tag.queue;
    ev_entry[HoldDispCmp].code = 8'(qm_evt_i.disp_cmp.opcode);
    ev_entry[HoldDispCmp].value = qm_evt_i.disp_cmp.job_id[23:0];
    ev_match[HoldDispCmp] = (trig_on_queue && (qm_evt_i.disp_cmp.tag.queue == trig_queue)) ||
                            (trig_on_job && (qm_evt_i.disp_cmp.job_id == trig_job_id));
    ev_valid[HoldDispInf] = qm_evt_i.disp_inf.valid;
    ev_entry[HoldDispInf].kind = KindDispatch;
    ev_entry[HoldDispInf].path = 1'b1;
    ev_entry[HoldDispInf].queue_idx = qm_evt_i.disp_inf.tag.queue;
    ev_entry[HoldDispInf].code = 8'(qm_evt_i.disp_inf.opcode);
    ev_entry[HoldDispInf].value = qm_evt_i.disp_inf.job_id[23:0];
    ev_match[HoldDispInf] = (trig_on_queue && (qm_evt_i.disp_inf.tag.queue == trig_queue)) ||
                            (trig_on_job && (qm_evt_i.disp_inf.job_id == trig_job_id));
    // Doorbells
    ev_valid[HoldDoorbell] = qm_evt_i.db_valid;
    ev_entry[HoldDoorbell].kind = KindDoorbell;
    ev_entry[HoldDoorbell].queue_idx = qm_evt_i.db_queue;
    ev_entry[HoldDoorbell].value = qm_evt_i.db_tail;
    ev_match[HoldDoorbell] = trig_on_queue && (qm_evt_i.db_queue == trig_queue);
    // Halt and step
    ev_valid[HoldDebug] = halted_i || step_i;
    ev_entry[HoldDebug].kind = step_i ? KindStep : KindHalted;
    ev_entry[HoldDebug].code = 8'(mode_i);
  end

  // -------------------------------------------------------------------------------------------
  // Holding registers and the write pick
  // -------------------------------------------------------------------------------------------
  trace_entry_t [NumHold-1:0] hold_q;
  logic         [NumHold-1:0] hold_valid_q;
  logic         [NumHold-1:0] hold_valid_d;
  logic         [NumHold-1:0] hold_load;
  logic         [NumHold-1:0] pick;
  logic         [NumHold-1:0] trig_set;
  logic                       armed_q;
  logic                       wr_en;
  trace_entry_t               wr_entry;
  logic         [  DropW-1:0] drop_cnt;
  logic                       drop_trig;

  assign capture_en = enable_i && !stopped_o && !restart_i;

  // Fixed priority: the lowest index holding a valid entry is written. Once the trace has
  // stopped nothing more is written: entries still held then stay held until a restart clears
  // them, so the RAM keeps exactly POST_DEPTH entries after the trigger entry.
  always_comb begin
    pick = '0;
    for (int h = NumHold - 1; h >= 0; h--) begin
      if (hold_valid_q[h] && !stopped_o) pick = NumHold'(1) << h;
    end
    wr_en    = |pick;
    wr_entry = '0;
    for (int unsigned h = 0; h < NumHold; h++) begin
      if (pick[h]) wr_entry = wr_entry | hold_q[h];
    end
  end

  // A holding register takes its event when it is empty or written in this cycle. The trigger
  // marks the first matching event captured since the trace was armed; the lowest index wins
  // when two match in one cycle. A matching event that finds its holding register full is
  // dropped (and counted) but still fires the trigger when no captured event marks it in that
  // cycle: the trace is then triggered with no marked entry, and the post-trigger count runs
  // from the next entry written.
  always_comb begin
    logic taken;
    logic drop_match;
    taken      = 1'b0;
    drop_match = 1'b0;
    hold_load  = '0;
    trig_set   = '0;
    drop_cnt   = '0;
    for (int unsigned h = 0; h < NumHold; h++) begin
      if (capture_en && ev_valid[h]) begin
        if (!hold_valid_q[h] || pick[h]) begin
          hold_load[h] = 1'b1;
          trig_set[h]  = armed_q && ev_match[h] && !taken;
          taken        = taken || trig_set[h];
        end else begin
          drop_cnt   = drop_cnt + 1'b1;
          drop_match = drop_match || ev_match[h];
        end
      end
    end
    drop_trig = armed_q && drop_match && !taken;
    hold_valid_d = (hold_valid_q & ~pick) | hold_load;
    if (restart_i) hold_valid_d = '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      armed_q      <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      if (restart_i || |trig_set || drop_trig) armed_q <= restart_i;
    end
  end

  for (genvar h = 0; h < NumHold; h++) begin : gen_hold
    always_ff @(posedge clk_i) begin
      if (hold_load[h]) begin
        hold_q[h]      <= ev_entry[h];
        hold_q[h].trig <= trig_set[h];
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Write pointer, trigger and stop
  // -------------------------------------------------------------------------------------------
  logic [ IdxW-1:0] wr_idx_q;
  logic             wrapped_q;
  logic             triggered_q;
  logic             stopped_q;
  logic [PostW-1:0] post_left_q;
  logic [      7:0] drops_q;
  logic [      8:0] drops_sum;
  logic             post_done;
  logic [PostW-1:0] post_eff;

  assign post_eff = (post_depth_i > PostMax) ? PostMax : post_depth_i;
  assign drops_sum = 9'(drops_q) + 9'(drop_cnt);

  // The trigger entry with POST_DEPTH 0, or the last post-trigger entry, stops the trace. A
  // trigger fired by a dropped event with POST_DEPTH 0 stops it at once.
  assign post_done = (drop_trig && (post_eff == '0)) ||
                     (wr_en && (wr_entry.trig ? (post_eff == '0) :
                               (triggered_q && post_left_q == PostW'(1))));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      wr_idx_q    <= '0;
      wrapped_q   <= 1'b0;
      triggered_q <= 1'b0;
      stopped_q   <= 1'b0;
      post_left_q <= '0;
      drops_q     <= '0;
    end else begin
      if (wr_en) begin
        wr_idx_q <= wr_idx_q + 1'b1;
        if (wr_idx_q == '1) wrapped_q <= 1'b1;
        if (wr_entry.trig) begin
          triggered_q <= 1'b1;
          post_left_q <= post_eff;
        end else if (triggered_q) begin
          post_left_q <= post_left_q - 1'b1;
        end
      end
      // A dropped trigger event: no entry is marked; the next entries written count down.
      if (drop_trig) begin
        triggered_q <= 1'b1;
        post_left_q <= post_eff;
      end
      if (post_done) stopped_q <= 1'b1;
      drops_q <= drops_sum[8] ? 8'hFF : drops_sum[7:0];
    end
  end

  // An entry not written since reset or the last restart reads 0 (the RAM itself is not reset).
  logic [63:0] ram_rd_data;
  logic        rd_written_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_written_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_written_q <= wrapped_q || (rd_idx_i < wr_idx_q);
    end
  end

  assign rd_data_o = rd_written_q ? ram_rd_data : '0;

  amp_ram_2p #(
      .Words(Entries),
      .DataW(64)
  ) u_trace_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_idx_i),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_idx_q),
      .wr_data_i(wr_entry)
  );

  assign wr_idx_o    = wr_idx_q;
  assign wrapped_o   = wrapped_q;
  assign triggered_o = triggered_q;
  assign stopped_o   = stopped_q;
  assign drops_o     = drops_q;

  logic unused_sigs;
  assign unused_sigs = ^{cycle_i[63:20], qm_evt_i.disp_cmp.tag.slot, qm_evt_i.disp_inf.tag.slot,
                         qm_evt_i.cmpl_slot, qm_evt_i.cmpl_nop, qm_evt_i.cmpl_local,
                         qm_evt_i.cmpl_start, qm_evt_i.cmpl_consumed, qm_evt_i.cmpl_produced,
                         qm_evt_i.cache_full, qm_evt_i.disp_idle};

endmodule
