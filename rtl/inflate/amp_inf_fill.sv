// amp_inf_fill: fills one two-level lookup table (literal/length or distance) from code
//   lengths (DEFLATE Compressed Data Format Specification, section 3.2.2).
// Function: the symbols with a non-zero length are taken in index order, one a cycle (groups
//   of 16 with a mask of their non-zero lengths, nz_i, and a find-first-set; a group with
//   none costs one cycle): code = next code of its length (incremented), bit-reversed into
//   stream order. A code of at most RootBits bits writes its
//   root replicas (index = code in stream order, stride 2**len): a banked root takes four a
//   cycle, a flop root all in one write. A longer code writes its replicas in the second-level
//   table of its root prefix P, and the first code of a prefix (low code bits zero) also writes
//   P's SUB root entry. Table of P: width w(P) = longest length under P - RootBits; the tables
//   are placed below the top of the second-level region in decreasing P order, so widths
//   decrease downwards and every table is aligned to its size: offset(P) = base[w] + (P << w),
//   with base[w] computed once per fill from the first prefix of each length. single_i adds
//   the absent code of a single length-1 code as BAD entries of length 1.
// Latency: MaxSub cycles of set-up, then one cycle per symbol of non-zero length and one per
//   group of 16 without one (reached after the set-up), plus one per extra write cycle
//   (a banked root code shorter than RootBits-2 bits, a long code's replicas and SUB entry),
//   plus 4 cycles of pipeline; done_o pulses after the last write.
// Handshakes: start_i only while idle; clear_i stops a fill. The table is written on the
//   root_* or sub_* port, one write a cycle.
module amp_inf_fill
  import amp_inf_pkg::*;
#(
    parameter int unsigned RootBits = 9,
    parameter int unsigned SubAddrW = 10,
    parameter bit          IsDist   = 1'b0,
    parameter bit          Banked   = 1'b1
) (
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Control
    input  logic                            start_i,
    input  logic                            clear_i,
    input  logic           [   LenIdxW-1:0] nsym_i,
    input  amp_inf_next_t                   next_i,
    input  logic                            single_i,
    output logic                            busy_o,
    output logic                            done_o,
    // Code lengths: the length of symbol sym_o; the non-zero lengths of group grp_o
    output logic           [   LenIdxW-1:0] sym_o,
    input  logic           [           3:0] len_i,
    output logic           [   LenGrpW-1:0] grp_o,
    input  logic           [LenGrpSyms-1:0] nz_i,
    // Table writes: a root index with its code length (all replicas of the index's low len
    // bits, or on a banked root the four of one word), or a second-level address
    output logic                            root_we_o,
    output logic           [  RootBits-1:0] root_idx_o,
    output logic           [           3:0] root_len_o,
    output logic                            sub_we_o,
    output logic           [  SubAddrW-1:0] sub_addr_o,
    output amp_inf_entry_t                  data_o
);

  localparam int unsigned MaxSub = MaxCodeBits - RootBits;
  localparam int unsigned SubW = $clog2(MaxSub + 1);
  localparam int unsigned PW = RootBits + 1;
  localparam int unsigned BankBits = 2;

  if (RootBits + MaxSub != MaxCodeBits || RootBits < 3 || MaxSub > 9) begin : gen_check
    $fatal(1, "amp_inf_fill: RootBits must be 6 to 12");
  end

  typedef enum logic [1:0] {
    StIdle,
    StBase,
    StRun
  } state_e;

  state_e                                         state_q;
  logic           [       SubW-1:0]               wstep_q;
  logic           [   SubAddrW-1:0]               acc_q;
  logic           [       MaxSub:1][      PW-1:0] first_q;
  logic           [       MaxSub:1][SubAddrW-1:0] base_q;
  amp_inf_next_t                                  next_q;
  logic           [    LenIdxW-1:0]               nsym_q;
  logic           [    LenGrpW-1:0]               last_grp_q;
  logic                                           single_q;
  logic                                           phantom_q;
  logic                                           src_done;
  // S0: group being taken, its non-zero lengths not yet taken, the next group to load
  logic           [    LenGrpW-1:0]               grp_q;
  logic           [ LenGrpSyms-1:0]               pend_q;
  logic           [    LenGrpW-1:0]               gnext_q;
  logic                                           grp_end_q;
  logic           [ LenGrpSyms-1:0]               grp_mask;
  logic           [ LenGrpSyms-1:0]               pend_rest;
  logic           [ LenGrpBits-1:0]               pend_first;
  logic                                           pend_have;
  logic                                           grp_load;
  logic                                           take_phantom;
  logic           [    LenIdxW-1:0]               s0_sym;
  // S1: symbol and length; S2: code in stream order; W: writes
  logic                                           s1_vld_q;
  logic           [    LenIdxW-1:0]               s1_sym_q;
  logic           [            3:0]               s1_len_q;
  logic                                           s1_bad_q;
  logic                                           s2_vld_q;
  logic           [    LenIdxW-1:0]               s2_sym_q;
  logic           [            3:0]               s2_len_q;
  logic                                           s2_bad_q;
  logic           [MaxCodeBits-1:0]               s2_rev_q;
  logic                                           w_vld_q;
  logic                                           w_long_q;
  logic                                           w_first_q;
  logic                                           w_sub;
  logic           [MaxCodeBits-1:0]               w_rev_q;
  logic           [            3:0]               w_len_q;
  logic           [            3:0]               w_shift_q;
  logic           [            9:0]               w_last_q;
  logic           [            9:0]               w_step_q;
  logic           [   SubAddrW-1:0]               w_off_q;
  logic           [       SubW-1:0]               w_width_q;
  amp_inf_entry_t                                 w_ent_q;
  logic                                           w_free;
  logic                                           s2_free;
  logic                                           s1_free;
  logic                                           s0_take;
  // S2 results
  logic           [   RootBits-1:0]               s2_prefix;
  logic           [       SubW-1:0]               s2_width;
  logic           [   SubAddrW-1:0]               s2_off;
  logic                                           s2_long;
  logic           [            3:0]               s2_shift;
  logic           [            9:0]               s2_last;
  amp_inf_entry_t                                 s2_ent;
  logic           [MaxCodeBits-1:0]               s1_code;
  logic           [MaxCodeBits-1:0]               s1_rev;

  // ---------------------------------------------------------------------------------------
  // Set-up: first prefix of each long length and the base of each table width, from the
  // widest down (tables of wider widths lie above)
  // ---------------------------------------------------------------------------------------
  function automatic logic [PW-1:0] first_prefix(input amp_inf_next_t n, input int unsigned w);
    return PW'(n[RootBits+w] >> w);
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle:  if (start_i) state_q <= StBase;
        StBase:  if (wstep_q == SubW'(1)) state_q <= StRun;
        StRun:   if (done_o) state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  // The width step ends the base phase: control state, reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wstep_q <= '0;
    end else if (start_i) begin
      wstep_q <= SubW'(MaxSub);
    end else if (state_q == StBase) begin
      wstep_q <= wstep_q - SubW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q    <= '0;
      next_q   <= next_i;
      nsym_q   <= nsym_i;
      single_q <= single_i;
      for (int unsigned w = 1; w <= MaxSub; w++) first_q[w] <= first_prefix(next_i, w);
    end else if (state_q == StBase) begin
      logic [PW-1:0] lim;
      logic [PW-1:0] first;
      first = first_q[wstep_q];
      lim   = (wstep_q == SubW'(MaxSub)) ? PW'(1 << RootBits) : first_q[wstep_q+1];
      // Tables of width w: prefixes first .. lim-1, ending where the wider ones begin
      base_q[wstep_q] <= SubAddrW'(0) - acc_q - SubAddrW'(32'(lim) << wstep_q);
      acc_q           <= acc_q + SubAddrW'(32'(lim - first) << wstep_q);
    end else if (s1_vld_q && s2_free) begin
      next_q[s1_len_q] <= next_q[s1_len_q] + NextCodeW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // S0: the lowest non-zero length of the current group a cycle (zero lengths skipped); the
  // next group's mask is loaded when the last one is taken, or at once for a group with none;
  // the absent code of a single code last
  // ---------------------------------------------------------------------------------------
  always_comb begin
    pend_have  = (pend_q != '0);
    pend_first = '0;
    for (int i = LenGrpSyms - 1; i >= 0; i--) begin
      if (pend_q[i]) pend_first = LenGrpBits'(i);
    end
    pend_rest = pend_q & ~(LenGrpSyms'(1) << pend_first);
    // Symbols at or past nsym are not taken
    for (int unsigned b = 0; b < LenGrpSyms; b++) begin
      grp_mask[b] = nz_i[b] && ({gnext_q, LenGrpBits'(b)} < nsym_q);
    end
    src_done = !pend_have && grp_end_q && !(single_q && !phantom_q);
    take_phantom = !pend_have && grp_end_q && single_q && !phantom_q;
    s0_take = (state_q == StRun) && (pend_have || take_phantom) && s1_free;
    // Load the next group: none pending (also during the set-up), or its last bit taken
    grp_load = (state_q != StIdle) && !grp_end_q && (!pend_have || (s0_take && pend_rest == '0));
    s0_sym = take_phantom ? nsym_q : {grp_q, pend_first};
  end

  // Group walk: control state, reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_q     <= '0;
      gnext_q    <= '0;
      grp_q      <= '0;
      grp_end_q  <= 1'b0;
      phantom_q  <= 1'b0;
      last_grp_q <= '0;
    end else if (start_i) begin
      pend_q     <= '0;
      gnext_q    <= '0;
      grp_end_q  <= 1'b0;
      phantom_q  <= 1'b0;
      last_grp_q <= LenGrpW'((nsym_i - LenIdxW'(1)) >> LenGrpBits);
    end else begin
      if (grp_load) begin
        pend_q    <= grp_mask;
        grp_q     <= gnext_q;
        gnext_q   <= gnext_q + LenGrpW'(1);
        grp_end_q <= (gnext_q == last_grp_q);
      end else if (s0_take && pend_have) begin
        pend_q <= pend_rest;
      end
      if (s0_take && take_phantom) phantom_q <= 1'b1;
    end
  end

  assign sym_o = s0_sym;
  assign grp_o = gnext_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || start_i) begin
      s1_vld_q <= 1'b0;
    end else if (s1_free) begin
      s1_vld_q <= s0_take && (take_phantom || (len_i != 4'd0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_take) begin
      s1_sym_q <= s0_sym;
      s1_bad_q <= take_phantom;
      s1_len_q <= take_phantom ? 4'd1 : len_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // S1: the code of the symbol, most significant bit first, and in stream order
  // ---------------------------------------------------------------------------------------
  always_comb begin
    s1_code = MaxCodeBits'(next_q[s1_len_q]);
    // The absent code of a single length-1 code is code 1
    if (s1_bad_q) s1_code = MaxCodeBits'(1);
    for (int unsigned b = 0; b < MaxCodeBits; b++) begin
      s1_rev[b] = (b < 32'(s1_len_q)) ? s1_code[32'(s1_len_q)-1-b] : 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || start_i) begin
      s2_vld_q <= 1'b0;
    end else if (s2_free) begin
      s2_vld_q <= s1_vld_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_vld_q && s2_free) begin
      s2_sym_q <= s1_sym_q;
      s2_len_q <= s1_len_q;
      s2_bad_q <= s1_bad_q;
      s2_rev_q <= s1_rev;
    end
  end

  // ---------------------------------------------------------------------------------------
  // S2: second-level table of a long code (width by the prefix, aligned offset), write count
  // ---------------------------------------------------------------------------------------
  always_comb begin
    s2_long = (s2_len_q > 4'(RootBits));
    // The prefix as a number (first code bit most significant)
    for (int unsigned b = 0; b < RootBits; b++) s2_prefix[b] = s2_rev_q[RootBits-1-b];
    s2_width = SubW'(1);
    for (int unsigned w = 1; w <= MaxSub; w++) begin
      if (PW'(s2_prefix) >= first_q[w]) s2_width = SubW'(w);
    end
    s2_off   = base_q[s2_width] + SubAddrW'(32'(s2_prefix) << s2_width);
    s2_shift = s2_long ? 4'(s2_len_q - 4'(RootBits)) : s2_len_q;
    if (s2_long) begin
      // 2**(w - (len - RootBits)) replicas, after the SUB entry for the prefix's first code
      s2_last = 10'((32'd1 << (32'(s2_width) - 32'(s2_shift))) - 1) +
                ((s2_rev_q[MaxCodeBits-1:RootBits] == '0) ? 10'd1 : 10'd0);
    end else if (Banked && s2_len_q < 4'(RootBits - BankBits)) begin
      s2_last = 10'((32'd1 << (RootBits - BankBits - 32'(s2_len_q))) - 1);
    end else begin
      s2_last = '0;
    end
    if (IsDist) begin
      s2_ent = dist_entry(s2_sym_q[4:0], s2_len_q);
    end else begin
      s2_ent = lit_entry(s2_sym_q, s2_len_q);
    end
    if (s2_bad_q) begin
      s2_ent          = '0;
      s2_ent.kind     = KindBad;
      s2_ent.code_len = 4'd1;
      s2_ent.total    = 5'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // W: the writes of one code, one a cycle
  // ---------------------------------------------------------------------------------------
  always_comb begin
    w_free  = !w_vld_q || (w_step_q == w_last_q);
    s2_free = !s2_vld_q || w_free;
    s1_free = !s1_vld_q || s2_free;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || start_i) begin
      w_vld_q <= 1'b0;
    end else if (w_free) begin
      w_vld_q <= s2_vld_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_vld_q && w_free) begin
      w_long_q  <= s2_long;
      w_first_q <= s2_long && (s2_rev_q[MaxCodeBits-1:RootBits] == '0);
      w_rev_q   <= s2_rev_q;
      w_len_q   <= s2_len_q;
      w_shift_q <= s2_shift;
      w_last_q  <= s2_last;
      w_step_q  <= '0;
      w_off_q   <= s2_off;
      w_width_q <= s2_width;
      w_ent_q   <= s2_ent;
    end else if (w_vld_q) begin
      w_step_q <= w_step_q + 10'd1;
    end
  end

  // Outputs: replica k of a long code at index rev_low | (k << shift) of its table; a root
  // code's write j at index rev | (j << len)
  always_comb begin
    logic [9:0] k;
    logic [9:0] sub_idx;
    // The first write of a prefix's first code is the prefix's SUB root entry
    w_sub      = w_first_q && (w_step_q == '0);
    k          = w_step_q - (w_first_q ? 10'd1 : 10'd0);
    sub_idx    = 10'(w_rev_q >> RootBits) | 10'(32'(k) << w_shift_q);
    root_we_o  = w_vld_q && (!w_long_q || w_sub);
    root_idx_o = w_rev_q[RootBits-1:0] | RootBits'(32'(w_step_q) << w_len_q);
    root_len_o = w_len_q;
    sub_we_o   = w_vld_q && w_long_q && !w_sub;
    sub_addr_o = w_off_q | SubAddrW'(sub_idx);
    data_o     = w_ent_q;
    if (w_sub) begin
      root_idx_o      = w_rev_q[RootBits-1:0];
      root_len_o      = 4'(RootBits);
      data_o          = '0;
      data_o.kind     = KindSub;
      data_o.code_len = 4'(RootBits);
      data_o.total    = 5'(RootBits);
      data_o.extra    = 4'(w_width_q);
      data_o.value    = 16'(w_off_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      done_o <= 1'b0;
    end else begin
      done_o <= (state_q == StRun) && src_done && !s1_vld_q && !s2_vld_q && !s0_take &&
                (!w_vld_q || w_step_q == w_last_q) && !done_o;
    end
  end

  assign busy_o = (state_q != StIdle);

endmodule
