// amp_dbg_win: debug-window requester of the debug and performance unit.
// Function: sel_ok_o tells whether DBG_WIN_SEL names a target and lane of the configuration;
//   a DBG_WIN_DATA read that goes to a target (start_i: halted and sel_ok_o) raises req_valid
//   with the word address on the selected port (compression hash tables, histograms, code
//   tables, inflate histories) until req_ready, then waits for that port's rsp_valid and
//   returns the word or the error.
// Latency: the request one cycle after start_i; done_o one cycle after the target's rsp_valid.
// Handshakes: one read outstanding (busy_o from start_i to done_o); each port per
//   amp_dbg_win_if (req_valid held with a stable address until req_ready, one rsp_valid per
//   request taken); done_o is a one-cycle pulse with err_o and data_o. The ports are
//   flattened into vectors (hash[l] at l, hist[l] at L + l, codes[l] at 2L + l, inflate
//   history[i] at 3L + i) for the selection and the bound checker.
module amp_dbg_win #(
    parameter int unsigned NumCmpLanes = 4,
    parameter int unsigned NumInfLanes = 2,
    localparam int unsigned NumPorts = 3 * NumCmpLanes + NumInfLanes,
    localparam int unsigned AddrW = amp_pkg::DbgWinAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Read request from the register decode: DBG_WIN_SEL and DBG_WIN_ADDR
    input  logic                          start_i,
    input  logic              [      2:0] target_i,
    input  logic              [      3:0] lane_i,
    input  logic              [AddrW-1:0] addr_i,
    output logic                          sel_ok_o,
    output logic                          busy_o,
    // Answer
    output logic                          done_o,
    output logic                          err_o,
    output logic              [     31:0] data_o,
    // Target ports
           amp_dbg_win_if.req             win_cmp_hash [NumCmpLanes],
           amp_dbg_win_if.req             win_cmp_hist [NumCmpLanes],
           amp_dbg_win_if.req             win_cmp_codes[NumCmpLanes],
           amp_dbg_win_if.req             win_inf_hist [NumInfLanes]
);

  // DBG_WIN_SEL.TARGET encodings (register map)
  localparam logic [2:0] WinHash = 3'd0;
  localparam logic [2:0] WinHist = 3'd1;
  localparam logic [2:0] WinCodes = 3'd2;
  localparam logic [2:0] WinInfHist = 3'd3;
  localparam int unsigned PortW = $clog2(NumPorts);

  if (NumCmpLanes < 1 || NumCmpLanes > 16 || NumInfLanes < 1 || NumInfLanes > 16)
  begin : gen_check_lanes
    $fatal(1, "amp_dbg_win: lane counts outside DBG_WIN_SEL.LANE");
  end

  logic [NumPorts-1:0]       req_valid;
  logic [NumPorts-1:0]       req_ready;
  logic [   AddrW-1:0]       req_addr;
  logic [NumPorts-1:0]       rsp_valid;
  logic [NumPorts-1:0]       rsp_err;
  logic [NumPorts-1:0][31:0] rsp_data;

  for (genvar l = 0; l < NumCmpLanes; l++) begin : gen_port_cmp
    assign win_cmp_hash[l].req_valid  = req_valid[l];
    assign win_cmp_hash[l].req_addr   = req_addr;
    assign req_ready[l]               = win_cmp_hash[l].req_ready;
    assign rsp_valid[l]               = win_cmp_hash[l].rsp_valid;
    assign rsp_err[l]                 = win_cmp_hash[l].rsp_err;
    assign rsp_data[l]                = win_cmp_hash[l].rsp_data;
    assign win_cmp_hist[l].req_valid  = req_valid[NumCmpLanes+l];
    assign win_cmp_hist[l].req_addr   = req_addr;
    assign req_ready[NumCmpLanes+l]   = win_cmp_hist[l].req_ready;
    assign rsp_valid[NumCmpLanes+l]   = win_cmp_hist[l].rsp_valid;
    assign rsp_err[NumCmpLanes+l]     = win_cmp_hist[l].rsp_err;
    assign rsp_data[NumCmpLanes+l]    = win_cmp_hist[l].rsp_data;
    assign win_cmp_codes[l].req_valid = req_valid[2*NumCmpLanes+l];
    assign win_cmp_codes[l].req_addr  = req_addr;
    assign req_ready[2*NumCmpLanes+l] = win_cmp_codes[l].req_ready;
    assign rsp_valid[2*NumCmpLanes+l] = win_cmp_codes[l].rsp_valid;
    assign rsp_err[2*NumCmpLanes+l]   = win_cmp_codes[l].rsp_err;
    assign rsp_data[2*NumCmpLanes+l]  = win_cmp_codes[l].rsp_data;
  end

  for (genvar i = 0; i < NumInfLanes; i++) begin : gen_port_inf
    assign win_inf_hist[i].req_valid  = req_valid[3*NumCmpLanes+i];
    assign win_inf_hist[i].req_addr   = req_addr;
    assign req_ready[3*NumCmpLanes+i] = win_inf_hist[i].req_ready;
    assign rsp_valid[3*NumCmpLanes+i] = win_inf_hist[i].rsp_valid;
    assign rsp_err[3*NumCmpLanes+i]   = win_inf_hist[i].rsp_err;
    assign rsp_data[3*NumCmpLanes+i]  = win_inf_hist[i].rsp_data;
  end

  // A target and lane that the configuration has
  always_comb begin
    unique case (target_i)
      WinHash, WinHist, WinCodes: sel_ok_o = 32'(lane_i) < NumCmpLanes;
      WinInfHist:                 sel_ok_o = 32'(lane_i) < NumInfLanes;
      default:                    sel_ok_o = 1'b0;
    endcase
  end

  typedef enum logic [1:0] {
    StIdle,
    StReq,
    StRsp
  } amp_win_state_e;

  amp_win_state_e             state_q;
  amp_win_state_e             state_d;
  logic           [PortW-1:0] port_q;
  logic           [PortW-1:0] port_d;
  logic           [AddrW-1:0] addr_q;
  logic                       sel_ready;
  logic                       sel_rsp;

  // Port of the selection; start_i comes only with sel_ok_o.
  always_comb begin
    port_d = '0;
    unique case (target_i)
      WinHash:    port_d = PortW'(lane_i);
      WinHist:    port_d = PortW'(NumCmpLanes + 32'(lane_i));
      WinCodes:   port_d = PortW'(2 * NumCmpLanes + 32'(lane_i));
      WinInfHist: port_d = PortW'(3 * NumCmpLanes + 32'(lane_i));
      default:    port_d = '0;
    endcase
  end

  assign sel_ready = req_ready[port_q];
  assign sel_rsp   = rsp_valid[port_q];

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (start_i) state_d = StReq;
      StReq:   if (sel_ready) state_d = StRsp;
      StRsp:   if (sel_rsp) state_d = StIdle;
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

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      port_q <= port_d;
      addr_q <= addr_i;
    end
  end

  // Request on the selected port only.
  always_comb begin
    req_valid = '0;
    if (state_q == StReq) req_valid[port_q] = 1'b1;
  end

  assign req_addr = addr_q;

  // Answer register: the selected port's response, one cycle after it.
  logic        done_q;
  logic        err_q;
  logic [31:0] data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (state_q == StRsp) && sel_rsp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StRsp && sel_rsp) begin
      err_q  <= rsp_err[port_q];
      data_q <= rsp_data[port_q];
    end
  end

  assign busy_o = (state_q != StIdle) || done_q;
  assign done_o = done_q;
  assign err_o  = err_q;
  assign data_o = data_q;

endmodule
