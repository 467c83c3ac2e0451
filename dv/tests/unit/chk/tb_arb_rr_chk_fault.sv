// tb_arb_rr_chk_fault: planted-fault harness of amp_arb_rr_chk (the checker of amp_arb_rr).
// Function: a 4-input amp_arb_rr under random requests and accepts drives the checker; with
//   +fault=<name> one of the arbiter's outputs (or the priority mask seen by the checker) is
//   altered from a given cycle on. "none" must end with CHK_CLEAN; every other name breaks one
//   rule, which the checker must report (Verilator stops the run).
// Latency: none. Handshakes: inputs change after the falling edge, the checker samples at the
//   rising edge.
module tb_arb_rr_chk_fault;

  localparam int unsigned N = 4;
  localparam int unsigned IdxW = 2;

  logic             clk;
  logic             rst_n;
  logic  [   N-1:0] req;
  logic             accept;
  logic  [   N-1:0] grant;
  logic  [IdxW-1:0] grant_idx;
  logic             grant_valid;
  logic  [   N-1:0] chk_grant;
  logic  [IdxW-1:0] chk_idx;
  logic             chk_accept;
  logic  [   N-1:0] chk_mask;
  logic             faulty;
  logic  [   N-1:0] last_grant_q;
  string            fault;

  amp_arb_rr #(
      .N(N)
  ) u_arb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid),
      .accept_i     (accept)
  );

  // The faults: a grant kept on the last accepted requester, a second grant bit, a wrong
  // index, an accept with no grant, a priority mask that never moves, a fixed priority.
  always_comb begin
    chk_grant  = grant;
    chk_idx    = grant_idx;
    chk_accept = accept;
    chk_mask   = u_arb.mask_q;
    if (faulty) begin
      case (fault)
        "sticky": if ((req & last_grant_q) != '0) chk_grant = last_grant_q;
        "two_hot": if (grant_valid && req != grant) chk_grant = req;
        "idx": chk_idx = grant_idx + 1'b1;
        "accept_idle": chk_accept = 1'b1;
        "mask_frozen": chk_mask = '1;
        "fixed_prio": chk_grant = req & (~req + 1'b1);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (chk_accept && chk_grant != '0) last_grant_q <= chk_grant;
  end

  amp_arb_rr_chk #(
      .N(N)
  ) u_chk (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .grant_o      (chk_grant),
      .grant_idx_o  (chk_idx),
      .grant_valid_o(grant_valid),
      .accept_i     (chk_accept),
      .mask_q       (chk_mask)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog: every scenario ends long before this.
  initial begin
    repeat (2000) @(posedge clk);
    $fatal(1, "watchdog: 2000 cycles");
  end

  initial begin
    if (!$value$plusargs("fault=%s", fault)) fault = "none";
    rst_n  = 1'b0;
    req    = '0;
    accept = 1'b0;
    faulty = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      faulty = (c >= 20) && (fault != "none");
      // Requests held until accepted, new ones at random; accept about two cycles in three
      req    = (req & ~(accept ? grant : '0)) | N'($urandom_range(0, (1 << N) - 1));
      if (fault == "accept_idle" && faulty) req = '0;
      accept = grant_valid && ($urandom_range(0, 2) != 0);
    end
    $display("CHK_CLEAN %s", fault);
    $finish;
  end

endmodule
