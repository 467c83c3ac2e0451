// amp_dbg_cnt: the performance counters of the debug and performance unit.
// Function: NumCnt 64-bit counters. Each has a source index (written with its PERF_SEL) that
//   selects its per-cycle increment from src_inc_i by bit group: bit 0 from every source,
//   bits 1 to MidTop-1 from the sources SrcMask gives bit 1 (a compact list), the bits above
//   from those it gives bit MidTop; a select write stores the source's place in each list
//   (all sources in every list by default). The low half adds the increment and registers
//   its carry, the high half adds the carry one cycle later. Snapshot copies every counter
//   (halves and pending carry) at once; the read port returns a snapshot with the carry added
//   to the high half. clear_i zeroes every counter, a select write zeroes its own, load_i sets
//   one half of one live counter and of its snapshot. A high half that wraps sets the
//   counter's overflow flag (cleared by ovf_clr_i, a set in the same cycle wins).
// Latency: increment to count: select register, then low half (1 cycle), high half (1 more);
//   a select write takes effect in the next cycle; rd_en_i to rd_lo_o/rd_hi_o: 1 cycle
//   (rd_hi_o adds the carry combinationally).
// Handshakes: none; one select write, one load and one read per cycle.
module amp_dbg_cnt #(
    parameter  int unsigned NumCnt  = 48,
    parameter  int unsigned NumSrc  = 128,
    parameter  int unsigned IncW    = 6,
    // Bits each source's increment can have; the others are taken as 0
    parameter  logic [NumSrc-1:0][IncW-1:0] SrcMask = '1,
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

  // Bit groups of the increment and the compact source lists of the upper groups: a counter
  // whose source lies outside a list selects the list's last entry, a constant 0. The lists
  // are built at elaboration from SrcMask, so each counter's select over the upper bits spans
  // only the sources that carry them (58 and 12 of 128 with the server's map).
  localparam int unsigned MidTop = (IncW > 4) ? 4 : IncW;
  localparam int unsigned MidW = (MidTop > 1) ? MidTop - 1 : 1;
  localparam int unsigned HighW = (IncW > MidTop) ? IncW - MidTop : 1;

  typedef int unsigned src_list_t[NumSrc+1];

  function automatic int unsigned list_len(input int unsigned bit_idx);
    int unsigned n;
    n = 0;
    for (int unsigned src = 0; src < NumSrc; src++) begin
      if (bit_idx < IncW && SrcMask[src][bit_idx]) n++;
    end
    return n;
  endfunction

  // Entry k of the list of the sources that carry bit_idx (NumSrc past its end).
  function automatic src_list_t list_src(input int unsigned bit_idx);
    src_list_t   list;
    int unsigned n;
    n = 0;
    for (int unsigned k = 0; k <= NumSrc; k++) list[k] = NumSrc;
    for (int unsigned src = 0; src < NumSrc; src++) begin
      if (bit_idx < IncW && SrcMask[src][bit_idx]) begin
        list[n] = src;
        n++;
      end
    end
    return list;
  endfunction

  // Place of each source in that list (the list's length for a source outside it).
  function automatic src_list_t list_pos(input int unsigned bit_idx);
    src_list_t   pos;
    int unsigned n;
    n = 0;
    for (int unsigned src = 0; src < NumSrc; src++) begin
      pos[src] = 0;
      if (bit_idx < IncW && SrcMask[src][bit_idx]) begin
        pos[src] = n;
        n++;
      end
    end
    for (int unsigned src = 0; src < NumSrc; src++) begin
      if (!(bit_idx < IncW && SrcMask[src][bit_idx])) pos[src] = n;
    end
    pos[NumSrc] = n;
    return pos;
  endfunction

  localparam int unsigned NumMid = list_len(1);
  localparam int unsigned NumHigh = list_len(MidTop);
  localparam int unsigned MidIdxW = $clog2(NumMid + 1);
  localparam int unsigned HighIdxW = $clog2(NumHigh + 1);
  localparam src_list_t MidSrc = list_src(1);
  localparam src_list_t HighSrc = list_src(MidTop);
  localparam src_list_t MidPos = list_pos(1);
  localparam src_list_t HighPos = list_pos(MidTop);

  logic [  NumSrc-1:0]            src_bit0;
  logic [    NumMid:0][ MidW-1:0] src_mid;
  logic [   NumHigh:0][HighW-1:0] src_high;
  logic [ MidIdxW-1:0]            sel_mid;
  logic [HighIdxW-1:0]            sel_high;

  always_comb begin
    for (int unsigned src = 0; src < NumSrc; src++) begin
      src_bit0[src] = src_inc_i[src][0];
    end
    src_mid  = '0;
    src_high = '0;
    for (int unsigned k = 0; k < NumMid; k++) begin
      if (MidTop > 1) src_mid[k] = MidW'(src_inc_i[MidSrc[k]] >> 1);
    end
    for (int unsigned k = 0; k < NumHigh; k++) begin
      if (IncW > MidTop) src_high[k] = HighW'(src_inc_i[HighSrc[k]] >> MidTop);
    end
  end

  // Places of the written source in the lists, looked up once for all counters.
  always_comb begin
    sel_mid  = '0;
    sel_high = '0;
    for (int unsigned src = 0; src < NumSrc; src++) begin
      if (sel_src_i == SrcIdxW'(src)) begin
        sel_mid  = MidIdxW'(MidPos[src]);
        sel_high = HighIdxW'(HighPos[src]);
      end
    end
  end

  logic [NumCnt-1:0][HalfW-1:0] snap_lo_q;
  logic [NumCnt-1:0][HalfW-1:0] snap_hi_q;
  logic [NumCnt-1:0]            snap_carry_q;
  logic [NumCnt-1:0]            ovf_q;
  logic [NumCnt-1:0]            ovf_set;

  for (genvar c = 0; c < NumCnt; c++) begin : gen_cnt
    logic [ SrcIdxW-1:0] src_q;
    logic [ MidIdxW-1:0] mid_q;
    logic [HighIdxW-1:0] high_q;
    logic [    IncW-1:0] inc_sel;
    logic [    IncW-1:0] inc_q;
    logic [    IncW-1:0] inc_d;
    logic [   HalfW-1:0] lo_q;
    logic [   HalfW-1:0] lo_d;
    logic [   HalfW-1:0] hi_q;
    logic [   HalfW-1:0] hi_d;
    logic                carry_q;
    logic                carry_d;
    logic                zero;
    logic                load_lo;
    logic                load_hi;

    // Select stage: the counter's source, gated by the counting control.
    always_comb begin
      zero    = clear_i || (sel_wr_i && sel_idx_i == CntIdxW'(c));
      load_lo = load_i && !load_hi_i && load_idx_i == CntIdxW'(c);
      load_hi = load_i && load_hi_i && load_idx_i == CntIdxW'(c);
      inc_sel = IncW'(src_bit0[src_q]);
      if (MidTop > 1) inc_sel = inc_sel | IncW'({src_mid[mid_q], 1'b0});
      if (IncW > MidTop) inc_sel = inc_sel | IncW'({src_high[high_q], MidTop'(0)});
      inc_d = count_en_i ? inc_sel : '0;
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
        mid_q   <= MidIdxW'(MidPos[0]);
        high_q  <= HighIdxW'(HighPos[0]);
        inc_q   <= '0;
        lo_q    <= '0;
        hi_q    <= '0;
        carry_q <= 1'b0;
      end else begin
        if (sel_wr_i && sel_idx_i == CntIdxW'(c)) begin
          src_q  <= sel_src_i;
          mid_q  <= sel_mid;
          high_q <= sel_high;
        end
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
