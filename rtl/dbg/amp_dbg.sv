// amp_dbg: debug and performance unit of Amphora-CDE (doc/units/debug_perf.rst).
// Function: answers the PERF, TRACE and DBG register regions; holds the performance counters
//   (amp_dbg_cnt) over the event fan-in (amp_dbg_events), the on-chip event trace
//   (amp_dbg_trace) and the job trace ring (amp_dbg_ring, write requester ring_wr); halts at
//   a job or block boundary and steps (amp_dbg_halt); reads the units' storage through the
//   debug window (amp_dbg_win, one read at a time).
// Latency: a register access is answered 2 cycles after req_valid, a DBG_WIN_DATA read that
//   goes to a target 3 cycles after the target's answer; register writes act in the cycle
//   after the request; halt_o, step_o and the lanes' hold and step are registered.
// Handshakes: csr per amp_csr_if (one rsp_valid per request, req_valid dropped in the cycle
//   after it); ring_wr per amp_wr_if; the event inputs are sampled every cycle and never
//   stalled.
module amp_dbg #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer
) (
    // Clock and synchronous active-low reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Register port: the PERF, TRACE and DBG regions
           amp_csr_if.unit               csr,
    // Cycle counter of the register block
    input  logic                  [63:0] cycle_i,
    // Unit events, registered at their source
    input  amp_pkg::amp_qm_evt_t         qm_evt_i,
    input  amp_pkg::amp_cmp_evt_t        cmp_evt_i,
    input  amp_pkg::amp_inf_evt_t        inf_evt_i,
    // AXI4 manager channels (observed)
           amp_axi_rd_if.monitor         axi_rd,
           amp_axi_wr_if.monitor         axi_wr,
    // Trace ring write requester
           amp_wr_if.requester           ring_wr,
    // Halt and step of the queue manager's dispatch; engines hold no job
    output logic                         halt_o,
    output logic                         step_o,
    input  logic                         engines_idle_i,
    // Block-boundary hold and step of each compression and inflate lane
           amp_dbg_blk_if.ctrl           blk_cmp       [amp_cfg_pkg::num_cmp_lanes(Config)],
           amp_dbg_blk_if.ctrl           blk_inf       [amp_cfg_pkg::num_inf_lanes(Config)],
    // Debug window read ports: compression lanes' hash tables, histograms, code tables;
    // inflate lanes' histories
           amp_dbg_win_if.req            win_cmp_hash  [amp_cfg_pkg::num_cmp_lanes(Config)],
           amp_dbg_win_if.req            win_cmp_hist  [amp_cfg_pkg::num_cmp_lanes(Config)],
           amp_dbg_win_if.req            win_cmp_codes [amp_cfg_pkg::num_cmp_lanes(Config)],
           amp_dbg_win_if.req            win_inf_hist  [amp_cfg_pkg::num_inf_lanes(Config)],
    // Status: halted (DBG_STATUS.HALTED, STATUS.HALTED), counter overflow (IRQ cause, level)
    output logic                         halted_o,
    output logic                         cnt_ovf_o
);

  import amp_dbg_pkg::*;

  localparam int unsigned NumCnt = amp_cfg_pkg::num_perf_counters(Config);
  localparam int unsigned TraceEntries = amp_cfg_pkg::trace_entries(Config);
  localparam int unsigned TraceIdxW = $clog2(TraceEntries);
  localparam int unsigned CntIdxW = $clog2(NumCnt);
  localparam int unsigned NumCmpLanes = amp_cfg_pkg::num_cmp_lanes(Config);
  localparam int unsigned NumInfLanes = amp_cfg_pkg::num_inf_lanes(Config);
  localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config);
  localparam int unsigned IncW = amp_pkg::EvtBytesW;
  localparam int unsigned MaxCnt = 48;
  localparam int unsigned AddrW = amp_pkg::CsrAddrW;

  // Register word offsets inside the regions (register map, rtl/regs/amp_cde_regs.rdl)
  localparam logic [10:0] PerfCtrl = 11'h000;
  localparam logic [10:0] PerfOvf0 = 11'h004;
  localparam logic [10:0] PerfOvf1 = 11'h008;
  localparam logic [10:0] PerfSelFirst = 11'h100;
  localparam logic [10:0] PerfCntFirst = 11'h200;
  localparam logic [10:0] TraceCtrl = 11'h000;
  localparam logic [10:0] TraceTrig = 11'h004;
  localparam logic [10:0] TraceBaseLo = 11'h008;
  localparam logic [10:0] TraceBaseHi = 11'h00c;
  localparam logic [10:0] TraceSize = 11'h010;
  localparam logic [10:0] TraceHead = 11'h014;
  localparam logic [10:0] TraceRdIdx = 11'h018;
  localparam logic [10:0] TraceRdLo = 11'h01c;
  localparam logic [10:0] TraceRdHi = 11'h020;
  localparam logic [10:0] TraceStatus = 11'h024;
  localparam logic [10:0] TraceTrigHi = 11'h028;
  localparam logic [11:0] DbgHalt = 12'h000;
  localparam logic [11:0] DbgStep = 12'h004;
  localparam logic [11:0] DbgStatus = 12'h008;
  localparam logic [11:0] DbgWinSel = 12'h00c;
  localparam logic [11:0] DbgWinAddr = 12'h010;
  localparam logic [11:0] DbgWinData = 12'h014;
  // DBG_HALT.MODE encoding
  localparam logic [1:0] HaltNone = 2'd0;
  localparam int unsigned NumBlkLanes = NumCmpLanes + NumInfLanes;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_dbg: unknown Config");
  end
  if (NumCnt < 2 || NumCnt > MaxCnt || TraceEntries > 1024) begin : gen_check_sizes
    $fatal(1, "amp_dbg: counters or trace entries outside the register map");
  end

  // Bytes of a register that a write changes
  function automatic logic [31:0] strb_mask(input logic [3:0] wstrb);
    return {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  endfunction

  // -------------------------------------------------------------------------------------------
  // Access decode (cycle A: req_valid and not yet answered)
  // -------------------------------------------------------------------------------------------
  logic        busy_q;
  logic        win_busy;
  logic        start;
  logic        wr;
  logic        rd;
  logic [31:0] wmask;
  logic [31:0] wdata;
  logic        in_perf;
  logic        in_trace;
  logic        in_debug;
  logic [10:0] perf_off;
  logic [10:0] trace_off;
  logic [11:0] debug_off;
  logic        sel_hit;
  logic        cnt_hit;
  logic [ 5:0] sel_num;
  logic [ 5:0] cnt_num;
  logic        hit;

  always_comb begin
    start     = csr.req_valid && !busy_q && !win_busy;
    wr        = start && csr.req.write;
    rd        = start && !csr.req.write;
    wmask     = strb_mask(csr.req.wstrb);
    wdata     = csr.req.wdata;
    in_perf   = (csr.req.addr & ~AddrW'(16'h07ff)) == amp_pkg::RegPerfBase;
    in_trace  = (csr.req.addr & ~AddrW'(16'h07ff)) == amp_pkg::RegTraceBase;
    in_debug  = (csr.req.addr & ~AddrW'(16'h0fff)) == amp_pkg::RegDebugBase;
    perf_off  = {csr.req.addr[10:2], 2'b00};
    trace_off = {csr.req.addr[10:2], 2'b00};
    debug_off = {csr.req.addr[11:2], 2'b00};
    sel_num   = perf_off[7:2];
    cnt_num   = perf_off[8:3];
    sel_hit   = in_perf && perf_off[10:8] == PerfSelFirst[10:8] && 32'(sel_num) < NumCnt;
    cnt_hit   = in_perf && perf_off[10:9] == PerfCntFirst[10:9] && 32'(cnt_num) < NumCnt;
  end

  // Addresses that hold a register of this configuration
  always_comb begin
    hit = 1'b0;
    if (in_perf) begin
      hit = (perf_off == PerfCtrl) || (perf_off == PerfOvf0) || (perf_off == PerfOvf1) ||
          sel_hit || cnt_hit;
    end
    if (in_trace) hit = (trace_off <= TraceTrigHi);
    if (in_debug) hit = (debug_off <= DbgWinData);
  end

  // -------------------------------------------------------------------------------------------
  // Control registers (written in cycle A)
  // -------------------------------------------------------------------------------------------
  logic        perf_en_q;
  logic        perf_freeze_q;
  logic        trace_en_q;
  logic        ring_en_q;
  logic [ 9:0] post_depth_q;
  logic [ 1:0] trig_kind_q;
  logic [23:0] trig_value_q;
  logic [ 7:0] trig_job_hi_q;
  logic [47:6] ring_base_q;
  logic [ 4:0] ring_log2_q;
  logic [ 9:0] trace_rd_idx_q;
  logic [ 1:0] halt_mode_q;
  logic [ 2:0] win_target_q;
  logic [ 3:0] win_lane_q;
  logic [23:0] win_addr_q;
  logic [31:0] ctrl_new;

  // New value of the addressed register under the write strobes (control registers only).
  always_comb begin
    logic [31:0] old;
    old = '0;
    if (in_perf && perf_off == PerfCtrl) old = {29'b0, perf_freeze_q, 1'b0, perf_en_q};
    if (in_trace) begin
      unique case (trace_off)
        TraceCtrl:   old = {6'b0, post_depth_q, 14'b0, ring_en_q, trace_en_q};
        TraceTrig:   old = {trig_value_q, 6'b0, trig_kind_q};
        TraceTrigHi: old = {24'b0, trig_job_hi_q};
        TraceBaseLo: old = {ring_base_q[31:6], 6'b0};
        TraceBaseHi: old = {16'b0, ring_base_q[47:32]};
        TraceSize:   old = {27'b0, ring_log2_q};
        TraceRdIdx:  old = {22'b0, trace_rd_idx_q};
        default:     old = '0;
      endcase
    end
    if (in_debug) begin
      unique case (debug_off)
        DbgHalt:    old = {30'b0, halt_mode_q};
        DbgWinSel:  old = {20'b0, win_lane_q, 5'b0, win_target_q};
        DbgWinAddr: old = {8'b0, win_addr_q};
        default:    old = '0;
      endcase
    end
    ctrl_new = (old & ~wmask) | (wdata & wmask);
  end

  logic wr_perf_ctrl;
  logic wr_trace_ctrl;
  logic wr_trace_trig;
  logic wr_trace_trig_hi;
  logic wr_base_lo;
  logic wr_base_hi;
  logic wr_size;
  logic wr_rd_idx;
  logic wr_halt;
  logic wr_step;
  logic wr_win_sel;
  logic wr_win_addr;

  always_comb begin
    wr_perf_ctrl     = wr && in_perf && perf_off == PerfCtrl;
    wr_trace_ctrl    = wr && in_trace && trace_off == TraceCtrl;
    wr_trace_trig    = wr && in_trace && trace_off == TraceTrig;
    wr_trace_trig_hi = wr && in_trace && trace_off == TraceTrigHi;
    wr_base_lo       = wr && in_trace && trace_off == TraceBaseLo;
    wr_base_hi       = wr && in_trace && trace_off == TraceBaseHi;
    wr_size          = wr && in_trace && trace_off == TraceSize;
    wr_rd_idx        = wr && in_trace && trace_off == TraceRdIdx;
    wr_halt          = wr && in_debug && debug_off == DbgHalt;
    wr_step          = wr && in_debug && debug_off == DbgStep;
    wr_win_sel       = wr && in_debug && debug_off == DbgWinSel;
    wr_win_addr      = wr && in_debug && debug_off == DbgWinAddr;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      perf_en_q      <= 1'b0;
      perf_freeze_q  <= 1'b0;
      trace_en_q     <= 1'b0;
      ring_en_q      <= 1'b0;
      post_depth_q   <= '0;
      trig_kind_q    <= '0;
      trig_value_q   <= '0;
      trig_job_hi_q  <= '0;
      ring_base_q    <= '0;
      ring_log2_q    <= '0;
      trace_rd_idx_q <= '0;
      halt_mode_q    <= HaltNone;
      win_target_q   <= '0;
      win_lane_q     <= '0;
      win_addr_q     <= '0;
    end else begin
      if (wr_perf_ctrl) begin
        perf_en_q     <= ctrl_new[0];
        perf_freeze_q <= ctrl_new[2];
      end
      if (wr_trace_ctrl) begin
        trace_en_q   <= ctrl_new[0];
        ring_en_q    <= ctrl_new[1];
        post_depth_q <= ctrl_new[25:16];
      end
      if (wr_trace_trig) begin
        trig_kind_q  <= ctrl_new[1:0];
        trig_value_q <= ctrl_new[31:8];
      end
      if (wr_trace_trig_hi) trig_job_hi_q <= ctrl_new[7:0];
      if (wr_base_lo) ring_base_q[31:6] <= ctrl_new[31:6];
      if (wr_base_hi) ring_base_q[47:32] <= ctrl_new[15:0];
      if (wr_size) ring_log2_q <= ctrl_new[4:0];
      if (wr_rd_idx) trace_rd_idx_q <= ctrl_new[9:0];
      if (wr_halt) halt_mode_q <= ctrl_new[1:0];
      if (wr_win_sel) begin
        win_target_q <= ctrl_new[2:0];
        win_lane_q   <= ctrl_new[11:8];
      end
      if (wr_win_addr) win_addr_q <= ctrl_new[23:0];
    end
  end

  // Command pulses and counter writes, registered: they act in the cycle after the request.
  logic               snapshot_q;
  logic               clear_q;
  logic               trace_restart_q;
  logic               ring_restart_q;
  logic               sel_wr_q;
  logic [CntIdxW-1:0] sel_idx_q;
  logic [SrcIdxW-1:0] sel_src_q;
  logic               load_q;
  logic [CntIdxW-1:0] load_idx_q;
  logic               load_hi_q;
  logic [       31:0] load_data_q;
  logic [ NumCnt-1:0] ovf_clr_q;
  logic [       63:0] ovf_clr_d;
  logic [       31:0] sel_word_q      [NumCnt];
  logic [       15:0] sel_new;

  always_comb begin
    ovf_clr_d = '0;
    if (wr && in_perf && perf_off == PerfOvf0) ovf_clr_d[31:0] = wdata & wmask;
    if (wr && in_perf && perf_off == PerfOvf1) ovf_clr_d[63:32] = wdata & wmask;
    sel_new = (sel_word_q[sel_num[CntIdxW-1:0]][15:0] & ~wmask[15:0]) | (wdata[15:0] & wmask[15:0]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snapshot_q      <= 1'b0;
      clear_q         <= 1'b0;
      trace_restart_q <= 1'b0;
      ring_restart_q  <= 1'b0;
      sel_wr_q        <= 1'b0;
      load_q          <= 1'b0;
      ovf_clr_q       <= '0;
    end else begin
      snapshot_q      <= wr_perf_ctrl && ctrl_new[1];
      clear_q         <= wr_perf_ctrl && ctrl_new[3];
      trace_restart_q <= wr_trace_ctrl && ctrl_new[0] && !trace_en_q;
      ring_restart_q  <= wr_trace_ctrl && ctrl_new[1] && !ring_en_q;
      sel_wr_q        <= wr && sel_hit;
      load_q          <= wr && cnt_hit;
      ovf_clr_q       <= ovf_clr_d[NumCnt-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr && sel_hit) begin
      sel_idx_q <= sel_num[CntIdxW-1:0];
      sel_src_q <= src_index(sel_new[7:0], sel_new[11:8], sel_new[15:12], NumCmpLanes, NumInfLanes);
    end
    if (wr && cnt_hit) begin
      load_idx_q  <= cnt_num[CntIdxW-1:0];
      load_hi_q   <= perf_off[2];
      load_data_q <= (wdata & wmask);
    end
  end

  // PERF_SEL words, read back as written (EVENT, LANE, SUB only).
  for (genvar c = 0; c < NumCnt; c++) begin : gen_sel_word
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        sel_word_q[c] <= '0;
      end else if (wr && sel_hit && sel_num[CntIdxW-1:0] == CntIdxW'(c)) begin
        sel_word_q[c] <= {16'b0, sel_new};
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------------------------
  logic                 [             NumSrc-1:0][IncW-1:0] src_inc;
  amp_pkg::amp_qm_evt_t                                     qm_evt;
  logic                                                     rd_err;
  logic                                                     wr_err;
  logic                 [amp_cfg_pkg::AxiIdW-1:0]           rd_err_id;
  logic                 [amp_cfg_pkg::AxiIdW-1:0]           wr_err_id;
  logic                 [                    1:0]           rd_err_resp;
  logic                 [                    1:0]           wr_err_resp;
  logic                 [                   31:0]           cnt_rd_lo;
  logic                 [                   31:0]           cnt_rd_hi;
  logic                 [             NumCnt-1:0]           ovf;
  logic                 [                   63:0]           trace_rd_data;
  logic                 [          TraceIdxW-1:0]           trace_wr_idx;
  logic                                                     trace_wrapped;
  logic                                                     trace_triggered;
  logic                                                     trace_stopped;
  logic                 [                    7:0]           trace_drops;
  logic                 [                   15:0]           ring_head;
  logic                 [                   15:0]           ring_drops;
  logic                                                     cnt_rd_en;
  logic                                                     trace_rd_en;
  logic                                                     halted_q;
  logic                                                     halted_rise;
  logic                                                     step_evt;

  amp_dbg_events #(
      .Config(Config)
  ) u_events (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cycle_i      (cycle_i),
      .qm_evt_i     (qm_evt_i),
      .cmp_evt_i    (cmp_evt_i),
      .inf_evt_i    (inf_evt_i),
      .axi_rd       (axi_rd),
      .axi_wr       (axi_wr),
      .src_inc_o    (src_inc),
      .qm_evt_o     (qm_evt),
      .rd_err_o     (rd_err),
      .wr_err_o     (wr_err),
      .rd_err_id_o  (rd_err_id),
      .wr_err_id_o  (wr_err_id),
      .rd_err_resp_o(rd_err_resp),
      .wr_err_resp_o(wr_err_resp)
  );

  assign cnt_rd_en = rd && cnt_hit;

  amp_dbg_cnt #(
      .NumCnt (NumCnt),
      .NumSrc (NumSrc),
      .IncW   (IncW),
      .SrcMask(amp_dbg_pkg::src_mask(Config))
  ) u_cnt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .src_inc_i  (src_inc),
      .count_en_i (perf_en_q && !perf_freeze_q),
      .clear_i    (clear_q),
      .snapshot_i (snapshot_q),
      .sel_wr_i   (sel_wr_q),
      .sel_idx_i  (sel_idx_q),
      .sel_src_i  (sel_src_q),
      .load_i     (load_q),
      .load_idx_i (load_idx_q),
      .load_hi_i  (load_hi_q),
      .load_data_i(load_data_q),
      .rd_en_i    (cnt_rd_en),
      .rd_idx_i   (cnt_num[CntIdxW-1:0]),
      .rd_lo_o    (cnt_rd_lo),
      .rd_hi_o    (cnt_rd_hi),
      .ovf_clr_i  (ovf_clr_q),
      .ovf_o      (ovf)
  );

  assign trace_rd_en = rd && in_trace && trace_off == TraceRdLo;

  amp_dbg_trace #(
      .Entries(TraceEntries)
  ) u_trace (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cycle_i      (cycle_i),
      .enable_i     (trace_en_q),
      .restart_i    (trace_restart_q),
      .trig_kind_i  (trig_kind_q),
      .trig_value_i (trig_value_q),
      .trig_job_hi_i(trig_job_hi_q),
      .post_depth_i (post_depth_q),
      .qm_evt_i     (qm_evt),
      .rd_err_i     (rd_err),
      .rd_err_id_i  (rd_err_id),
      .rd_err_resp_i(rd_err_resp),
      .wr_err_i     (wr_err),
      .wr_err_id_i  (wr_err_id),
      .wr_err_resp_i(wr_err_resp),
      .halted_i     (halted_rise),
      .step_i       (step_evt),
      .mode_i       (halt_mode_q),
      .rd_en_i      (trace_rd_en),
      .rd_idx_i     (trace_rd_idx_q[TraceIdxW-1:0]),
      .rd_data_o    (trace_rd_data),
      .wr_idx_o     (trace_wr_idx),
      .wrapped_o    (trace_wrapped),
      .triggered_o  (trace_triggered),
      .stopped_o    (trace_stopped),
      .drops_o      (trace_drops)
  );

  amp_dbg_ring #(
      .DataW(DataW)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cycle_i       (cycle_i),
      .enable_i      (ring_en_q),
      .restart_i     (ring_restart_q),
      .base_i        (ring_base_q),
      .log2_entries_i(ring_log2_q),
      .qm_evt_i      (qm_evt),
      .head_o        (ring_head),
      .drops_o       (ring_drops),
      .ring_wr       (ring_wr)
  );

  // -------------------------------------------------------------------------------------------
  // Halt and step (amp_dbg_halt): the dispatch halt, the lanes' block holds and steps
  // -------------------------------------------------------------------------------------------
  logic [NumBlkLanes-1:0] blk_held;
  logic [NumBlkLanes-1:0] blk_busy;
  logic [NumBlkLanes-1:0] blk_step;
  logic                   blk_hold;
  logic [            1:0] halt_where;

  for (genvar l = 0; l < NumCmpLanes; l++) begin : gen_blk_cmp
    assign blk_cmp[l].hold = blk_hold;
    assign blk_cmp[l].step = blk_step[l];
    assign blk_held[l]     = blk_cmp[l].held;
    assign blk_busy[l]     = blk_cmp[l].busy;
  end

  for (genvar i = 0; i < NumInfLanes; i++) begin : gen_blk_inf
    assign blk_inf[i].hold         = blk_hold;
    assign blk_inf[i].step         = blk_step[NumCmpLanes+i];
    assign blk_held[NumCmpLanes+i] = blk_inf[i].held;
    assign blk_busy[NumCmpLanes+i] = blk_inf[i].busy;
  end

  amp_dbg_halt #(
      .NumLanes(NumBlkLanes)
  ) u_halt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mode_i        (halt_mode_q),
      .step_req_i    (wr_step && wmask[0] && wdata[0]),
      .disp_idle_i   (qm_evt_i.disp_idle),
      .engines_idle_i(engines_idle_i),
      .halt_o        (halt_o),
      .step_o        (step_o),
      .blk_hold_o    (blk_hold),
      .blk_step_o    (blk_step),
      .blk_held_i    (blk_held),
      .blk_busy_i    (blk_busy),
      .halted_o      (halted_q),
      .where_o       (halt_where),
      .halted_rise_o (halted_rise),
      .step_evt_o    (step_evt)
  );

  assign halted_o  = halted_q;
  assign cnt_ovf_o = |ovf;

  // -------------------------------------------------------------------------------------------
  // Debug window (amp_dbg_win): a DBG_WIN_DATA read while halted, of a target and lane that
  // the configuration has, goes to the target; any other answers SLVERR from the decode.
  // -------------------------------------------------------------------------------------------
  logic        win_rd;
  logic        win_sel_ok;
  logic        win_start;
  logic        win_done;
  logic        win_err;
  logic [31:0] win_data;

  assign win_rd    = rd && in_debug && debug_off == DbgWinData;
  assign win_start = win_rd && win_sel_ok && halted_o;

  amp_dbg_win #(
      .NumCmpLanes(NumCmpLanes),
      .NumInfLanes(NumInfLanes)
  ) u_win (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (win_start),
      .target_i     (win_target_q),
      .lane_i       (win_lane_q),
      .addr_i       (win_addr_q),
      .sel_ok_o     (win_sel_ok),
      .busy_o       (win_busy),
      .done_o       (win_done),
      .err_o        (win_err),
      .data_o       (win_data),
      .win_cmp_hash (win_cmp_hash),
      .win_cmp_hist (win_cmp_hist),
      .win_cmp_codes(win_cmp_codes),
      .win_inf_hist (win_inf_hist)
  );

  // -------------------------------------------------------------------------------------------
  // Read data (cycle B, after the counter and trace RAM reads) and the answer (cycle C)
  // -------------------------------------------------------------------------------------------
  logic                         b_valid_q;
  logic                         b_error_q;
  logic                         b_write_q;
  logic                  [31:0] b_word_q;
  logic                         b_cnt_q;
  logic                         b_cnt_hi_q;
  logic                         b_trace_q;
  logic                  [31:0] trace_hi_q;
  logic                  [31:0] a_word;
  logic                  [63:0] ovf_word;
  logic                         a_error;
  amp_pkg::amp_csr_rsp_t        rsp_q;
  logic                         rsp_valid_q;

  assign ovf_word = 64'(ovf);

  // Read value of the registers that need no RAM or counter read.
  always_comb begin
    a_word = '0;
    if (in_perf) begin
      if (perf_off == PerfCtrl) a_word = {29'b0, perf_freeze_q, 1'b0, perf_en_q};
      if (perf_off == PerfOvf0) a_word = ovf_word[31:0];
      if (perf_off == PerfOvf1) a_word = ovf_word[63:32];
      if (sel_hit) a_word = sel_word_q[sel_num[CntIdxW-1:0]];
    end
    if (in_trace) begin
      unique case (trace_off)
        TraceCtrl:   a_word = {6'b0, post_depth_q, 14'b0, ring_en_q, trace_en_q};
        TraceTrig:   a_word = {trig_value_q, 6'b0, trig_kind_q};
        TraceBaseLo: a_word = {ring_base_q[31:6], 6'b0};
        TraceBaseHi: a_word = {16'b0, ring_base_q[47:32]};
        TraceSize:   a_word = {27'b0, ring_log2_q};
        TraceHead:   a_word = {ring_drops, ring_head};
        TraceRdIdx:  a_word = {22'b0, trace_rd_idx_q};
        TraceRdHi:   a_word = trace_hi_q;
        TraceTrigHi: a_word = {24'b0, trig_job_hi_q};
        TraceStatus: begin
          a_word = {
            trace_drops,
            5'b0,
            trace_stopped,
            trace_triggered,
            trace_wrapped,
            6'b0,
            10'(trace_wr_idx)
          };
        end
        default:     a_word = '0;
      endcase
    end
    if (in_debug) begin
      unique case (debug_off)
        DbgHalt:    a_word = {30'b0, halt_mode_q};
        DbgStatus:  a_word = {29'b0, halt_where, halted_o};
        DbgWinSel:  a_word = {20'b0, win_lane_q, 5'b0, win_target_q};
        DbgWinAddr: a_word = {8'b0, win_addr_q};
        default:    a_word = '0;
      endcase
    end
    // A DBG_WIN_DATA read that does not go to a target answers SLVERR.
    a_error = !hit || (win_rd && !win_start);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      b_valid_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      busy_q      <= csr.req_valid && (busy_q || start);
      b_valid_q   <= start && !win_start;
      rsp_valid_q <= b_valid_q || win_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      b_error_q  <= a_error;
      b_write_q  <= csr.req.write;
      b_word_q   <= a_word;
      b_cnt_q    <= cnt_hit;
      b_cnt_hi_q <= perf_off[2];
      b_trace_q  <= in_trace && trace_off == TraceRdLo;
    end
  end

  // A TRACE_RD_DATA_LO read latches the upper half of the entry for TRACE_RD_DATA_HI.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trace_hi_q <= '0;
    end else if (b_valid_q && !b_write_q && b_trace_q && !b_error_q) begin
      trace_hi_q <= trace_rd_data[63:32];
    end
  end

  // The window's answer and the register pipeline's never meet: the window's read is the
  // only access outstanding until it answers.
  always_ff @(posedge clk_i) begin
    if (win_done) begin
      rsp_q.error <= win_err;
      rsp_q.rdata <= win_err ? '0 : win_data;
    end else if (b_valid_q) begin
      rsp_q.error <= b_error_q;
      rsp_q.rdata <= '0;
      if (!b_write_q && !b_error_q) begin
        rsp_q.rdata <= b_word_q;
        if (b_cnt_q) rsp_q.rdata <= b_cnt_hi_q ? cnt_rd_hi : cnt_rd_lo;
        if (b_trace_q) rsp_q.rdata <= trace_rd_data[31:0];
      end
    end
  end

  // PERF_OVF bits of counters the configuration lacks are reserved: their W1C bits do nothing.
  logic unused_ovf_clr;
  assign unused_ovf_clr = ^ovf_clr_d;

  assign csr.rsp_valid  = rsp_valid_q;
  assign csr.rsp        = rsp_q;

endmodule
