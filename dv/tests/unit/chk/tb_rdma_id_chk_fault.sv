// tb_rdma_id_chk_fault: planted-fault harness of amp_rdma_id_chk (the read DMA's ID rule).
// Function: drives the checker's inputs directly, at the bring-up sizes (7 requesters, 8 IDs:
//   IdCap 4, IdMin 1), with one scenario chosen by +fault=<name>: "none" grants free IDs to
//   waiting requesters and finishes their bursts (RLAST, then the pop) and must end with
//   CHK_CLEAN; every other name breaks one rule, which the checker must report (Verilator
//   stops the run): an ID granted while in use, a fifth ID held by one requester, a waiting
//   requester below its minimum passed over by 7 grants to others, or by a grant to a
//   requester at its minimum.
// Latency: none. Handshakes: inputs change after the falling edge, the checker samples at the
//   rising edge.
module tb_rdma_id_chk_fault;

  localparam int unsigned NumReq = 7;
  localparam int unsigned MaxOut = 8;
  localparam int unsigned IdW = 6;
  localparam int unsigned IdxW = 3;
  localparam int unsigned ReqIdxW = 3;

  logic                clk;
  logic                rst_n;
  logic  [ NumReq-1:0] want;
  logic                ar_ready;
  logic  [ NumReq-1:0] alloc_ok;
  logic                alloc;
  logic  [ReqIdxW-1:0] alloc_req;
  logic  [   IdxW-1:0] alloc_id;
  logic                rvalid;
  logic  [    IdW-1:0] rid;
  logic                rlast;
  logic  [ NumReq-1:0] pop;
  logic  [   IdxW-1:0] pop_id    [NumReq];
  string               fault;

  amp_rdma_id_chk #(
      .NumReq(NumReq),
      .MaxOut(MaxOut),
      .IdW   (IdW)
  ) u_chk (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .want_i     (want),
      .ar_ready_i (ar_ready),
      .alloc_ok_i (alloc_ok),
      .alloc_i    (alloc),
      .alloc_req_i(alloc_req),
      .alloc_id_i (alloc_id),
      .rvalid_i   (rvalid),
      .rid_i      (rid),
      .rlast_i    (rlast),
      .pop_i      (pop),
      .pop_id_i   (pop_id)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog: every scenario ends long before this.
  initial begin
    repeat (2000) @(posedge clk);
    $fatal(1, "watchdog: 2000 cycles");
  end

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // One grant: requester r waiting takes ID id in this cycle.
  task automatic grant(int r, int id);
    want[r]   = 1'b1;
    alloc     = 1'b1;
    alloc_req = ReqIdxW'(r);
    alloc_id  = IdxW'(id);
    step();
    want[r] = 1'b0;
    alloc   = 1'b0;
  endtask

  // The burst of ID id ends: its RLAST beat, then requester r's order logic pops it; the ID is
  // free again a few cycles later (R input register, release).
  task automatic finish(int r, int id);
    rvalid = 1'b1;
    rid    = IdW'(id);
    rlast  = 1'b1;
    step();
    rvalid    = 1'b0;
    rlast     = 1'b0;
    pop[r]    = 1'b1;
    pop_id[r] = IdxW'(id);
    step();
    pop[r] = 1'b0;
    step(3);
  endtask

  initial begin
    if (!$value$plusargs("fault=%s", fault)) fault = "none";
    rst_n     = 1'b0;
    want      = '0;
    ar_ready  = 1'b1;
    alloc_ok  = '1;
    alloc     = 1'b0;
    alloc_req = '0;
    alloc_id  = '0;
    rvalid    = 1'b0;
    rid       = '0;
    rlast     = 1'b0;
    pop       = '0;
    for (int r = 0; r < NumReq; r++) pop_id[r] = '0;
    step(4);
    rst_n = 1'b1;
    step(2);
    case (fault)
      "none": begin
        for (int k = 0; k < 3; k++) begin
          for (int r = 0; r < NumReq; r++) grant(r, r);
          for (int r = 0; r < NumReq; r++) finish(r, r);
        end
        grant(0, 0);
        grant(0, 1);
        grant(0, 2);
        grant(0, 3);
        finish(0, 2);
        grant(0, 2);
      end
      "busy_id": begin
        grant(1, 5);
        grant(2, 5);
      end
      "over_cap": for (int i = 0; i < 5; i++) grant(0, i);
      "starve": begin
        // Requester 6 waits with no ID while every other requester is granted, one after
        // another, and then requester 0 again once its ID is released (below its minimum
        // again): the seventh grant to others breaks the bound.
        want[6] = 1'b1;
        for (int r = 0; r < 6; r++) begin
          grant(r, r);
          want[6] = 1'b1;
        end
        finish(0, 0);
        grant(0, 7);
        want[6] = 1'b1;
        step();
      end
      "above_first": begin
        // Requester 6 waits with no ID while requester 0, at its minimum, is granted.
        grant(0, 0);
        want[6] = 1'b1;
        grant(0, 1);
        step();
      end
      default: $fatal(1, "unknown fault %s", fault);
    endcase
    step(2);
    $display("CHK_CLEAN %s", fault);
    $finish;
  end

endmodule
