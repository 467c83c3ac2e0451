// amp_reg_router: routes one register access at a time to the unit that owns its region.
// Function: takes the access from the clock-domain crossing, registers it, decodes the region
//   (amp_pkg::Reg*Base) and presents it to one unit port: global registers, compression path,
//   inflate path, queue manager, or the performance and debug unit (counters, trace and debug
//   regions). It returns the unit's answer; an access whose unit does not answer within
//   TimeoutCycles cycles is answered SLVERR, and an address outside every region gets SLVERR.
//   Each unit port has its own request register, held until the unit answers, also past a
//   time-out: the late answer is then dropped, and accesses to that unit are answered SLVERR
//   without reaching it until it has answered. A unit whose Present
//   parameter is 0 is answered here from the map: registers read their reset value 0, writes
//   are accepted and dropped, and addresses inside the region that hold no register get SLVERR.
// Latency: 2 cycles from req_valid_i to the unit's req_valid, 1 cycle from its rsp_valid to
//   rsp_valid_o; 3 cycles for an absent unit or an unmapped address.
// Handshakes: req_valid_i sampled once, in StIdle (amp_sync_handshake's destination side,
//   which may drop it early after a register-domain reset and then drops the answer); one
//   rsp_valid_o per access taken. Unit ports follow amp_csr_if: req_valid held with a stable
//   req until the unit's one-cycle rsp_valid, dropped the cycle after it, never withdrawn.
// Hazards: a late answer is never taken for a later access: the unit's request stays up until
//   that answer, and no other access reaches the unit meanwhile.
module amp_reg_router #(
    parameter int unsigned TimeoutCycles = 64,
    parameter bit          CmpPresent    = 1'b1,
    parameter bit          InfPresent    = 1'b1,
    parameter bit          QmPresent     = 1'b1,
    parameter bit          DbgPresent    = 1'b1
) (
    // Core clock and synchronous active-low reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Access from the clock-domain crossing
    input  logic                  req_valid_i,
    input  amp_pkg::amp_csr_req_t req_i,
    output logic                  rsp_valid_o,
    output amp_pkg::amp_csr_rsp_t rsp_o,
    // Unit register ports
           amp_csr_if.host        global_csr,
           amp_csr_if.host        cmp_csr,
           amp_csr_if.host        inf_csr,
           amp_csr_if.host        qm_csr,
           amp_csr_if.host        dbg_csr
);

  localparam int unsigned AddrW = amp_pkg::CsrAddrW;
  localparam int unsigned TimerW = $clog2(TimeoutCycles);

  // Unit ports, in the order of the one-hot select.
  localparam int unsigned UnitGlobal = 0;
  localparam int unsigned UnitCmp = 1;
  localparam int unsigned UnitInf = 2;
  localparam int unsigned UnitQm = 3;
  localparam int unsigned UnitDbg = 4;
  localparam int unsigned NumUnits = 5;
  localparam logic [NumUnits-1:0] UnitPresent = {
    DbgPresent, QmPresent, InfPresent, CmpPresent, 1'b1
  };

  // Region sizes in bytes; each base is aligned to its size.
  localparam int unsigned GlobalBytes = 256;
  localparam int unsigned CmpBytes = 256;
  localparam int unsigned InfBytes = 256;
  localparam int unsigned QueueBytes = 64 * amp_pkg::RegQueueStride;
  localparam int unsigned PerfBytes = 2048;
  localparam int unsigned TraceBytes = 2048;
  localparam int unsigned DebugBytes = 4096;

  // Registers of each region that an absent unit answers for, as byte offsets [first, end):
  // they follow the SystemRDL map (rtl/regs/amp_cde_regs.rdl) and must change with it.
  localparam int unsigned CmpRegsEnd = 'h010;  // HASH_BANK_DROP[4]
  localparam int unsigned InfRegsEnd = 'h008;  // INF_STATUS[2]
  localparam int unsigned QueueRegsEnd = 'h030;  // RING_BASE_LO .. QDONE_COUNT, per queue
  localparam int unsigned PerfCtrlEnd = 'h00c;  // PERF_CTRL, PERF_OVF[2]
  localparam int unsigned PerfSelFirst = 'h100;  // PERF_SEL[48]
  localparam int unsigned PerfSelEnd = 'h1c0;
  localparam int unsigned PerfCntFirst = 'h200;  // PERF_CNT[48].LO, .HI
  localparam int unsigned PerfCntEnd = 'h380;
  localparam int unsigned TraceRegsEnd = 'h028;  // TRACE_CTRL .. TRACE_STATUS
  localparam int unsigned DebugRegsEnd = 'h018;  // DBG_HALT .. DBG_WIN_DATA

  localparam int unsigned NumRegions = 7;
  localparam int unsigned RegionBase[NumRegions] = '{
      32'(amp_pkg::RegGlobalBase),
      32'(amp_pkg::RegCmpBase),
      32'(amp_pkg::RegInfBase),
      32'(amp_pkg::RegQueueBase),
      32'(amp_pkg::RegPerfBase),
      32'(amp_pkg::RegTraceBase),
      32'(amp_pkg::RegDebugBase)
  };
  localparam int unsigned RegionBytes[NumRegions] = '{
      GlobalBytes,
      CmpBytes,
      InfBytes,
      QueueBytes,
      PerfBytes,
      TraceBytes,
      DebugBytes
  };

  if (TimeoutCycles < 2 || (TimeoutCycles & (TimeoutCycles - 1)) != 0) begin : gen_check_timeout
    $fatal(1, "amp_reg_router: TimeoutCycles must be a power of two of at least 2");
  end
  for (genvar r = 0; r < NumRegions; r++) begin : gen_check_region
    if ((RegionBase[r] & (RegionBytes[r] - 1)) != 0) begin : gen_misaligned
      $fatal(1, "amp_reg_router: region base %0d is not aligned to its size", r);
    end
  end

  typedef enum logic [1:0] {
    StIdle,
    StDecode,
    StBusy,
    StRsp
  } state_e;

  state_e                               state_q;
  state_e                               state_d;
  amp_pkg::amp_csr_req_t                req_q;
  logic                                 req_en;
  // Per-unit request registers: held from the hand-over to the unit's answer
  logic                  [NumUnits-1:0] unit_busy_q;
  logic                  [NumUnits-1:0] unit_busy_d;
  amp_pkg::amp_csr_req_t                unit_req_q     [NumUnits];
  logic                  [NumUnits-1:0] unit_load;
  logic                                 unit_held;
  logic                  [NumUnits-1:0] sel_q;
  logic                  [NumUnits-1:0] sel_d;
  logic                                 sel_en;
  logic                  [  TimerW-1:0] timer_q;
  logic                  [  TimerW-1:0] timer_d;
  amp_pkg::amp_csr_rsp_t                rsp_q;
  amp_pkg::amp_csr_rsp_t                rsp_d;
  logic                                 rsp_en;
  // Decode of req_q
  logic                  [NumUnits-1:0] region_hit;
  logic                                 region_mapped;
  logic                                 stub_reg_hit;
  logic                                 goes_to_unit;
  logic                  [   AddrW-1:0] cmp_offset;
  logic                  [   AddrW-1:0] inf_offset;
  logic                  [   AddrW-1:0] queue_offset;
  logic                  [   AddrW-1:0] perf_offset;
  logic                  [   AddrW-1:0] trace_offset;
  logic                  [   AddrW-1:0] debug_offset;
  logic                                 in_perf;
  logic                                 in_trace;
  logic                                 in_debug;
  // Unit ports as arrays
  logic                  [NumUnits-1:0] unit_rsp_valid;
  amp_pkg::amp_csr_rsp_t [NumUnits-1:0] unit_rsp;
  logic                                 sel_rsp_valid;
  amp_pkg::amp_csr_rsp_t                sel_rsp;
  logic                                 timeout;

  function automatic logic in_region(logic [AddrW-1:0] addr, logic [AddrW-1:0] base,
                                     int unsigned bytes);
    logic [AddrW-1:0] mask;
    mask = ~AddrW'(bytes - 1);
    return (addr & mask) == base;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request register: the crossing's payload is sampled once, in the core domain
  // ---------------------------------------------------------------------------------------------
  assign req_en = (state_q == StIdle) && req_valid_i;

  always_ff @(posedge clk_i) begin
    if (req_en) req_q <= req_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Region decode
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    in_perf                = in_region(req_q.addr, amp_pkg::RegPerfBase, PerfBytes);
    in_trace               = in_region(req_q.addr, amp_pkg::RegTraceBase, TraceBytes);
    in_debug               = in_region(req_q.addr, amp_pkg::RegDebugBase, DebugBytes);
    region_hit             = '0;
    region_hit[UnitGlobal] = in_region(req_q.addr, amp_pkg::RegGlobalBase, GlobalBytes);
    region_hit[UnitCmp]    = in_region(req_q.addr, amp_pkg::RegCmpBase, CmpBytes);
    region_hit[UnitInf]    = in_region(req_q.addr, amp_pkg::RegInfBase, InfBytes);
    region_hit[UnitQm]     = in_region(req_q.addr, amp_pkg::RegQueueBase, QueueBytes);
    region_hit[UnitDbg]    = in_perf || in_trace || in_debug;
    region_mapped          = |region_hit;
    goes_to_unit           = |(region_hit & UnitPresent);
    // The unit still owes the answer to an access that timed out
    unit_held              = |(region_hit & UnitPresent & unit_busy_q);
  end

  // Offsets inside each region, for the answers of absent units.
  always_comb begin
    cmp_offset   = req_q.addr & AddrW'(CmpBytes - 1);
    inf_offset   = req_q.addr & AddrW'(InfBytes - 1);
    queue_offset = req_q.addr & AddrW'(amp_pkg::RegQueueStride - 1);
    perf_offset  = req_q.addr & AddrW'(PerfBytes - 1);
    trace_offset = req_q.addr & AddrW'(TraceBytes - 1);
    debug_offset = req_q.addr & AddrW'(DebugBytes - 1);
  end

  always_comb begin
    stub_reg_hit = 1'b0;
    if (region_hit[UnitCmp]) stub_reg_hit = cmp_offset < AddrW'(CmpRegsEnd);
    if (region_hit[UnitInf]) stub_reg_hit = inf_offset < AddrW'(InfRegsEnd);
    if (region_hit[UnitQm]) stub_reg_hit = queue_offset < AddrW'(QueueRegsEnd);
    if (in_perf) begin
      stub_reg_hit = (perf_offset < AddrW'(PerfCtrlEnd)) ||
          (perf_offset >= AddrW'(PerfSelFirst) && perf_offset < AddrW'(PerfSelEnd)) ||
          (perf_offset >= AddrW'(PerfCntFirst) && perf_offset < AddrW'(PerfCntEnd));
    end
    if (in_trace) stub_reg_hit = trace_offset < AddrW'(TraceRegsEnd);
    if (in_debug) stub_reg_hit = debug_offset < AddrW'(DebugRegsEnd);
  end

  // ---------------------------------------------------------------------------------------------
  // Unit ports
  // ---------------------------------------------------------------------------------------------
  // A unit's request register is loaded at the hand-over and held until the unit answers.
  always_comb begin
    unit_load = '0;
    if (state_q == StDecode && goes_to_unit && !unit_held) begin
      unit_load = region_hit & UnitPresent;
    end
    unit_busy_d = (unit_busy_q & ~unit_rsp_valid) | unit_load;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unit_busy_q <= '0;
    end else begin
      unit_busy_q <= unit_busy_d;
    end
  end

  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit_req
    always_ff @(posedge clk_i) begin
      if (unit_load[u]) unit_req_q[u] <= req_q;
    end
  end

  always_comb begin
    global_csr.req_valid = unit_busy_q[UnitGlobal];
    cmp_csr.req_valid    = unit_busy_q[UnitCmp];
    inf_csr.req_valid    = unit_busy_q[UnitInf];
    qm_csr.req_valid     = unit_busy_q[UnitQm];
    dbg_csr.req_valid    = unit_busy_q[UnitDbg];
    global_csr.req       = unit_req_q[UnitGlobal];
    cmp_csr.req          = unit_req_q[UnitCmp];
    inf_csr.req          = unit_req_q[UnitInf];
    qm_csr.req           = unit_req_q[UnitQm];
    dbg_csr.req          = unit_req_q[UnitDbg];
  end

  always_comb begin
    unit_rsp_valid[UnitGlobal] = global_csr.rsp_valid;
    unit_rsp_valid[UnitCmp]    = cmp_csr.rsp_valid;
    unit_rsp_valid[UnitInf]    = inf_csr.rsp_valid;
    unit_rsp_valid[UnitQm]     = qm_csr.rsp_valid;
    unit_rsp_valid[UnitDbg]    = dbg_csr.rsp_valid;
    unit_rsp[UnitGlobal]       = global_csr.rsp;
    unit_rsp[UnitCmp]          = cmp_csr.rsp;
    unit_rsp[UnitInf]          = inf_csr.rsp;
    unit_rsp[UnitQm]           = qm_csr.rsp;
    unit_rsp[UnitDbg]          = dbg_csr.rsp;
  end

  // AND-OR multiplexer on the one-hot select; absent units never drive it.
  always_comb begin
    sel_rsp_valid = |(unit_rsp_valid & sel_q & UnitPresent);
    sel_rsp       = '0;
    for (int unsigned u = 0; u < NumUnits; u++) begin
      if (sel_q[u] && UnitPresent[u]) sel_rsp = sel_rsp | unit_rsp[u];
    end
    timeout = (timer_q == TimerW'(TimeoutCycles - 1)) && !sel_rsp_valid;
  end

  // ---------------------------------------------------------------------------------------------
  // Access FSM
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // No access: take the next one from the crossing
      StIdle: begin
        if (req_valid_i) state_d = StDecode;
      end
      // Access registered: hand it to its unit, or answer it here (also when the unit still
      // owes the answer to a timed-out access)
      StDecode: begin
        state_d = (goes_to_unit && !unit_held) ? StBusy : StRsp;
      end
      // Unit holds the access: wait for its answer or the time-out
      StBusy: begin
        if (sel_rsp_valid || timeout) state_d = StRsp;
      end
      // Answer to the crossing for one cycle; the crossing drops its request in the next cycle
      StRsp: begin
        state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // Unit select, set in StDecode and held while the unit works.
  assign sel_en = (state_q == StDecode);
  assign sel_d  = (goes_to_unit && !unit_held) ? region_hit : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else if (sel_en) begin
      sel_q <= sel_d;
    end
  end

  // Time-out counter: cycles the unit has held the access.
  always_comb begin
    timer_d = timer_q;
    if (state_q == StDecode) begin
      timer_d = '0;
    end else if (state_q == StBusy) begin
      timer_d = timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_d;
    end
  end

  // Response: from an absent unit's map (reads 0, writes dropped), an unmapped address, the
  // unit's answer or the time-out.
  always_comb begin
    rsp_en = 1'b0;
    rsp_d  = '0;
    if (state_q == StDecode && !goes_to_unit) begin
      rsp_en      = 1'b1;
      rsp_d.error = !region_mapped || !stub_reg_hit;
    end else if (state_q == StDecode && unit_held) begin
      rsp_en      = 1'b1;
      rsp_d.error = 1'b1;
    end else if (state_q == StBusy && sel_rsp_valid) begin
      rsp_en = 1'b1;
      rsp_d  = sel_rsp;
    end else if (state_q == StBusy && timeout) begin
      rsp_en      = 1'b1;
      rsp_d.error = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_en) rsp_q <= rsp_d;
  end

  assign rsp_valid_o = (state_q == StRsp);
  assign rsp_o       = rsp_q;

endmodule
