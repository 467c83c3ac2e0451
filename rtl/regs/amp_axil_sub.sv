// amp_axil_sub: AXI4-Lite subordinate in the register clock domain, one access at a time.
// Function: AW, W and AR each land in a holding register (AW and W in either order). A write
//   with both halves held, or a held read, is chosen and copied into the request register
//   {write, addr, wdata, wstrb}, which holds it unchanged while amp_sync_handshake carries it
//   to the core clock domain; the core's answer returns as BRESP or RRESP OKAY, or SLVERR when
//   the core reports an error or the core domain was reset during the access. When a read and
//   a write both wait, they are served in turn. Address bits 1:0 and AxPROT are ignored.
// Latency: about 5 reg_clk_i cycles plus 4 clk_i cycles plus the core's answer time from the
//   last address or data beat to BVALID or RVALID; the handshake's return to zero adds about
//   3 cycles of each clock before the next access starts.
// Handshakes: AXI4-Lite valid/ready on all five channels. AWREADY, WREADY and ARREADY depend
//   only on their own holding register being empty and the reset being released, never on a
//   valid. Core side: core_req_valid_o is held with a stable core_req_o until the one-cycle
//   core_rsp_valid_i (it may fall early after a reset of the register domain;
//   amp_sync_handshake).
// Resets: reg_rst_ni and rst_ni are synchronous to their clocks and may be asserted apart: an
//   access is never replayed, and its answer is its own or SLVERR (amp_sync_handshake). No
//   READY is high while reg_rst_ni is low, so no beat is taken that the reset would drop.
module amp_axil_sub (
    // Register clock domain (200 MHz)
    input  logic                                                 reg_clk_i,
    input  logic                                                 reg_rst_ni,
    // AXI4-Lite write address channel
    input  logic                  [  amp_cfg_pkg::AxilAddrW-1:0] s_axil_awaddr,
    input  logic                  [                         2:0] s_axil_awprot,
    input  logic                                                 s_axil_awvalid,
    output logic                                                 s_axil_awready,
    // AXI4-Lite write data channel
    input  logic                  [  amp_cfg_pkg::AxilDataW-1:0] s_axil_wdata,
    input  logic                  [amp_cfg_pkg::AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                                                 s_axil_wvalid,
    output logic                                                 s_axil_wready,
    // AXI4-Lite write response channel
    output logic                  [                         1:0] s_axil_bresp,
    output logic                                                 s_axil_bvalid,
    input  logic                                                 s_axil_bready,
    // AXI4-Lite read address channel
    input  logic                  [  amp_cfg_pkg::AxilAddrW-1:0] s_axil_araddr,
    input  logic                  [                         2:0] s_axil_arprot,
    input  logic                                                 s_axil_arvalid,
    output logic                                                 s_axil_arready,
    // AXI4-Lite read data channel
    output logic                  [  amp_cfg_pkg::AxilDataW-1:0] s_axil_rdata,
    output logic                  [                         1:0] s_axil_rresp,
    output logic                                                 s_axil_rvalid,
    input  logic                                                 s_axil_rready,
    // Core clock domain (500 MHz)
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Register access in the core domain
    output logic                                                 core_req_valid_o,
    output amp_pkg::amp_csr_req_t                                core_req_o,
    input  logic                                                 core_rsp_valid_i,
    input  amp_pkg::amp_csr_rsp_t                                core_rsp_i
);

  localparam int unsigned AddrW = amp_cfg_pkg::AxilAddrW;
  localparam int unsigned DataW = amp_cfg_pkg::AxilDataW;
  localparam int unsigned StrbW = DataW / 8;
  // Byte address bits below a 32-bit word.
  localparam int unsigned WordOffsetW = 2;
  localparam int unsigned WordAddrW = AddrW - WordOffsetW;
  localparam int unsigned ReqW = $bits(amp_pkg::amp_csr_req_t);
  localparam int unsigned RspW = $bits(amp_pkg::amp_csr_rsp_t);

  if (DataW != 32 || amp_pkg::CsrDataW != DataW) begin : gen_check_data_w
    $fatal(1, "amp_axil_sub: AXI4-Lite and register bus data must be 32 bits");
  end
  if (amp_pkg::CsrAddrW != AddrW) begin : gen_check_addr_w
    $fatal(1, "amp_axil_sub: register bus address width must match the AXI4-Lite port");
  end

  typedef enum logic [2:0] {
    StIdle,
    StOffer,
    StWait,
    StRspB,
    StRspR
  } state_e;

  state_e                                state_q;
  state_e                                state_d;
  // Holding registers: a valid flag (control) and its payload (datapath)
  logic                                  aw_held_q;
  logic                                  aw_held_d;
  logic                  [WordAddrW-1:0] aw_addr_q;
  logic                                  w_held_q;
  logic                                  w_held_d;
  logic                  [    DataW-1:0] w_data_q;
  logic                  [    StrbW-1:0] w_strb_q;
  logic                                  ar_held_q;
  logic                                  ar_held_d;
  logic                  [WordAddrW-1:0] ar_addr_q;
  // Round-robin between a waiting read and a waiting write: set when a write was served last
  logic                                  last_write_q;
  logic                                  last_write_d;
  logic                                  aw_fire;
  logic                                  w_fire;
  logic                                  ar_fire;
  logic                                  wr_pending;
  logic                                  rd_pending;
  logic                                  pick_write;
  logic                                  req_load;
  logic                                  src_req_valid;
  logic                                  src_req_ready;
  logic                                  src_req_fire;
  amp_pkg::amp_csr_req_t                 src_req_q;
  amp_pkg::amp_csr_req_t                 src_req_d;
  logic                                  src_rsp_valid;
  amp_pkg::amp_csr_rsp_t                 src_rsp;
  logic                                  src_rsp_abort;
  logic                                  rsp_error;
  logic                  [     ReqW-1:0] core_req_bits;
  logic                                  unused_axil;

  // Only word accesses exist: byte offset and protection attributes do not change the access.
  assign unused_axil = ^{s_axil_awaddr[WordOffsetW-1:0], s_axil_araddr[WordOffsetW-1:0],
                         s_axil_awprot, s_axil_arprot};

  // ---------------------------------------------------------------------------------------------
  // Holding registers
  // ---------------------------------------------------------------------------------------------
  // The port's manager may raise a valid at the first edge after the raw reset rises, while
  // reg_rst_ni (synchronized, later) still clears the holding flags: a beat taken then would be
  // lost. So every READY is low while reg_rst_ni is low (in amp_cde_top the output of a reset
  // stage register, so READY stays one gate from registers).
  always_comb begin
    s_axil_awready = reg_rst_ni && !aw_held_q;
    s_axil_wready  = reg_rst_ni && !w_held_q;
    s_axil_arready = reg_rst_ni && !ar_held_q;
    aw_fire        = s_axil_awvalid && s_axil_awready;
    w_fire         = s_axil_wvalid && s_axil_wready;
    ar_fire        = s_axil_arvalid && s_axil_arready;
  end

  // A held request leaves its register when it is copied into the request register. A new beat
  // can only be taken while the register is empty, so take and release never meet in a cycle.
  always_comb begin
    aw_held_d = aw_held_q;
    w_held_d  = w_held_q;
    ar_held_d = ar_held_q;
    if (aw_fire) aw_held_d = 1'b1;
    if (w_fire) w_held_d = 1'b1;
    if (ar_fire) ar_held_d = 1'b1;
    if (req_load && pick_write) begin
      aw_held_d = 1'b0;
      w_held_d  = 1'b0;
    end
    if (req_load && !pick_write) ar_held_d = 1'b0;
  end

  always_ff @(posedge reg_clk_i) begin
    if (!reg_rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
    end else begin
      aw_held_q <= aw_held_d;
      w_held_q  <= w_held_d;
      ar_held_q <= ar_held_d;
    end
  end

  always_ff @(posedge reg_clk_i) begin
    if (aw_fire) aw_addr_q <= s_axil_awaddr[AddrW-1:WordOffsetW];
  end

  always_ff @(posedge reg_clk_i) begin
    if (w_fire) w_data_q <= s_axil_wdata;
  end

  always_ff @(posedge reg_clk_i) begin
    if (w_fire) w_strb_q <= s_axil_wstrb;
  end

  always_ff @(posedge reg_clk_i) begin
    if (ar_fire) ar_addr_q <= s_axil_araddr[AddrW-1:WordOffsetW];
  end

  // ---------------------------------------------------------------------------------------------
  // Request selection: the choice of read or write is made once, in StIdle, and registered with
  // its payload; the crossing is offered only the registered request, so neither the choice
  // nor the payload can change while the request waits for the crossing.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    wr_pending    = aw_held_q && w_held_q;
    rd_pending    = ar_held_q;
    pick_write    = wr_pending && (!rd_pending || !last_write_q);
    req_load      = (state_q == StIdle) && (wr_pending || rd_pending);
    src_req_valid = (state_q == StOffer);
  end

  // A statement of its own: the crossing computes ready and its own fire in one block, and a
  // shared block here would look like a combinational loop to a simulator.
  assign src_req_fire = src_req_valid && src_req_ready;

  always_comb begin
    src_req_d.write = pick_write;
    src_req_d.addr  = {(pick_write ? aw_addr_q : ar_addr_q), {WordOffsetW{1'b0}}};
    src_req_d.wdata = pick_write ? w_data_q : '0;
    src_req_d.wstrb = pick_write ? w_strb_q : '0;
  end

  always_ff @(posedge reg_clk_i) begin
    if (req_load) src_req_q <= src_req_d;
  end

  // The kind of the access in flight is last_write_q from the load to the response.
  always_comb begin
    last_write_d = last_write_q;
    if (req_load) last_write_d = pick_write;
  end

  always_ff @(posedge reg_clk_i) begin
    if (!reg_rst_ni) begin
      last_write_q <= 1'b0;
    end else begin
      last_write_q <= last_write_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Access FSM
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // No access in flight: choose and register the next request
      StIdle: begin
        if (req_load) state_d = StOffer;
      end
      // Registered request offered to the crossing
      StOffer: begin
        if (src_req_fire) state_d = StWait;
      end
      // Access in the core domain: wait for its answer; the kind of access is last_write_q
      StWait: begin
        if (src_rsp_valid) state_d = last_write_q ? StRspB : StRspR;
      end
      // Write response held on B until BREADY
      StRspB: begin
        if (s_axil_bready) state_d = StIdle;
      end
      // Read data held on R until RREADY
      StRspR: begin
        if (s_axil_rready) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge reg_clk_i) begin
    if (!reg_rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // The crossing keeps its response register stable until the next access is answered, which
  // cannot happen before this FSM is back in StIdle: B and R read it directly.
  // An access in flight across a reset of the core domain is answered SLVERR (read data 0).
  always_comb begin
    rsp_error     = src_rsp.error || src_rsp_abort;
    s_axil_bvalid = (state_q == StRspB);
    s_axil_bresp  = rsp_error ? amp_pkg::RespSlverr : amp_pkg::RespOkay;
    s_axil_rvalid = (state_q == StRspR);
    s_axil_rresp  = rsp_error ? amp_pkg::RespSlverr : amp_pkg::RespOkay;
    s_axil_rdata  = src_rsp.rdata;
  end

  // ---------------------------------------------------------------------------------------------
  // Clock-domain crossing
  // ---------------------------------------------------------------------------------------------
  amp_sync_handshake #(
      .ReqWidth(ReqW),
      .RspWidth(RspW)
  ) u_sync_handshake (
      .src_clk_i      (reg_clk_i),
      .src_rst_ni     (reg_rst_ni),
      .src_req_valid_i(src_req_valid),
      .src_req_ready_o(src_req_ready),
      .src_req_data_i (src_req_q),
      .src_rsp_valid_o(src_rsp_valid),
      .src_rsp_data_o (src_rsp),
      .src_rsp_abort_o(src_rsp_abort),
      .dst_clk_i      (clk_i),
      .dst_rst_ni     (rst_ni),
      .dst_req_valid_o(core_req_valid_o),
      .dst_req_data_o (core_req_bits),
      .dst_rsp_valid_i(core_rsp_valid_i),
      .dst_rsp_data_i (core_rsp_i)
  );

  assign core_req_o = amp_pkg::amp_csr_req_t'(core_req_bits);

endmodule
