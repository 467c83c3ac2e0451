// tb_zstd_wr_ck_fault: unit harness of amp_zstd_wr_ck (DataW 128: 128-byte burst blocks,
//   MaxWrOut 4) and its checker amp_zstd_wr_ck_chk.
// Function: jobs of frames at random ends (no content, one byte, up to two blocks, ends on
//   burst boundaries) with a random destination offset; acked moves in burst boundaries
//   k * 128 - dst_off over bytes already produced, and stops at a random burst (the write
//   error), after which frames go on, so the FIFO fills and drops. At each job's end the
//   unit's checksum must be that of the last frame ending within acked (0x51D8E999 if none).
//   "none" must end with CHK_CLEAN and with drops seen. Faults: "grow_after_drop" (acked
//   grows after a drop), "mid_burst_ack" (acked inside a burst between two frame ends),
//   "ck_unacked" (the checker sees checksum_o change to a frame not acknowledged).
// Latency: none. Handshakes: inputs change after the falling edge.
module tb_zstd_wr_ck_fault;

  localparam int unsigned DataW = 128;
  localparam int unsigned MaxWrOut = 4;
  localparam int unsigned Blk = 128;
  localparam int unsigned BlkW = 7;
  localparam int unsigned Depth = MaxWrOut + 8;
  localparam logic [31:0] XxhEmpty = 32'h51D8_E999;

  logic                   clk;
  logic                   rst_n;
  logic                   clear;
  logic        [BlkW-1:0] dst_off;
  logic                   upd;
  logic        [    31:0] end_v;
  logic        [    31:0] value;
  logic                   open;
  logic        [    31:0] acked;
  logic        [    31:0] checksum;
  logic                   busy;
  logic        [    31:0] chk_checksum;
  logic        [    31:0] bogus;
  logic                   bogus_on;
  string                  fault;
  int unsigned            drops;
  int unsigned            errors;
  int unsigned            bound;
  logic        [    31:0] f_end        [$];
  logic        [    31:0] f_val        [$];

  amp_zstd_wr_ck #(
      .DataW   (DataW),
      .MaxWrOut(MaxWrOut)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (clear),
      .dst_off_i (dst_off),
      .upd_i     (upd),
      .end_i     (end_v),
      .value_i   (value),
      .open_i    (open),
      .acked_i   (acked),
      .checksum_o(checksum),
      .busy_o    (busy)
  );

  assign chk_checksum = bogus_on ? bogus : checksum;

  amp_zstd_wr_ck_chk #(
      .MaxWrOut(MaxWrOut)
  ) u_chk (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (clear),
      .upd_i     (upd),
      .end_i     (end_v),
      .value_i   (value),
      .open_i    (open),
      .acked_i   (acked),
      .checksum_o(chk_checksum),
      .busy_o    (busy),
      .drop      (u_dut.push_req && u_dut.ff_full),
      .level     (u_dut.ff_level)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n && u_dut.push_req && u_dut.ff_full) drops <= drops + 1;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "watchdog: 400000 cycles");
  end

  // Burst boundary k (k >= 1) of the current job
  function automatic logic [31:0] bnd(int unsigned k);
    return 32'(k * Blk) - 32'(dst_off);
  endfunction

  // The spec's value: the last frame ending at or before acked
  function automatic logic [31:0] want_ck();
    logic [31:0] v;
    v = XxhEmpty;
    for (int i = 0; i < f_end.size(); i++) if (f_end[i] <= acked) v = f_val[i];
    return v;
  endfunction

  // Bursts holding a frame end past acked (not yet answered)
  function automatic int unsigned pending_keys();
    int unsigned n;
    logic [31:0] last_key;
    n = 0;
    last_key = '1;
    for (int i = 0; i < f_end.size(); i++) begin
      if (f_end[i] > acked && ((f_end[i] + 32'(dst_off) + Blk - 1) / Blk) != last_key) begin
        n++;
        last_key = (f_end[i] + 32'(dst_off) + Blk - 1) / Blk;
      end
    end
    return n;
  endfunction

  task automatic idle(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // A frame ending at e; one of no content has the checksum of no bytes
  task automatic frame(logic [31:0] e);
    logic [31:0] prev;
    prev = (f_end.size() == 0) ? '0 : f_end[$];
    @(negedge clk);
    upd   = 1'b1;
    end_v = e;
    value = (e == prev) ? XxhEmpty : $urandom();
    f_end.push_back(e);
    f_val.push_back(value);
    @(negedge clk);
    upd = 1'b0;
  endtask

  task automatic start_job(logic [BlkW-1:0] off);
    @(negedge clk);
    clear   = 1'b1;
    dst_off = off;
    open    = 1'b0;
    acked   = '0;
    f_end.delete();
    f_val.delete();
    @(negedge clk);
    clear = 1'b0;
  endtask

  task automatic end_job(string name);
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(negedge clk);
      quiet = busy ? 0 : quiet + 1;
    end
    if (checksum != want_ck()) begin
      $display("%%Error: job %s: checksum %h, want %h (acked %0d)", name, checksum, want_ck(),
               acked);
      errors++;
    end
  endtask

  // Answer the bursts after burst k that end at or before pos, up to burst stop_k: all of
  // them (all_due), else while more than ``bound`` bursts of frame ends are past acked, or at
  // random (the writer's bound while the responses still come: the unit's premise)
  task automatic answer(logic [31:0] pos, int unsigned stop_k, bit all_due, inout int unsigned k);
    bit more;
    more = 1'b1;
    while (more) begin
      more = (k < stop_k) && (bnd(k + 1) <= pos);
      if (more && !all_due) begin
        more = (pending_keys() >= bound) || ($urandom_range(0, 2) == 0);
      end
      if (more) begin
        @(negedge clk);
        k     = k + 1;
        acked = bnd(k);
      end
    end
  endtask

  // A random legal job: frames, acked at burst boundaries over produced bytes, the error at
  // burst stop_k (acked frozen there), frames go on after it
  task automatic random_job(int unsigned n_frames, int unsigned stop_k);
    logic [31:0] pos;
    logic [31:0] next_bnd;
    int unsigned k;
    int unsigned pick;
    logic [31:0] step;
    start_job(BlkW'($urandom_range(0, Blk - 1)));
    pos = '0;
    k   = 0;
    idle($urandom_range(0, 3));
    for (int f = 0; f < n_frames; f++) begin
      next_bnd = bnd(((pos + 32'(dst_off)) / Blk) + 1);
      pick     = $urandom_range(0, 9);
      unique case (pick)
        0: step = '0;
        1: step = 32'd1;
        2: step = next_bnd - pos;
        3: step = next_bnd - pos + 32'd1;
        4: step = next_bnd - pos - 32'd1;
        default: step = 32'($urandom_range(1, 2 * Blk));
      endcase
      pos = pos + step;
      // The write opens with the first byte
      if (pos != '0) open = 1'b1;
      answer(pos, stop_k, 1'b0, k);
      frame(pos);
      idle($urandom_range(0, 6));
    end
    answer(pos, stop_k, 1'b1, k);
    end_job("random");
  endtask

  initial begin
    if (!$value$plusargs("fault=%s", fault)) fault = "none";
    // Bursts holding frame ends past acked before a frame: MaxWrOut + 8 with the new one
    if (!$value$plusargs("bound=%d", bound)) bound = MaxWrOut + 7;
    rst_n    = 1'b0;
    clear    = 1'b0;
    dst_off  = '0;
    upd      = 1'b0;
    end_v    = '0;
    value    = '0;
    open     = 1'b0;
    acked    = '0;
    bogus    = '0;
    bogus_on = 1'b0;
    drops    = 0;
    errors   = 0;
    idle(4);
    rst_n = 1'b1;
    if (fault == "none") begin
      for (int j = 0; j < 300; j++) begin
        random_job($urandom_range(1, 80), $urandom_range(0, 30));
      end
      // Reset in the middle of a job, then one more job
      start_job(BlkW'(5));
      frame(32'd100);
      frame(32'd400);
      @(negedge clk);
      rst_n = 1'b0;
      idle(2);
      rst_n = 1'b1;
      random_job(40, 10);
      if (drops == 0) begin
        $display("%%Error: no entry was dropped at a full FIFO");
        errors++;
      end
    end else if (fault == "grow_after_drop") begin
      start_job('0);
      @(negedge clk);
      open = 1'b1;
      for (int f = 1; f <= int'(Depth) + 4; f++) frame(32'(f * Blk));
      idle(4);
      if (drops == 0) $fatal(1, "no drop");
      @(negedge clk);
      acked = 32'(Blk);
      idle(8);
    end else if (fault == "mid_burst_ack") begin
      start_job('0);
      @(negedge clk);
      open = 1'b1;
      frame(32'd10);
      frame(32'd20);
      frame(32'd300);
      idle(4);
      acked = 32'd15;
      idle(8);
    end else if (fault == "ck_unacked") begin
      start_job('0);
      @(negedge clk);
      open = 1'b1;
      frame(32'd10);
      bogus    = f_val[0];
      bogus_on = 1'b1;
      @(negedge clk);
      bogus_on = 1'b0;
      idle(8);
    end
    if (errors == 0) $display("CHK_CLEAN %s drops %0d", fault, drops);
    $finish;
  end

endmodule
