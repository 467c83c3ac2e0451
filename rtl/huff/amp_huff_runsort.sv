// amp_huff_runsort: sorter of Huffman leaves by sorted runs merged from a RAM.
// Function: keys (freq, sym) enter in ascending sym order, one code after the other, each
//   code ended by a close command (literal/length then distance, per request). A close is
//   inserted after every RunKeys keys of a code, so the RunCells-cell insertion sorter
//   (amp_huff_sort) gives out runs of at most RunKeys keys in ascending (freq, sym) order.
//   The writer puts run r of a code at RAM region {run base + r, slot, index} (literal/length
//   runs from 0, distance runs from DistRun; slot = request number mod 2) and, at the code's
//   last key, sends its key count to a four-entry record FIFO; amp_huff_merge merges the
//   code's runs from the RAM. Since runs hold ascending symbol ranges and the insertion
//   sorter keeps arrival order on equal freq, the merged order is the (freq, sym) order of
//   one sorter over the whole code.
// Latency: a code's first key leaves about RunKeys + 3 x runs + 6 cycles after its close.
// Handshakes: in_* and out_* valid/ready as amp_huff_sort (in_close_i: a close, no key;
//   out_last_o marks a code's last key). in_ready_o depends on in_valid_i (a run close is
//   inserted in front of a key). The writer waits while four codes are held (the region it
//   would write is still being merged).
module amp_huff_runsort #(
    parameter int unsigned MaxLit   = 286,  // keys of the first code of a request
    parameter int unsigned MaxDist  = 30,   // keys of the second code
    parameter int unsigned RunKeys  = 32,
    parameter int unsigned RunCells = 34,
    parameter int unsigned FreqW    = 15,
    parameter int unsigned SymW     = 9,
    parameter int unsigned CountW   = 9
) (
    // Clock and synchronous active-low reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Keys and code closes, one a cycle
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic             in_close_i,
    input  logic [FreqW-1:0] in_freq_i,
    input  logic [ SymW-1:0] in_sym_i,
    // Sorted keys of closed codes
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [FreqW-1:0] out_freq_o,
    output logic [ SymW-1:0] out_sym_o,
    output logic             out_last_o,
    // Keys held
    output logic             busy_o
);

  localparam int unsigned LitRuns = (MaxLit + RunKeys - 1) / RunKeys;
  localparam int unsigned DistRuns = (MaxDist + RunKeys - 1) / RunKeys;
  localparam int unsigned MaxRuns = (LitRuns > DistRuns) ? LitRuns : DistRuns;
  localparam int unsigned NumRuns = LitRuns + DistRuns;
  localparam int unsigned IdxW = $clog2(RunKeys);
  localparam int unsigned LenW = $clog2(RunKeys + 1);
  localparam int unsigned RunFieldW = $clog2(NumRuns);
  localparam int unsigned AddrW = RunFieldW + 1 + IdxW;
  localparam int unsigned Words = NumRuns * 2 * RunKeys;
  localparam int unsigned KeyW = FreqW + SymW;
  localparam int unsigned RecDepth = 4;  // codes held: two requests' two codes

  if (RunCells < RunKeys) begin : gen_check_cells
    $fatal(1, "amp_huff_runsort: RunCells must hold a run of RunKeys keys");
  end
  if (NumRuns < 2 || MaxLit + MaxDist >= (1 << CountW)) begin : gen_check_size
    $fatal(1, "amp_huff_runsort: code sizes do not fit the run layout or CountW");
  end

  // Run closes in front of the key that would open a run past RunKeys keys.
  logic                          s_in_valid;
  logic                          s_in_ready;
  logic                          s_in_close;
  logic                          inject;
  logic [              LenW-1:0] run_cnt_q;
  logic                          endq_wr_ready;
  logic                          endq_valid;
  logic                          endq_code_end;
  logic                          s_out_valid;
  logic                          s_out_ready;
  logic [             FreqW-1:0] s_out_freq;
  logic [              SymW-1:0] s_out_sym;
  logic                          s_out_last;
  logic                          sort_busy;
  logic                          wr_fire;
  logic [              IdxW-1:0] w_idx_q;
  logic [         RunFieldW-1:0] w_run_q;
  logic [                   1:0] w_code_q;  // bit 0: distance code, bit 1: slot
  logic [            CountW-1:0] w_cnt_q;
  logic [             AddrW-1:0] wr_addr;
  logic [         RunFieldW-1:0] wr_field;
  logic                          rec_wr_valid;
  logic                          rec_wr_ready;  // implied by the level check; unused
  logic                          rec_valid;
  logic                          rec_ready;
  logic [            CountW-1:0] rec_keys;
  logic [$clog2(RecDepth+1)-1:0] rec_level;
  logic                          rd_en;
  logic [             AddrW-1:0] rd_addr;
  logic [              KeyW-1:0] rd_data;
  logic                          merge_busy;
  logic [                   2:0] endq_level;
  logic                          endq_rd;

  always_comb begin
    inject     = in_valid_i && !in_close_i && (run_cnt_q == LenW'(RunKeys));
    s_in_valid = in_valid_i && endq_wr_ready;
    s_in_close = in_close_i || inject;
    in_ready_o = s_in_ready && endq_wr_ready && !inject;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_cnt_q <= '0;
    end else if (s_in_valid && s_in_ready) begin
      if (s_in_close) run_cnt_q <= '0;
      else run_cnt_q <= run_cnt_q + 1'b1;
    end
  end

  amp_huff_sort #(
      .Cells(RunCells),
      .FreqW(FreqW),
      .SymW (SymW)
  ) u_runs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_in_valid),
      .in_ready_o (s_in_ready),
      .in_close_i (s_in_close),
      .in_freq_i  (in_freq_i),
      .in_sym_i   (in_sym_i),
      .out_valid_o(s_out_valid),
      .out_ready_i(s_out_ready),
      .out_freq_o (s_out_freq),
      .out_sym_o  (s_out_sym),
      .out_last_o (s_out_last),
      .busy_o     (sort_busy)
  );

  // Kind of each closed run: the last of its code or not (at most three runs are closed).
  amp_fifo_sync #(
      .Width(1),
      .Depth(4)
  ) u_endq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(s_in_valid && s_in_ready && s_in_close),
      .wr_ready_o(endq_wr_ready),
      .wr_data_i (in_close_i),
      .rd_valid_o(endq_valid),
      .rd_ready_i(endq_rd),
      .rd_data_o (endq_code_end),
      .level_o   (endq_level)
  );

  // Writer: runs of the code into its region; the code's key count at its last key.
  always_comb begin
    // The record FIFO's registered level, not its ready: the merger's pick stays off this path.
    s_out_ready  = (rec_level != ($clog2(RecDepth + 1))'(RecDepth));
    wr_fire      = s_out_valid && s_out_ready;
    endq_rd      = wr_fire && s_out_last;
    rec_wr_valid = wr_fire && s_out_last && endq_valid && endq_code_end;
    wr_field     = w_run_q + (w_code_q[0] ? RunFieldW'(LitRuns) : '0);
    wr_addr      = {wr_field, w_code_q[1], w_idx_q};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_idx_q  <= '0;
      w_run_q  <= '0;
      w_code_q <= '0;
      w_cnt_q  <= '0;
    end else if (wr_fire) begin
      w_idx_q <= s_out_last ? '0 : w_idx_q + 1'b1;
      w_cnt_q <= w_cnt_q + 1'b1;
      if (s_out_last) w_run_q <= w_run_q + 1'b1;
      if (rec_wr_valid) begin
        w_run_q  <= '0;
        w_cnt_q  <= '0;
        w_code_q <= w_code_q + 1'b1;
      end
    end
  end

  amp_fifo_sync #(
      .Width(CountW),
      .Depth(RecDepth)
  ) u_rec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(rec_wr_valid),
      .wr_ready_o(rec_wr_ready),
      .wr_data_i (w_cnt_q + 1'b1),
      .rd_valid_o(rec_valid),
      .rd_ready_i(rec_ready),
      .rd_data_o (rec_keys),
      .level_o   (rec_level)
  );

  // Run RAM: the writer fills a region only after the merge of the code four back has ended,
  // and the merger reads a code only after its record is written, so no address is read in
  // the cycle it is written.
  amp_ram_2p #(
      .Words(Words),
      .DataW(KeyW)
  ) u_run_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_fire),
      .wr_addr_i(wr_addr),
      .wr_data_i({s_out_freq, s_out_sym})
  );

  amp_huff_merge #(
      .RunKeys(RunKeys),
      .MaxRuns(MaxRuns),
      .DistRun(LitRuns),
      .FreqW  (FreqW),
      .SymW   (SymW),
      .CountW (CountW),
      .AddrW  (AddrW)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_i(rec_valid),
      .rec_ready_o(rec_ready),
      .rec_keys_i (rec_keys),
      .rd_en_o    (rd_en),
      .rd_addr_o  (rd_addr),
      .rd_data_i  (rd_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_freq_o (out_freq_o),
      .out_sym_o  (out_sym_o),
      .out_last_o (out_last_o),
      .busy_o     (merge_busy)
  );

  logic unused_rec_ready;
  assign unused_rec_ready = rec_wr_ready;

  assign busy_o = sort_busy || (endq_level != '0) || (rec_level != '0) || merge_busy ||
                  (run_cnt_q != '0);

endmodule
