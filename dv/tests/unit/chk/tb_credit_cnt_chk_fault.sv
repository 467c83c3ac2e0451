// tb_credit_cnt_chk_fault: planted-fault harness of amp_credit_cnt_chk (the checker of
//   amp_credit_cnt).
// Function: an amp_credit_cnt of 3 credits under random legal takes and gives drives the
//   checker; with +fault=<name> the user breaks a protocol rule, or the count or the available
//   flag seen by the checker is altered, from a given cycle on. "none" must end with
//   CHK_CLEAN; every other name breaks one rule, which the checker must report (Verilator
//   stops the run).
// Latency: none. Handshakes: inputs change after the falling edge, the checker samples at the
//   rising edge.
module tb_credit_cnt_chk_fault;

  localparam int unsigned MaxCredits = 3;
  localparam int unsigned CountW = 2;

  logic               clk;
  logic               rst_n;
  logic               take;
  logic               give;
  logic               avail;
  logic  [CountW-1:0] count;
  logic               chk_avail;
  logic  [CountW-1:0] chk_count;
  logic               faulty;
  string              fault;

  amp_credit_cnt #(
      .MaxCredits(MaxCredits)
  ) u_cnt (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .take_i (take),
      .give_i (give),
      .avail_o(avail),
      .count_o(count)
  );

  always_comb begin
    chk_avail = avail;
    chk_count = count;
    if (faulty && fault == "avail") chk_avail = !avail;
    if (faulty && fault == "count" && count != '0) chk_count = count - 1'b1;
  end

  amp_credit_cnt_chk #(
      .MaxCredits(MaxCredits)
  ) u_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .take_i (take),
      .give_i (give),
      .avail_o(chk_avail),
      .count_o(chk_count)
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
    take   = 1'b0;
    give   = 1'b0;
    faulty = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      faulty = (c >= 20) && (fault != "none");
      take   = avail && ($urandom_range(0, 1) != 0);
      give   = (32'(count) < MaxCredits) && ($urandom_range(0, 1) != 0);
      // Broken user: a take with no credit left, a give with all credits present
      if (faulty && fault == "take_empty" && !avail) take = 1'b1;
      if (faulty && fault == "give_full" && 32'(count) == MaxCredits) give = 1'b1;
    end
    $display("CHK_CLEAN %s", fault);
    $finish;
  end

endmodule
