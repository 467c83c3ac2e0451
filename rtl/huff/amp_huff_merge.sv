// amp_huff_merge: merge of the sorted runs of one code from the run RAM, one key a cycle.
// Function: a code record gives the code's key count m; its keys sit in the RAM region of the
//   code in ceil(m / RunKeys) runs (RunKeys keys each, the last one the rest), each run in
//   ascending (freq, sym) order and run r holding lower symbols than run r + 1. Each run has a
//   three-entry head queue; one RAM read a cycle goes to the lowest-numbered run with keys
//   left in the RAM and room in its queue for what is in flight. A key leaves only while every
//   run with keys left has its head in its queue: the least head by a tournament over the
//   runs (least freq; on equal freq the left, lower-numbered run), so keys leave in ascending
//   (freq, sym) order. Code regions are taken in the order literal/length, distance, with the
//   slot bit alternating per request, as the writer fills them.
// Latency: a code's first key is at the output about 3 x runs + 2 cycles after its record;
//   then one key a cycle (the read for a queue does not wait for the pick that empties it).
// Handshakes: rec_* valid/ready (a record is taken at the end of its code's merge, so the
//   writer's record count covers the region being read); out_* valid/ready through a register
//   slice (out_ready_i reaches no RAM address); rd_* is a read strobe, data the next cycle.
module amp_huff_merge #(
    parameter  int unsigned RunKeys = 32,
    parameter  int unsigned MaxRuns = 9,   // runs of the largest code
    parameter  int unsigned DistRun = 9,   // first run number of the distance region
    parameter  int unsigned FreqW   = 15,
    parameter  int unsigned SymW    = 9,
    parameter  int unsigned CountW  = 9,
    parameter  int unsigned AddrW   = 10,
    localparam int unsigned KeyW    = FreqW + SymW
) (
    // Clock and synchronous active-low reset
    input  logic              clk_i,
    input  logic              rst_ni,
    // Code records: keys of the next code written to the RAM
    input  logic              rec_valid_i,
    output logic              rec_ready_o,
    input  logic [CountW-1:0] rec_keys_i,
    // Run RAM read port
    output logic              rd_en_o,
    output logic [ AddrW-1:0] rd_addr_o,
    input  logic [  KeyW-1:0] rd_data_i,
    // Merged keys of the code
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ FreqW-1:0] out_freq_o,
    output logic [  SymW-1:0] out_sym_o,
    output logic              out_last_o,
    // A code is being merged or its keys are in the output slice
    output logic              busy_o
);

  localparam int unsigned IdxW = $clog2(RunKeys);
  localparam int unsigned LenW = $clog2(RunKeys + 1);
  localparam int unsigned RunW = (MaxRuns > 1) ? $clog2(MaxRuns) : 1;
  localparam int unsigned RunFieldW = AddrW - 1 - IdxW;
  localparam int unsigned Leaves = 1 << RunW;  // tournament width, padded to a power of two
  localparam int unsigned Nodes = 2 * Leaves - 1;
  localparam int unsigned QDepth = 3;

  if (RunKeys < 2 || (RunKeys & (RunKeys - 1)) != 0) begin : gen_check_run
    $fatal(1, "amp_huff_merge: RunKeys must be a power of two, at least 2");
  end
  if (RunFieldW < 1 || (1 << RunFieldW) < DistRun + 1 || DistRun < MaxRuns) begin : gen_check_addr
    $fatal(1, "amp_huff_merge: AddrW leaves no room for the run regions");
  end
  if (MaxRuns * RunKeys >= (1 << CountW)) begin : gen_check_count
    $fatal(1, "amp_huff_merge: CountW too small for MaxRuns x RunKeys keys");
  end

  typedef struct packed {
    logic [FreqW-1:0] freq;
    logic [SymW-1:0]  sym;
  } key_t;

  typedef struct packed {
    logic             valid;
    logic [FreqW-1:0] freq;
    logic [SymW-1:0]  sym;
    logic [RunW-1:0]  run;
  } node_t;

  // Control state (reset): code in progress, its region, keys left, per-run read pointer
  // and queue level, the read in flight.
  logic                              active_q;
  logic  [          1:0]             code_q;  // bit 0: distance code, bit 1: slot
  logic  [   CountW-1:0]             left_q;
  logic  [  MaxRuns-1:0][  LenW-1:0] ptr_q;
  logic  [  MaxRuns-1:0][  LenW-1:0] len_q;
  logic  [  MaxRuns-1:0][       1:0] occ_q;
  logic                              arr_valid_q;
  logic  [     RunW-1:0]             arr_run_q;
  // Datapath: the head queues (entry 0 is the head).
  key_t  [  MaxRuns-1:0][QDepth-1:0] q_q;

  logic                              start;
  logic                              pop;
  logic                              code_end;
  logic  [  MaxRuns-1:0]             arr;
  logic  [  MaxRuns-1:0]             more;
  logic  [  MaxRuns-1:0]             qual;
  logic  [  MaxRuns-1:0]             live;
  logic  [  MaxRuns-1:0]             pop_run;
  logic  [     RunW-1:0]             rd_run;
  logic                              head_ok;
  node_t [    Nodes-1:0]             node;
  node_t                             win;
  key_t                              rd_key;
  logic                              sl_in_ready;
  logic  [  MaxRuns-1:0][  LenW-1:0] len_load;
  logic  [  MaxRuns-1:0][  LenW-1:0] ptr_d;
  logic  [  MaxRuns-1:0][       1:0] occ_d;
  key_t  [  MaxRuns-1:0][QDepth-1:0] q_d;
  logic  [RunFieldW-1:0]             rd_field;

  assign rd_key = rd_data_i;

  // Run state: keys arriving from the RAM, keys left to read, keys not yet given out.
  always_comb begin
    for (int unsigned r = 0; r < MaxRuns; r++) begin
      arr[r]  = arr_valid_q && (arr_run_q == RunW'(r));
      more[r] = (ptr_q[r] != len_q[r]);
      live[r] = more[r] || arr[r] || (occ_q[r] != 2'd0);
      // Room for one more read even if no key leaves this cycle.
      qual[r] = active_q && more[r] && ((3'(occ_q[r]) + 3'(arr[r])) <= 3'(QDepth - 1));
    end
  end

  // Read: lowest qualifying run (priority encoder over the runs).
  always_comb begin
    rd_run = '0;
    for (int i = int'(MaxRuns) - 1; i >= 0; i--) begin
      if (qual[i]) rd_run = RunW'(i);
    end
    rd_en_o   = (qual != '0);
    rd_field  = RunFieldW'(rd_run) + (code_q[0] ? RunFieldW'(DistRun) : '0);
    rd_addr_o = {rd_field, code_q[1], ptr_q[rd_run][IdxW-1:0]};
  end

  // Tournament over the run heads: on equal freq the left (lower-numbered) run wins.
  always_comb begin
    node = '0;
    for (int unsigned r = 0; r < Leaves; r++) begin
      if (r < MaxRuns) begin
        node[Leaves-1+r].valid = (occ_q[(r<MaxRuns)?r : 0] != 2'd0);
        node[Leaves-1+r].freq  = q_q[(r<MaxRuns)?r : 0][0].freq;
        node[Leaves-1+r].sym   = q_q[(r<MaxRuns)?r : 0][0].sym;
        node[Leaves-1+r].run   = RunW'(r);
      end
    end
    for (int k = int'(Leaves) - 2; k >= 0; k--) begin
      if (node[2*k+1].valid && (!node[2*k+2].valid || node[2*k+1].freq <= node[2*k+2].freq))
        node[k] = node[2*k+1];
      else node[k] = node[2*k+2];
    end
    win = node[0];
  end

  // A key leaves when every run with keys left shows its head.
  always_comb begin
    head_ok = 1'b1;
    for (int unsigned r = 0; r < MaxRuns; r++) begin
      if (live[r] && occ_q[r] == 2'd0) head_ok = 1'b0;
    end
    pop      = active_q && head_ok && win.valid && sl_in_ready;
    code_end = pop && (left_q == CountW'(1));
    for (int unsigned r = 0; r < MaxRuns; r++) begin
      pop_run[r] = pop && (win.run == RunW'(r));
    end
    start       = !active_q && rec_valid_i;
    rec_ready_o = code_end;
  end

  // Run lengths of a new code: full runs, then the rest, then empty runs.
  always_comb begin
    for (int unsigned r = 0; r < MaxRuns; r++) begin
      if (32'(rec_keys_i) >= (r + 1) * RunKeys) len_load[r] = LenW'(RunKeys);
      else if (32'(rec_keys_i) > r * RunKeys) len_load[r] = LenW'(rec_keys_i[IdxW-1:0]);
      else len_load[r] = '0;
    end
  end

  // Queues: the head leaves on a pop, an arriving key goes behind the kept entries.
  always_comb begin
    ptr_d = ptr_q;
    occ_d = occ_q;
    q_d   = q_q;
    for (int unsigned r = 0; r < MaxRuns; r++) begin
      if (rd_en_o && rd_run == RunW'(r)) ptr_d[r] = ptr_q[r] + 1'b1;
      if (pop_run[r]) begin
        for (int unsigned e = 0; e + 1 < QDepth; e++) q_d[r][e] = q_q[r][e+1];
        occ_d[r] = occ_q[r] - 1'b1;
      end
      if (arr[r]) begin
        q_d[r][occ_d[r]] = rd_key;
        occ_d[r]         = occ_d[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      code_q      <= '0;
      left_q      <= '0;
      ptr_q       <= '0;
      len_q       <= '0;
      occ_q       <= '0;
      arr_valid_q <= 1'b0;
      arr_run_q   <= '0;
    end else begin
      arr_valid_q <= rd_en_o;
      if (rd_en_o) arr_run_q <= rd_run;
      if (start) begin
        active_q <= 1'b1;
        left_q   <= rec_keys_i;
        ptr_q    <= '0;
        len_q    <= len_load;
        occ_q    <= '0;
      end else begin
        ptr_q <= ptr_d;
        occ_q <= occ_d;
        if (pop) left_q <= left_q - 1'b1;
        if (code_end) begin
          active_q <= 1'b0;
          code_q   <= code_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < MaxRuns; r++) begin
      if (pop_run[r] || arr[r]) q_q[r] <= q_d[r];
    end
  end

  // Output slice: its ready is a register, so the pick does not wait on the next stage.
  amp_reg_slice #(
      .Width(KeyW + 1)
  ) u_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pop),
      .in_ready_o (sl_in_ready),
      .in_data_i  ({code_end, win.freq, win.sym}),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o ({out_last_o, out_freq_o, out_sym_o})
  );

  assign busy_o = active_q || out_valid_o;

endmodule
