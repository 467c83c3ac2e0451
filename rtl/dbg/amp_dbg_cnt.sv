// amp_dbg_cnt: the performance counters of the debug and performance unit.
// Function: NumCnt 64-bit counters. Each has a source index (written with its PERF_SEL) that
//   selects its per-cycle increment from src_inc_i; the low half adds the increment and
//   registers its carry, the high half adds the carry one cycle later. Snapshot copies every
//   counter (halves and pending carry) at once; the read port returns a snapshot with the
//   carry added to the high half. clear_i zeroes every counter, a select write zeroes its own,
//   load_i sets one half of one live counter and of its snapshot. A high half that wraps sets the counter's
//   overflow flag (cleared by ovf_clr_i, a set in the same cycle wins).
// Latency: increment to count: select register, then low half (1 cycle), high half (1 more);
//   rd_en_i to rd_lo_o/rd_hi_o: 1 cycle (rd_hi_o adds the carry combinationally).
// Handshakes: none; one select write, one load and one read per cycle.
module amp_dbg_cnt #(
    parameter  int unsigned NumCnt  = 48,
    parameter  int unsigned NumSrc  = 128,
    parameter  int unsigned IncW    = 6,
    localparam int unsigned SrcIdxW = $clog2(NumSrc),
    localparam int unsigned CntIdxW = (NumCnt > 1) ? $clog2(NumCnt) : 1
) (
    // Clock and synchronous active-low reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Sources and counting control
    input  logic [ NumSrc-1:0][IncW-1:0] src_inc_i,
    input  logic                         count_en_i,
    input  logic                         clear_i,
    input  logic                         snapshot_i,
    // Select write: new source of counter sel_idx_i, which restarts from 0
    input  logic                         sel_wr_i,
    input  logic [CntIdxW-1:0]           sel_idx_i,
    input  logic [SrcIdxW-1:0]           sel_src_i,
    // Preload of one half of one live counter
    input  logic                         load_i,
    input  logic [CntIdxW-1:0]           load_idx_i,
    input  logic                         load_hi_i,
    input  logic [       31:0]           load_data_i,
    // Snapshot read port
    input  logic                         rd_en_i,
    input  logic [CntIdxW-1:0]           rd_idx_i,
    output logic [       31:0]           rd_lo_o,
    output logic [       31:0]           rd_hi_o,
    // Overflow flags and their clear (write 1 to clear)
    input  logic [ NumCnt-1:0]           ovf_clr_i,
    output logic [ NumCnt-1:0]           ovf_o
);

  localparam int unsigned HalfW = 32;

  if (NumCnt < 1 || NumSrc < 2 || IncW < 1 || IncW > HalfW) begin : gen_check_params
    $fatal(1, "amp_dbg_cnt: NumCnt, NumSrc or IncW out of range");
  end

  logic [NumCnt-1:0][HalfW-1:0] snap_lo_q;
  logic [NumCnt-1:0][HalfW-1:0] snap_hi_q;
  logic [NumCnt-1:0]            snap_carry_q;
  logic [NumCnt-1:0]            ovf_q;
  logic [NumCnt-1:0]            ovf_set;

  for (genvar c = 0; c < NumCnt; c++) begin : gen_cnt
    logic [SrcIdxW-1:0] src_q;
    logic [   IncW-1:0] inc_q;
    logic [   IncW-1:0] inc_d;
    logic [  HalfW-1:0] lo_q;
    logic [  HalfW-1:0] lo_d;
    logic [  HalfW-1:0] hi_q;
    logic [  HalfW-1:0] hi_d;
    logic               carry_q;
    logic               carry_d;
    logic               zero;
    logic               load_lo;
    logic               load_hi;

    // Select stage: the counter's source, gated by the counting control.
    always_comb begin
      zero    = clear_i || (sel_wr_i && sel_idx_i == CntIdxW'(c));
      load_lo = load_i && !load_hi_i && load_idx_i == CntIdxW'(c);
      load_hi = load_i && load_hi_i && load_idx_i == CntIdxW'(c);
      inc_d   = count_en_i ? src_inc_i[src_q] : '0;
    end

    // Low half plus increment, carry registered; high half plus the carry of the cycle before.
    always_comb begin
      {carry_d, lo_d} = {1'b0, lo_q} + (HalfW + 1)'(inc_q);
      hi_d            = hi_q + HalfW'(carry_q);
      ovf_set[c]      = carry_q && (hi_q == '1) && !zero && !load_hi;
      if (load_lo) begin
        lo_d    = load_data_i;
        carry_d = 1'b0;
      end
      if (load_hi) hi_d = load_data_i;
      if (zero) begin
        lo_d    = '0;
        hi_d    = '0;
        carry_d = 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        src_q   <= '0;
        inc_q   <= '0;
        lo_q    <= '0;
        hi_q    <= '0;
        carry_q <= 1'b0;
      end else begin
        if (sel_wr_i && sel_idx_i == CntIdxW'(c)) src_q <= sel_src_i;
        inc_q   <= zero ? '0 : inc_d;
        lo_q    <= lo_d;
        hi_q    <= hi_d;
        carry_q <= carry_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        snap_lo_q[c]    <= '0;
        snap_hi_q[c]    <= '0;
        snap_carry_q[c] <= 1'b0;
      end else if (snapshot_i) begin
        snap_lo_q[c]    <= lo_q;
        snap_hi_q[c]    <= hi_q;
        snap_carry_q[c] <= carry_q;
      end else if (load_lo) begin
        snap_lo_q[c] <= load_data_i;
      end else if (load_hi) begin
        snap_hi_q[c]    <= load_data_i;
        snap_carry_q[c] <= 1'b0;
      end
    end
  end

  // Overflow flags: a wrap in the cycle software clears the flag leaves it set.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovf_q <= '0;
    end else begin
      ovf_q <= (ovf_q & ~ovf_clr_i) | ovf_set;
    end
  end

  assign ovf_o = ovf_q;

  // Snapshot read: one counter's snapshot registered, its carry added on the way out.
  logic [HalfW-1:0] rd_lo_q;
  logic [HalfW-1:0] rd_hi_q;
  logic             rd_carry_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_lo_q    <= snap_lo_q[rd_idx_i];
      rd_hi_q    <= snap_hi_q[rd_idx_i];
      rd_carry_q <= snap_carry_q[rd_idx_i];
    end
  end

  assign rd_lo_o = rd_lo_q;
  assign rd_hi_o = rd_hi_q + HalfW'(rd_carry_q);

endmodule
