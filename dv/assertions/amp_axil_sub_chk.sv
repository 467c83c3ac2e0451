// amp_axil_sub_chk: AXI4-Lite protocol checker of the amp_cde_top register port (s_axil_*),
// bound by module name. Manager side (the host): valid held until ready and payload stable on
// AW, W and AR. Subordinate side (the block): B and R held until taken with a stable payload,
// a B only after both AW and W of a write were taken, an R only after its AR, one write and
// one read outstanding at a time, never DECERR; no valid while reset is held, no unknown
// valid out of reset. Inputs only.
module amp_axil_sub_chk #(
    localparam int unsigned AddrW = amp_cfg_pkg::AxilAddrW,
    localparam int unsigned DataW = amp_cfg_pkg::AxilDataW
) (
    input logic               reg_clk_i,
    input logic               reg_rst_ni,
    // Write address channel
    input logic [  AddrW-1:0] s_axil_awaddr,
    input logic [        2:0] s_axil_awprot,
    input logic               s_axil_awvalid,
    input logic               s_axil_awready,
    // Write data channel
    input logic [  DataW-1:0] s_axil_wdata,
    input logic [DataW/8-1:0] s_axil_wstrb,
    input logic               s_axil_wvalid,
    input logic               s_axil_wready,
    // Write response channel
    input logic [        1:0] s_axil_bresp,
    input logic               s_axil_bvalid,
    input logic               s_axil_bready,
    // Read address channel
    input logic [  AddrW-1:0] s_axil_araddr,
    input logic [        2:0] s_axil_arprot,
    input logic               s_axil_arvalid,
    input logic               s_axil_arready,
    // Read data channel
    input logic [  DataW-1:0] s_axil_rdata,
    input logic [        1:0] s_axil_rresp,
    input logic               s_axil_rvalid,
    input logic               s_axil_rready
);

  localparam logic [1:0] RespDecerr = 2'b11;

  // Checker reset: the port reset, taken asynchronously as the design's reset synchronizer
  // takes it, released at the first clock edge after the port reset; every reference counter
  // uses it. Out of random initial state this register, and the port reset before the
  // testbench drives it, may read high at the first clock edge, so the checks also wait for
  // the armed flag: the port reset seen low at a clock edge (the one synchronous use of the
  // port reset here; verification code only, and the one value set by an initial block).
  // The checks are off while any of the three says reset.
  logic chk_rst_n;
  always_ff @(posedge reg_clk_i or negedge reg_rst_ni) begin
    if (!reg_rst_ni) chk_rst_n <= 1'b0;
    else chk_rst_n <= 1'b1;
  end

  logic chk_armed_q;
  initial chk_armed_q = 1'b0;
  always @(posedge reg_clk_i) begin
    if (!reg_rst_ni) chk_armed_q <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !chk_rst_n || !reg_rst_ni || !chk_armed_q;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Requests taken and not yet answered
  logic [7:0] aw_out_q;
  logic [7:0] w_out_q;
  logic [7:0] ar_out_q;

  always_ff @(posedge reg_clk_i) begin
    if (!chk_rst_n) begin
      aw_out_q <= '0;
      w_out_q  <= '0;
      ar_out_q <= '0;
    end else begin
      aw_out_q <= aw_out_q + 8'(aw_fire) - 8'(b_fire);
      w_out_q  <= w_out_q + 8'(w_fire) - 8'(b_fire);
      ar_out_q <= ar_out_q + 8'(ar_fire) - 8'(r_fire);
    end
  end

  // Manager side
  AwValidHeld_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid);
  AwStable_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_awvalid && !s_axil_awready |=> $stable(
      {s_axil_awaddr, s_axil_awprot}
  ));
  WValidHeld_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid);
  WStable_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_wvalid && !s_axil_wready |=> $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));
  ArValidHeld_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid);
  ArStable_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_arvalid && !s_axil_arready |=> $stable(
      {s_axil_araddr, s_axil_arprot}
  ));

  // Subordinate side: responses held and stable
  BValidHeld_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  BStable_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_bvalid && !s_axil_bready |=> $stable(
      s_axil_bresp
  ));
  RValidHeld_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid);
  RStable_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_rvalid && !s_axil_rready |=> $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  // Subordinate side: a response only after its request, one access of each kind at a time
  BAfterRequest_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_bvalid |-> aw_out_q != '0 && w_out_q != '0);
  RAfterRequest_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off) s_axil_rvalid |-> ar_out_q != '0);
  OneWrite_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off) aw_out_q <= 8'd1 && w_out_q <= 8'd1);
  OneRead_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off) ar_out_q <= 8'd1);
  BNoDecerr_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_bvalid |-> s_axil_bresp != RespDecerr);
  RNoDecerr_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off)
    s_axil_rvalid |-> s_axil_rresp != RespDecerr);

  // Reset and unknown values
  IdleInReset_A :
  assert property (@(posedge reg_clk_i) disable iff (!chk_armed_q) (!chk_rst_n) [* 3] |->
    !s_axil_bvalid && !s_axil_rvalid);
  ValidKnown_A :
  assert property (@(posedge reg_clk_i) disable iff (chk_off) !$isunknown(
      {
        s_axil_awvalid,
        s_axil_wvalid,
        s_axil_arvalid,
        s_axil_bvalid,
        s_axil_rvalid,
        s_axil_awready,
        s_axil_wready,
        s_axil_arready
      }
  ));

  // Cover points: a read and a write answered, both in the same cycle
  WriteDone_C :
  cover property (@(posedge reg_clk_i) disable iff (chk_off) b_fire);
  ReadDone_C :
  cover property (@(posedge reg_clk_i) disable iff (chk_off) r_fire);
  BothPending_C :
  cover property (@(posedge reg_clk_i) disable iff (chk_off) aw_out_q != '0 && ar_out_q != '0);

endmodule
