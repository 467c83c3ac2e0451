// amp_regs_global: the global registers (ID, VERSION, CAPS0/1, CTRL, STATUS, IRQ_STATUS,
//   IRQ_MASK, IRQ_ERR_QUEUE, CYCLE_LO/HI, AXI_ATTR), the free-running 64-bit cycle counter
//   and the wired interrupt.
// Function: answers register accesses of the global region; offsets without a register get
//   rsp.error (SLVERR); writes to read-only registers are dropped. IRQ_STATUS bits are set by
//   irq_set_i (set wins over a simultaneous write-1-to-clear) and irq_o is high while a set bit
//   is not masked. A CYCLE_LO read latches the upper half of the same count for CYCLE_HI.
// Latency: rsp_valid one cycle after req_valid; irq_o two cycles after irq_set_i; cycle_o is
//   the counter register itself.
// Handshakes: amp_csr_if unit side. An access is taken when req_valid is high and no answer
//   was given in the cycle before, so the host must drop req_valid the cycle after rsp_valid.
// Timing: the upper counter half increments on a carry registered one cycle ahead, so no
//   path holds more than one 32-bit increment.
module amp_regs_global #(
    parameter  int unsigned Config       = amp_cfg_pkg::ConfigServer,
    // IRQ_STATUS causes, in bit order: job error, descriptor fault, counter overflow, doorbell
    // overflow.
    localparam int unsigned NumIrqCauses = 4
) (
    // Core clock and synchronous active-low reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Register access
           amp_csr_if.unit                          csr,
    // Cycle counter for completion stamps
    output logic           [                  63:0] cycle_o,
    // Interrupt causes: one bit per cause, each cycle high sets the cause
    input  logic           [      NumIrqCauses-1:0] irq_set_i,
    // Queue of the job error, descriptor fault or doorbell overflow set in this cycle
    input  logic           [amp_pkg::QueueIdxW-1:0] irq_queue_i,
    // STATUS inputs
    input  logic                                    status_busy_i,
    input  logic                                    status_halted_i,
    // CTRL outputs
    output logic                                    ctrl_enable_o,
    // AXI_ATTR outputs: AxCACHE and AxPROT of the AXI4 manager's reads and writes
    output logic           [                   3:0] axi_arcache_o,
    output logic           [                   3:0] axi_awcache_o,
    output logic           [                   2:0] axi_arprot_o,
    output logic           [                   2:0] axi_awprot_o,
    // Wired interrupt, level
    output logic                                    irq_o
);

  localparam int unsigned DataW = amp_pkg::CsrDataW;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned QueueIdxW = amp_pkg::QueueIdxW;
  // Word index inside the 256-byte global region.
  localparam int unsigned WordIdxW = 6;
  localparam int unsigned CycleHalfW = 32;

  // IRQ_STATUS bits
  localparam int unsigned IrqJobErrBit = 0;
  localparam int unsigned IrqDescFaultBit = 1;
  localparam int unsigned IrqCntOvfBit = 2;
  localparam int unsigned IrqDbOvfBit = 3;
  localparam logic [NumIrqCauses-1:0] IrqQueueCauses = NumIrqCauses'((1 << IrqJobErrBit) |
                                                                     (1 << IrqDescFaultBit) |
                                                                     (1 << IrqDbOvfBit));
  localparam logic [NumIrqCauses-1:0] IrqMaskReset = '1;
  localparam int unsigned IrqErrQueueValidBit = 31;

  // Register word indices (byte offset / 4), from the SystemRDL map.
  typedef enum logic [WordIdxW-1:0] {
    WordId          = 6'h00,
    WordVersion     = 6'h01,
    WordCaps0       = 6'h02,
    WordCaps1       = 6'h03,
    WordCtrl        = 6'h04,
    WordStatus      = 6'h05,
    WordIrqStatus   = 6'h06,
    WordIrqMask     = 6'h07,
    WordIrqErrQueue = 6'h08,
    WordCycleLo     = 6'h09,
    WordCycleHi     = 6'h0a,
    WordAxiAttr     = 6'h10
  } word_e;

  // AXI_ATTR fields and reset values (integration guide: AxCACHE normal, non-cacheable,
  // bufferable; AxPROT unprivileged, secure, data)
  typedef struct packed {
    logic       reserved1;
    logic [2:0] awprot;
    logic       reserved0;
    logic [2:0] arprot;
    logic [3:0] awcache;
    logic [3:0] arcache;
  } axi_attr_t;

  localparam axi_attr_t AxiAttrReset = '{
      reserved1: 1'b0,
      awprot: 3'b000,
      reserved0: 1'b0,
      arprot: 3'b000,
      awcache: 4'b0011,
      arcache: 4'b0011
  };

  // CAPS0 and CAPS1 fields
  typedef struct packed {
    logic [7:0] axi_bytes;
    logic [7:0] queues;
    logic [7:0] lane_bytes;
    logic [3:0] inf_lanes;
    logic [3:0] cmp_lanes;
  } caps0_t;

  typedef struct packed {
    logic [3:0] reserved1;
    logic [3:0] trace_entries_log2;
    logic [7:0] perf_counters;
    logic [3:0] reserved0;
    logic [3:0] window_log2;
    logic [3:0] hash_banks_log2;
    logic [3:0] hash_entries_log2;
  } caps1_t;

  localparam caps0_t Caps0 = '{
      axi_bytes: 8'(amp_cfg_pkg::axi_data_w(Config) / 8),
      queues: 8'(amp_cfg_pkg::num_queues(Config)),
      lane_bytes: 8'(amp_cfg_pkg::lane_bytes(Config)),
      inf_lanes: 4'(amp_cfg_pkg::num_inf_lanes(Config)),
      cmp_lanes: 4'(amp_cfg_pkg::num_cmp_lanes(Config))
  };

  localparam caps1_t Caps1 = '{
      reserved1: 4'd0,
      trace_entries_log2: 4'($clog2(amp_cfg_pkg::trace_entries(Config))),
      perf_counters: 8'(amp_cfg_pkg::num_perf_counters(Config)),
      reserved0: 4'd0,
      window_log2: 4'($clog2(amp_cfg_pkg::window_bytes(Config))),
      hash_banks_log2: 4'($clog2(amp_cfg_pkg::hash_banks(Config))),
      hash_entries_log2: 4'($clog2(amp_cfg_pkg::hash_entries(Config)))
  };

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_regs_global: unknown Config");
  end
  if (IrqJobErrBit >= NumIrqCauses || IrqDescFaultBit >= NumIrqCauses ||
      IrqCntOvfBit >= NumIrqCauses || IrqDbOvfBit >= NumIrqCauses) begin : gen_check_irq_bits
    $fatal(1, "amp_regs_global: an IRQ_STATUS bit lies outside the cause vector");
  end
  if (amp_cfg_pkg::num_queues(Config) > (1 << QueueIdxW)) begin : gen_check_queues
    $fatal(1, "amp_regs_global: IRQ_ERR_QUEUE.QUEUE is too narrow for the queue count");
  end

  logic                                     access;
  logic                                     wr_access;
  logic                                     rd_access;
  logic                  [    WordIdxW-1:0] word_idx;
  logic                                     byte0_en;
  logic                                     byte1_en;
  axi_attr_t                                axi_attr_q;
  axi_attr_t                                axi_attr_d;
  logic                  [       DataW-1:0] rdata;
  logic                                     rerror;
  logic                                     rsp_valid_q;
  amp_pkg::amp_csr_rsp_t                    rsp_q;
  amp_pkg::amp_csr_rsp_t                    rsp_d;
  logic                                     ctrl_enable_q;
  logic                                     ctrl_enable_d;
  logic                  [NumIrqCauses-1:0] irq_status_q;
  logic                  [NumIrqCauses-1:0] irq_status_d;
  logic                  [NumIrqCauses-1:0] irq_clear;
  logic                  [NumIrqCauses-1:0] irq_kept;
  logic                  [NumIrqCauses-1:0] irq_mask_q;
  logic                  [NumIrqCauses-1:0] irq_mask_d;
  logic                  [   QueueIdxW-1:0] err_queue_q;
  logic                                     err_queue_en;
  logic                                     irq_q;
  logic                                     irq_d;
  logic                  [  CycleHalfW-1:0] cycle_lo_q;
  logic                  [  CycleHalfW-1:0] cycle_lo_d;
  logic                  [  CycleHalfW-1:0] cycle_hi_d;
  logic                                     cycle_carry_d;
  logic                  [  CycleHalfW-1:0] cycle_hi_q;
  logic                                     cycle_carry_q;
  logic                  [  CycleHalfW-1:0] cycle_hi_latch_q;
  logic                                     cycle_hi_latch_en;
  logic                                     unused_req;

  // Byte offset bits and upper address bits are fixed by the router's region decode; strobes
  // of bytes 2 and 3 select no writable field.
  assign unused_req = ^{csr.req.addr[amp_pkg::CsrAddrW-1:WordIdxW+2], csr.req.addr[1:0],
                        csr.req.wstrb[StrbW-1:2]};

  // ---------------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    access    = csr.req_valid && !rsp_valid_q;
    wr_access = access && csr.req.write;
    rd_access = access && !csr.req.write;
    word_idx  = csr.req.addr[WordIdxW+1:2];
    // Every writable field of the region lies in byte 0, AXI_ATTR's in bytes 0 and 1.
    byte0_en  = csr.req.wstrb[0];
    byte1_en  = csr.req.wstrb[1];
  end

  // ---------------------------------------------------------------------------------------------
  // AXI_ATTR
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    axi_attr_d = axi_attr_q;
    if (wr_access && word_idx == WordAxiAttr) begin
      if (byte0_en) axi_attr_d[7:0] = csr.req.wdata[7:0];
      if (byte1_en) axi_attr_d[15:8] = csr.req.wdata[15:8];
    end
    axi_attr_d.reserved0 = 1'b0;
    axi_attr_d.reserved1 = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      axi_attr_q <= AxiAttrReset;
    end else begin
      axi_attr_q <= axi_attr_d;
    end
  end

  assign axi_arcache_o = axi_attr_q.arcache;
  assign axi_awcache_o = axi_attr_q.awcache;
  assign axi_arprot_o  = axi_attr_q.arprot;
  assign axi_awprot_o  = axi_attr_q.awprot;

  // ---------------------------------------------------------------------------------------------
  // CTRL and IRQ_MASK
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ctrl_enable_d = ctrl_enable_q;
    irq_mask_d    = irq_mask_q;
    if (wr_access && byte0_en && word_idx == WordCtrl) ctrl_enable_d = csr.req.wdata[0];
    if (wr_access && byte0_en && word_idx == WordIrqMask) begin
      irq_mask_d = csr.req.wdata[NumIrqCauses-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      irq_mask_q    <= IrqMaskReset;
    end else begin
      ctrl_enable_q <= ctrl_enable_d;
      irq_mask_q    <= irq_mask_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // IRQ_STATUS, IRQ_ERR_QUEUE and the wired interrupt
  // ---------------------------------------------------------------------------------------------
  // A cause that is set in the cycle software clears it stays set: no event is lost.
  always_comb begin
    irq_clear = '0;
    if (wr_access && byte0_en && word_idx == WordIrqStatus) begin
      irq_clear = csr.req.wdata[NumIrqCauses-1:0];
    end
    irq_kept     = irq_status_q & ~irq_clear;
    irq_status_d = irq_kept | irq_set_i;
    // The first queue cause after all queue causes were clear names the queue.
    err_queue_en = |(irq_set_i & IrqQueueCauses) && !(|(irq_kept & IrqQueueCauses));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_queue_q <= '0;
    end else if (err_queue_en) begin
      err_queue_q <= irq_queue_i;
    end
  end

  assign irq_d = |(irq_status_q & ~irq_mask_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle counter
  // ---------------------------------------------------------------------------------------------
  // cycle_carry_q is high while the lower half is all ones, so both halves step together.
  always_comb begin
    cycle_lo_d    = cycle_lo_q + 1'b1;
    cycle_hi_d    = cycle_hi_q + CycleHalfW'(cycle_carry_q);
    cycle_carry_d = (cycle_lo_q == {{(CycleHalfW - 1) {1'b1}}, 1'b0});
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_lo_q    <= '0;
      cycle_hi_q    <= '0;
      cycle_carry_q <= 1'b0;
    end else begin
      cycle_lo_q    <= cycle_lo_d;
      cycle_hi_q    <= cycle_hi_d;
      cycle_carry_q <= cycle_carry_d;
    end
  end

  assign cycle_hi_latch_en = rd_access && (word_idx == WordCycleLo);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_hi_latch_q <= '0;
    end else if (cycle_hi_latch_en) begin
      cycle_hi_latch_q <= cycle_hi_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata  = '0;
    rerror = 1'b0;
    unique case (word_idx)
      WordId:        rdata = amp_pkg::BlockId;
      WordVersion:   rdata = amp_pkg::BlockVersion;
      WordCaps0:     rdata = Caps0;
      WordCaps1:     rdata = Caps1;
      WordCtrl:      rdata = DataW'(ctrl_enable_q);
      WordStatus:    rdata = DataW'({status_halted_i, status_busy_i});
      WordIrqStatus: rdata = DataW'(irq_status_q);
      WordIrqMask:   rdata = DataW'(irq_mask_q);
      WordIrqErrQueue: begin
        rdata                      = DataW'(err_queue_q);
        rdata[IrqErrQueueValidBit] = |(irq_status_q & IrqQueueCauses);
      end
      WordCycleLo:   rdata = cycle_lo_q;
      WordCycleHi:   rdata = cycle_hi_latch_q;
      WordAxiAttr:   rdata = DataW'(axi_attr_q);
      default:       rerror = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= access;
    end
  end

  // Writes answer with zero data; an offset without a register answers an error either way.
  always_comb begin
    rsp_d.rdata = csr.req.write ? '0 : rdata;
    rsp_d.error = rerror;
  end

  always_ff @(posedge clk_i) begin
    if (access) rsp_q <= rsp_d;
  end

  assign csr.rsp_valid = rsp_valid_q;
  assign csr.rsp       = rsp_q;
  assign cycle_o       = {cycle_hi_q, cycle_lo_q};
  assign ctrl_enable_o = ctrl_enable_q;
  assign irq_o         = irq_q;

endmodule
