// amp_inf_decode: Huffman decode loop and token stages of an inflate lane.
// Function: decodes one literal, or one length symbol with its distance symbol, per cycle from
//   the bit buffer's window through the two-level lookup tables (litlen table in a 1-port RAM,
//   read one symbol ahead; distance root in a register array read in the same cycle). Token
//   stage T1 adds the extra-bit values, T2 checks them against the output count (room, history)
//   and pushes copy-engine commands. Also pushes the lane's stored-data chunks and the end
//   marker, so that every output byte is counted in one place (a chunk's mode says whether it
//   counts as output, as history only, or neither: doc/units/copy_engine.rst). First error
//   is kept.
//   The loop's advance and next table address are selected by the entry's bit count from
//   values computed for every possible count beside the table read.
// Latency: start_i to the first lookup 1 cycle (with enough bits), lookup 1 cycle, T1 and T2
//   one cycle each: a symbol is pushed 3 cycles after its entry is on the RAM output.
// Handshakes: the loop advances only while cmd_room_i (a registered FIFO level compare) is
//   high; commands are pushed without back-pressure (cmd_valid_o has no ready). chunk_valid_i
//   and end_i are taken at once and must only come while the loop and the token stages are
//   idle. Table writes (tbl_we_i) only while the loop is idle.
module amp_inf_decode
  import amp_inf_pkg::*;
#(
    parameter int unsigned AvailW = 10
) (
    // Clock and synchronous active-low reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Job: clears counters and the error, sets the room to the destination capacity
    input  logic                                 job_start_i,
    input  logic              [            31:0] dst_cap_i,
    // Block control
    input  logic                                 start_i,
    input  logic                                 stop_i,
    output logic                                 busy_o,
    output logic                                 eob_o,
    // Table writes (from the fills): litlen root (one index, or the four banks of one word
    // for a code of at most 7 bits), litlen second level, distance root (every replica of the
    // index's low len bits; clear sets all to BAD of length 1), distance second level
    input  logic                                 lit_root_we_i,
    input  logic              [ LitRootBits-1:0] lit_root_idx_i,
    input  logic              [             3:0] lit_root_len_i,
    input  logic                                 lit_sub_we_i,
    input  logic              [    LitAddrW-1:0] lit_sub_addr_i,
    input  amp_inf_entry_t                       lit_data_i,
    input  logic                                 tbl_clear_i,
    input  logic                                 dist_root_we_i,
    input  logic              [DistRootBits-1:0] dist_root_idx_i,
    input  logic              [             3:0] dist_root_len_i,
    input  logic                                 dist_sub_we_i,
    input  logic              [   DistAddrW-1:0] dist_sub_addr_i,
    input  amp_inf_entry_t                       dist_data_i,
    // Bit buffer
    input  logic              [        WinW-1:0] win_i,
    input  logic              [      AvailW-1:0] avail_i,
    input  logic                                 in_end_i,
    input  logic              [            31:0] abs_i,
    output logic              [             7:0] adv_o,
    // Stored data, context record commands and end marker from the lane controller
    input  logic                                 chunk_valid_i,
    input  amp_copy_op_e                         chunk_op_i,
    input  amp_copy_mode_e                       chunk_mode_i,
    input  logic              [    CopyCntW-1:0] chunk_bytes_i,
    input  logic              [ CopyBytes*8-1:0] chunk_data_i,
    input  logic                                 end_i,
    // Commands to the copy engine's FIFO
    output logic                                 cmd_valid_o,
    output amp_copy_cmd_t                        cmd_o,
    input  logic                                 cmd_room_i,
    // Output count and first error
    output logic              [            31:0] produced_o,
    output logic              [            31:0] room_o,
    output logic              [            16:0] hist_o,
    output logic                                 err_valid_o,
    output amp_pkg::amp_err_e                    err_code_o,
    output logic              [            31:0] err_off_o,
    // Debug events: literal/length symbols passed by T2 (0 to 2), end-of-block code passed,
    // loop held by the command FIFO's room
    output logic              [             1:0] evt_symbols_o,
    output logic                                 evt_eob_o,
    output logic                                 evt_stall_o
);

  localparam logic [16:0] HistMax = 17'(amp_cfg_pkg::InflateHistBytes);
  // Bit counts of a litlen entry (code and extra bits) that a literal or a length can have,
  // and the entries' total field width
  localparam int unsigned LitTotalMax = MaxCodeBits + 5;
  localparam int unsigned Totals = 32;
  // Output counters: low bits that take a push (at most 258 bytes, one carry or borrow a
  // cycle) and the high bits, which take the registered carry or borrow in the next cycle
  localparam int unsigned CntLoW = 10;
  localparam int unsigned CntHiW = 32 - CntLoW;
  // Second literal of a pair: litlen codes of at most ShortBits bits, in a register array of
  // ShortWords entries read at every bit count a first literal from the root can have (1 to
  // the root width)
  localparam int unsigned ShortBits = 8;
  localparam int unsigned ShortWords = 1 << ShortBits;

  typedef enum logic [1:0] {
    TokLit  = 2'd0,
    TokCopy = 2'd1,
    TokEob  = 2'd2,
    TokErr  = 2'd3
  } tok_e;

  // Loop state
  logic                                                  run_q;
  logic                                                  run_d;
  logic                                                  ent_vld_q;
  logic                                                  ent_vld_d;
  logic              [             5:0]                  sub_mask;
  logic              [             5:0]                  sub_idx;
  amp_inf_entry_t                                        ent;
  amp_inf_entry_t                                        dent;
  amp_inf_entry_t                                        dist_root_q  [DistRootWords];
  logic              [DistRootBits-1:0]                  dist_idx;
  logic              [             5:0]                  tok_bits;
  logic                                                  avail_ok;
  logic                                                  fit_lit;
  logic                                                  fit_dcode;
  logic                                                  fit_all;
  logic                                                  go;
  logic                                                  consume;
  logic                                                  tok_emit;
  logic                                                  tok_stop;
  logic                                                  t2_push;
  logic              [DistRootBits+8:0]                  win_t1;
  tok_e                                                  tok_kind;
  amp_pkg::amp_err_e                                     tok_err;
  logic                                                  lookup_root;
  logic                                                  lookup_next;
  logic                                                  lookup_sub;
  logic              [    LitAddrW-1:0]                  ram_addr;
  // Per possible litlen bit count t (index), from the window beside the table read: a
  // length's bits with its distance root code and the next root index after them; a
  // literal's bits with a paired short literal and the next root index after them
  logic              [      Totals-1:0][            5:0] len_tok;
  logic              [      Totals-1:0][LitRootBits-1:0] len_nxt;
  logic              [      Totals-1:0]                  len_dist;
  logic              [      Totals-1:0][            5:0] lit_tok;
  logic              [      Totals-1:0][LitRootBits-1:0] lit_nxt;
  // Selected by the entry's total (or from the distance second-level entry)
  logic              [             5:0]                  sel_len_tok;
  logic              [ LitRootBits-1:0]                  sel_len_nxt;
  logic                                                  sel_len_dist;
  logic              [             5:0]                  sub_tok;
  logic                                                  ram_req;
  logic              [      EntryW-1:0]                  ram_rdata;
  logic              [    LitBanks-1:0]                  bank_we;
  logic              [LitBankAddrW-1:0]                  bank_waddr;
  logic              [LitBankAddrW-1:0]                  bank_addr;
  logic              [      EntryW-1:0]                  bank_rdata   [     LitBanks];
  logic              [             1:0]                  rd_bank_q;
  // Second literal: short litlen codes (at most ShortBits bits) in registers; bits is the
  // code's length for a literal and 0 for any other kind (no pair)
  typedef struct packed {
    logic [3:0] bits;
    logic [7:0] lit;
  } short_lit_t;
  short_lit_t                        lit_short_q   [ShortWords];
  short_lit_t                        lshort;
  logic              [ShortBits-1:0] short_idx;
  logic                              pair;
  logic                              root_lit;
  // Distance second level
  amp_inf_entry_t                    droot;
  logic                              dsub_start;
  logic                              dsub_vld_q;
  logic              [DistAddrW-1:0] dsub_addr;
  logic                              dsub_req;
  logic              [   EntryW-1:0] dsub_rdata;
  amp_inf_entry_t                    dsub_ent;

  // T1 and T2 registers
  logic                              t1_vld_q;
  tok_e                              t1_kind_q;
  amp_pkg::amp_err_e                 t1_err_q;
  amp_inf_entry_t                    t1_ent_q;
  amp_inf_entry_t                    t1_dent_q;
  logic              [     WinW-1:0] t1_win_q;
  logic              [         31:0] t1_abs_q;
  logic              [          4:0] t1_lbits_q;
  logic                              t1_pair_q;
  logic              [          7:0] t1_lit2_q;
  logic                              t2_pair_q;
  logic              [          7:0] t2_lit2_q;
  logic              [         15:0] t1_ev;
  logic              [         15:0] t1_dv;
  logic              [          5:0] t1_dshift;
  logic                              t2_vld_q;
  tok_e                              t2_kind_q;
  amp_pkg::amp_err_e                 t2_err_q;
  logic              [          7:0] t2_lit_q;
  logic              [          8:0] t2_len_q;
  logic              [         16:0] t2_dist_q;
  logic              [         31:0] t2_abs_q;
  logic              [         31:0] t2_dabs_q;

  // Counters and error
  logic              [   CntLoW-1:0] prod_lo_q;
  logic              [   CntHiW-1:0] prod_hi_q;
  logic              [   CntHiW-1:0] prod_hi_inc_q;
  logic                              prod_carry_q;
  logic              [   CntHiW-1:0] prod_hi;
  logic              [   CntLoW-1:0] room_lo_q;
  logic              [   CntHiW-1:0] room_hi_q;
  logic              [   CntHiW-1:0] room_hi_dec_q;
  logic                              room_borrow_q;
  logic              [   CntHiW-1:0] room_hi;
  logic                              room_small;
  logic                              room_zero;
  logic              [          8:0] push_n;
  logic              [         16:0] hist_q;
  logic                              err_q;
  amp_pkg::amp_err_e                 err_code_q;
  logic              [         31:0] err_off_q;
  logic                              eob_q;
  logic                              push;
  logic              [          8:0] push_len;
  logic                              t2_over;
  logic                              t2_far;
  logic                              t2_fail;
  amp_pkg::amp_err_e                 t2_fail_code;
  logic              [         31:0] t2_fail_off;
  logic              [         16:0] hist_sum;
  logic                              push_out;
  logic                              push_hist;

  // ---------------------------------------------------------------------------------------
  // Lookup tables
  // ---------------------------------------------------------------------------------------
  // Litlen table: four banks; every bank is read with the same word address and the bank of
  // the read is selected after the RAM (a registered select, as a macro row multiplexer).
  // Writes: a root code of at most 7 bits writes one word in all four banks (its replicas
  // 128 apart), an 8-bit code two banks, a 9-bit code and a second-level entry one.
  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    if (lit_root_we_i) begin
      bank_waddr = {1'b0, lit_root_idx_i[6:0]};
      for (int unsigned b = 0; b < LitBanks; b++) begin
        if (lit_root_len_i <= 4'd7) begin
          bank_we[b] = 1'b1;
        end else if (lit_root_len_i == 4'd8) begin
          bank_we[b] = (b[0] == lit_root_idx_i[7]);
        end else begin
          bank_we[b] = (2'(b) == lit_root_idx_i[8:7]);
        end
      end
    end else if (lit_sub_we_i) begin
      bank_waddr = {lit_sub_addr_i[9], lit_sub_addr_i[6:0]};
      for (int unsigned b = 0; b < LitBanks; b++) begin
        bank_we[b] = (2'(b) == lit_sub_addr_i[8:7]);
      end
    end
    bank_addr = (bank_we != '0) ? bank_waddr : {ram_addr[9], ram_addr[6:0]};
  end

  for (genvar b = 0; b < LitBanks; b++) begin : gen_bank
    amp_ram_1p #(
        .Words(LitBankWords),
        .DataW(EntryW)
    ) u_lit_table (
        .clk_i  (clk_i),
        .req_i  (ram_req || bank_we[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr),
        .wdata_i(lit_data_i),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i) begin
    if (ram_req) rd_bank_q <= ram_addr[8:7];
  end

  assign ram_rdata = bank_rdata[rd_bank_q];

  // Distance root: flops, read in the loop's cycle; a write sets every replica at once
  for (genvar i = 0; i < DistRootWords; i++) begin : gen_dist_root
    logic root_we;
    assign root_we = dist_root_we_i &&
        (((DistRootBits'(i) ^ dist_root_idx_i) & ~(6'h3f << dist_root_len_i)) == '0);
    always_ff @(posedge clk_i) begin
      if (tbl_clear_i) begin
        dist_root_q[i] <= '{
            kind: KindBad,
            code_len: 4'd1,
            extra: 4'd0,
            total: 5'd1,
            value: 16'd0
        };
      end else if (root_we) begin
        dist_root_q[i] <= dist_data_i;
      end
    end
  end

  // Short litlen codes: every root write of a code of at most ShortBits bits also sets all its
  // replicas here in one cycle (a literal gets its code length; any other kind 0, not paired).
  // A code of at most 7 bits is written once per bank word, 2**(7 - len) times: each write
  // sets the same replicas with the same value.
  for (genvar i = 0; i < ShortWords; i++) begin : gen_lit_short
    logic short_we;
    assign short_we = lit_root_we_i && (lit_root_len_i <= 4'(ShortBits)) &&
        (((ShortBits'(i) ^ lit_root_idx_i[ShortBits-1:0]) &
          ~({ShortBits{1'b1}} << lit_root_len_i)) == '0);
    always_ff @(posedge clk_i) begin
      if (!rst_ni || tbl_clear_i) begin
        lit_short_q[i].bits <= '0;
      end else if (short_we) begin
        lit_short_q[i].bits <= (lit_data_i.kind == KindLit) ? lit_data_i.code_len : 4'd0;
      end
    end
    always_ff @(posedge clk_i) begin
      if (short_we) begin
        lit_short_q[i].lit <= lit_data_i.value[7:0];
      end
    end
  end

  // Distance second level: one read per long distance code, in the cycle its SUB root entry
  // is seen (the root entry's offset ORed with the index bits after the root, no adder)
  always_comb begin
    dsub_addr = droot.value[DistAddrW-1:0] |
                DistAddrW'(win_t1[DistRootBits+:9] & 9'(~(9'h1ff << droot.extra)));
    dsub_req = dsub_start || dist_sub_we_i;
  end

  amp_ram_1p #(
      .Words(DistSubWords),
      .DataW(EntryW)
  ) u_dist_table (
      .clk_i  (clk_i),
      .req_i  (dsub_req),
      .we_i   (dist_sub_we_i),
      .addr_i (dist_sub_we_i ? dist_sub_addr_i : dsub_addr),
      .wdata_i(dist_data_i),
      .rdata_o(dsub_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Decode loop (one cycle): entry -> distance root -> bits of the token -> next index
  // ---------------------------------------------------------------------------------------
  // Beside the table read, for every bit count t that a literal or length entry can have:
  // the distance root read at window bit t, the token's bits and the next root index; for
  // every bit count of a root literal (1 to the root width) also the short-literal read. After
  // the read the entry's total selects one of them: the RAM output passes a 21:1 select, not
  // the window shift and the 64:1 and 256:1 reads. A first literal from the second level
  // (10 to 15 bits) is not paired.
  for (genvar t = 0; t < Totals; t++) begin : gen_total
    if (t <= LitTotalMax) begin : gen_used
      logic [DistRootBits-1:0] idx;
      logic [             4:0] root_total;
      logic                    root_is_dist;
      logic [             3:0] short_bits;
      logic [        WinW-1:0] after;
      always_comb begin
        idx          = win_i[t+:DistRootBits];
        root_total   = dist_root_q[idx].total;
        root_is_dist = (dist_root_q[idx].kind == KindDist);
        // A short literal pairs only before the input's end (as in the loop below)
        short_bits   = '0;
        if (t >= 1 && t <= LitRootBits && !in_end_i) begin
          short_bits = lit_short_q[win_i[t+:ShortBits]].bits;
        end
        after       = win_i >> t;
        len_tok[t]  = 6'(t) + 6'(root_total);
        len_nxt[t]  = LitRootBits'(after >> root_total);
        len_dist[t] = root_is_dist;
        lit_tok[t]  = 6'(t) + 6'(short_bits);
        lit_nxt[t]  = LitRootBits'(after >> short_bits);
      end
    end else begin : gen_none
      assign len_tok[t]  = '0;
      assign len_nxt[t]  = '0;
      assign len_dist[t] = 1'b0;
      assign lit_tok[t]  = '0;
      assign lit_nxt[t]  = '0;
    end
  end

  // The length's distance entry: the root entry precomputed at its total, or the second-level
  // entry read for it (one add and shift from the held entries)
  assign dsub_ent = amp_inf_entry_t'(dsub_rdata);

  always_comb begin
    sub_tok = 6'(ent.total) + 6'(dsub_ent.total);
    if (dsub_vld_q) begin
      sel_len_tok  = sub_tok;
      sel_len_nxt  = LitRootBits'(win_i >> sub_tok);
      sel_len_dist = (dsub_ent.kind == KindDist);
    end else begin
      sel_len_tok  = len_tok[ent.total];
      sel_len_nxt  = len_nxt[ent.total];
      sel_len_dist = len_dist[ent.total];
    end
  end

  always_comb begin
    ent       = amp_inf_entry_t'(ram_rdata);
    // The window after the litlen symbol (and its extra bits) is shifted once and then again
    // by the distance bits: no adder between the RAM output and the next RAM address.
    win_t1    = (DistRootBits + 9)'(win_i >> ent.total);
    dist_idx  = win_t1[DistRootBits-1:0];
    short_idx = win_t1[ShortBits-1:0];
    droot     = dist_root_q[dist_idx];
    lshort    = lit_short_q[short_idx];
    dent      = dsub_vld_q ? dsub_ent : droot;
    // An entry of the root (total at most the root width): only such literals are paired
    root_lit  = (ent.total <= 5'(LitRootBits));
    // A root literal followed by a short literal code is taken as a pair (not at input end,
    // where the pair's bits are not checked against the bits left). The pair goes only into
    // T1: the input-end check below is for a length and its distance alone.
    pair      = (ent.kind == KindLit) && root_lit && (lshort.bits != '0) && !in_end_i;
    tok_bits  = 6'(ent.total) + 6'(dent.total);
  end

  // Bits available: enough for the longest token and the prefetched index, or input ended.
  // At input end a symbol is accepted only if it fits in the bits left.
  always_comb begin
    avail_ok = (avail_i >= AvailW'(LoopMinAvail)) || in_end_i;
    fit_lit = (AvailW'(ent.total) <= avail_i);
    fit_dcode = (AvailW'(6'(ent.total) + 6'(dent.code_len)) <= avail_i);
    fit_all = (AvailW'(tok_bits) <= avail_i);
    go = run_q && ent_vld_q && avail_ok && cmd_room_i && !err_q;
  end

  // Advance: a literal, or a length with a distance root entry, moves the pointer by the
  // token's bits; an end of block by its code. This path does not wait for the input-end
  // checks: a token that does not fit in the bits left becomes an ErrInputEnd token and the
  // job ends, so the pointer's value after it is never used. The bits are the precomputed
  // ones selected by the entry's total (for a length equal to tok_bits).
  always_comb begin
    consume = go && ((ent.kind == KindLit) || (ent.kind == KindLen && sel_len_dist));
    if (consume) begin
      adv_o = (ent.kind == KindLen) ? 8'(sel_len_tok) : 8'(lit_tok[ent.total]);
    end else if (go && ent.kind == KindEob) begin
      adv_o = 8'(ent.code_len);
    end else begin
      adv_o = 8'd0;
    end
  end

  // Token of the entry on the RAM output (into T1, off the advance path)
  always_comb begin
    // A length whose distance code is longer than the root reads the second level first
    dsub_start = go && (ent.kind == KindLen) && fit_lit && !dsub_vld_q && (droot.kind == KindSub);
    tok_emit   = go && (ent.kind != KindSub) && !dsub_start;
    lookup_sub = go && (ent.kind == KindSub);
    tok_kind   = TokErr;
    tok_err    = amp_pkg::ErrNone;
    if (!fit_lit) begin
      tok_err = amp_pkg::ErrInputEnd;
    end else begin
      unique case (ent.kind)
        KindLit: tok_kind = TokLit;
        KindLen: begin
          if (!fit_dcode || (dent.kind == KindDist && !fit_all)) begin
            tok_err = amp_pkg::ErrInputEnd;
          end else if (dent.kind == KindDist) begin
            tok_kind = TokCopy;
          end else begin
            tok_err = amp_pkg::ErrDistCode;
          end
        end
        KindEob: tok_kind = TokEob;
        default: tok_err = amp_pkg::ErrLitLenCode;
      endcase
    end
    // The loop stops at an end of block or an error token
    tok_stop = tok_emit && (tok_kind == TokEob || tok_kind == TokErr);
  end

  // Second-level index: the bits after the root, as many as the table's width (the SUB entry's
  // extra field). The table is aligned to its size, so the index is ORed into its offset (no
  // adder): from the RAM output a mask and an OR, shorter than the prefetch's 21:1 select.
  always_comb begin
    sub_mask = ~(6'h3f << ent.extra);
    sub_idx  = win_i[LitRootBits+:6] & sub_mask;
  end

  // RAM address: the prefetch for the next symbol, the second-level entry of a SUB entry on
  // the RAM output (read in the same cycle; the pointer has not moved), a root lookup at the
  // pointer (block start), or a table write
  always_comb begin
    lookup_next = consume;
    lookup_root = run_q && !ent_vld_q && avail_ok && !err_q;
    ram_req     = lookup_next || lookup_root || lookup_sub;
    if (lookup_sub) begin
      ram_addr = ent.value[LitAddrW-1:0] | LitAddrW'(sub_idx);
    end else if (lookup_next) begin
      ram_addr = LitAddrW'((ent.kind == KindLen) ? sel_len_nxt : lit_nxt[ent.total]);
    end else begin
      ram_addr = LitAddrW'(win_i[LitRootBits-1:0]);
    end
  end

  always_comb begin
    run_d     = run_q;
    ent_vld_d = ent_vld_q;
    if (stop_i) begin
      run_d     = 1'b0;
      ent_vld_d = 1'b0;
    end else if (start_i) begin
      run_d     = 1'b1;
      ent_vld_d = 1'b0;
    end else if (tok_stop) begin
      run_d     = 1'b0;
      ent_vld_d = 1'b0;
    end else if (lookup_root) begin
      ent_vld_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      ent_vld_q <= 1'b0;
    end else begin
      run_q     <= run_d && !err_q;
      ent_vld_q <= ent_vld_d;
    end
  end

  // Distance second level: the read is issued in the cycle the root entry is seen, its entry
  // replaces the root entry in the next cycle (the RAM holds it until the loop takes it; the
  // pointer and the litlen entry have not moved)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i || start_i) begin
      dsub_vld_q <= 1'b0;
    end else if (dsub_start) begin
      dsub_vld_q <= 1'b1;
    end else if (go) begin
      dsub_vld_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // T1: extra-bit values, length and distance, distance-symbol offset
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i || start_i) begin
      t1_vld_q <= 1'b0;
    end else begin
      t1_vld_q <= tok_emit;
    end
  end

  // T1 data are captured every cycle (the emit decision comes late); only the valid bit takes
  // it
  always_ff @(posedge clk_i) begin
    t1_kind_q  <= tok_kind;
    t1_err_q   <= tok_err;
    t1_ent_q   <= ent;
    t1_dent_q  <= dent;
    t1_win_q   <= win_i;
    t1_abs_q   <= abs_i;
    t1_lbits_q <= ent.total;
    t1_pair_q  <= pair;
    t1_lit2_q  <= lshort.lit;
  end

  always_comb begin
    t1_ev     = 16'(t1_win_q >> t1_ent_q.code_len) & ~(16'hffff << t1_ent_q.extra);
    t1_dshift = 6'(t1_lbits_q) + 6'(t1_dent_q.code_len);
    t1_dv     = 16'(t1_win_q >> t1_dshift) & ~(16'hffff << t1_dent_q.extra);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i || start_i) begin
      t2_vld_q <= 1'b0;
    end else begin
      t2_vld_q <= t1_vld_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_vld_q) begin
      t2_kind_q <= t1_kind_q;
      t2_err_q  <= t1_err_q;
      t2_lit_q  <= t1_ent_q.value[7:0];
      t2_pair_q <= t1_pair_q;
      t2_lit2_q <= t1_lit2_q;
      t2_len_q  <= t1_ent_q.value[8:0] + t1_ev[8:0];
      t2_dist_q <= 17'(t1_dent_q.value) + 17'(t1_dv);
      t2_abs_q  <= t1_abs_q;
      t2_dabs_q <= t1_abs_q + 32'(t1_lbits_q);
    end
  end

  // ---------------------------------------------------------------------------------------
  // T2: checks against the output count, command push
  // ---------------------------------------------------------------------------------------
  // Room: {high, low} with the low part's borrow folded into the high part a cycle later. The
  // room is below a push (at most 258 bytes) only when its high part is 0.
  always_comb begin
    room_hi    = room_borrow_q ? room_hi_dec_q : room_hi_q;
    room_small = (room_hi == '0);
    room_zero  = room_small && (room_lo_q == '0);
  end

  always_comb begin
    push_len = (t2_kind_q == TokCopy) ? t2_len_q : t2_pair_q ? 9'd2 : 9'd1;
    t2_over = room_small && (room_lo_q < CntLoW'(push_len));
    t2_far = (t2_dist_q > hist_q);
    t2_fail = 1'b0;
    t2_fail_code = t2_err_q;
    t2_fail_off = t2_abs_q;
    if (t2_vld_q && !err_q) begin
      unique case (t2_kind_q)
        TokErr: begin
          t2_fail = 1'b1;
          if (t2_err_q == amp_pkg::ErrDistCode) t2_fail_off = t2_dabs_q;
          if (t2_err_q == amp_pkg::ErrUnsupported) t2_fail_off = '0;
        end
        TokCopy: begin
          if (t2_far) begin
            t2_fail      = 1'b1;
            t2_fail_code = amp_pkg::ErrDistTooFar;
            t2_fail_off  = t2_dabs_q;
          end else if (t2_over) begin
            t2_fail      = 1'b1;
            t2_fail_code = amp_pkg::ErrOutOverflow;
          end
        end
        TokLit: begin
          // A pair with room for one: the first literal is written, the second overflows
          if (t2_over) begin
            t2_fail      = 1'b1;
            t2_fail_code = amp_pkg::ErrOutOverflow;
            if (!room_zero) t2_fail_off = t2_dabs_q;
          end
        end
        default: ;
      endcase
    end
  end

  // Command: a decoded token, a stored chunk or the end marker
  always_comb begin
    cmd_o = '0;
    cmd_o.op = CmdLit;
    push = 1'b0;
    // stop_i drops the token in T2, so that the lane's end marker is never lost behind it
    // A copy that passes the capacity is cut to the room left (its bytes up to the capacity
    // are output, as zlib writes them before it reports the overflow)
    t2_push = t2_vld_q && !stop_i && !err_q &&
              ((t2_kind_q == TokLit && !room_zero) ||
               (t2_kind_q == TokCopy && !t2_far && !room_zero));
    if (t2_push) begin
      push = 1'b1;
      if (t2_kind_q == TokCopy) begin
        cmd_o.op          = CmdCopy;
        cmd_o.data[8:0]   = t2_over ? room_lo_q[8:0] : t2_len_q;
        cmd_o.data[31:16] = t2_dist_q[15:0];
      end else begin
        cmd_o.bytes      = (t2_pair_q && !t2_over) ? CopyCntW'(2) : CopyCntW'(1);
        cmd_o.data[7:0]  = t2_lit_q;
        cmd_o.data[15:8] = t2_lit2_q;
      end
    end else if (chunk_valid_i) begin
      push        = 1'b1;
      cmd_o.op    = chunk_op_i;
      cmd_o.mode  = chunk_mode_i;
      cmd_o.bytes = chunk_bytes_i;
      cmd_o.data  = chunk_data_i;
    end else if (end_i) begin
      push     = 1'b1;
      cmd_o.op = CmdEnd;
    end
    cmd_valid_o = push;
  end

  // Output count: produced, room left (OUT commands), history bytes (OUT and HIST commands,
  // saturating at the history size)
  always_comb begin
    push_n = (cmd_o.op == CmdCopy) ? cmd_o.data[8:0] : 9'(cmd_o.bytes);
    if (cmd_o.op == CmdEnd) push_n = 9'd0;
    hist_sum = hist_q + 17'(push_n);
    if (hist_sum > HistMax) hist_sum = HistMax;
    push_out  = push && (cmd_o.mode == ModeOut);
    push_hist = push && (cmd_o.mode != ModeRaw);
  end

  // Produced: the low part takes the push, its carry goes into the high part a cycle later
  // (produced_o uses the incremented high part kept ready in a register)
  assign prod_hi = prod_carry_q ? prod_hi_inc_q : prod_hi_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || job_start_i) begin
      prod_lo_q     <= '0;
      prod_carry_q  <= 1'b0;
      prod_hi_q     <= '0;
      prod_hi_inc_q <= CntHiW'(1);
    end else begin
      if (push_out) begin
        {prod_carry_q, prod_lo_q} <= {1'b0, prod_lo_q} + (CntLoW + 1)'(push_n);
      end else begin
        prod_carry_q <= 1'b0;
      end
      prod_hi_q     <= prod_hi;
      prod_hi_inc_q <= prod_hi + CntHiW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || job_start_i) begin
      hist_q <= '0;
    end else if (push_hist) begin
      hist_q <= hist_sum;
    end
  end

  // Room left: the low part takes the push (a copy is cut to the room, so it never passes 0),
  // its borrow goes into the high part a cycle later (decremented value kept ready)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      room_lo_q     <= '0;
      room_borrow_q <= 1'b0;
      room_hi_q     <= '0;
      room_hi_dec_q <= '1;
    end else if (job_start_i) begin
      room_lo_q     <= dst_cap_i[CntLoW-1:0];
      room_borrow_q <= 1'b0;
      room_hi_q     <= dst_cap_i[31:CntLoW];
      room_hi_dec_q <= dst_cap_i[31:CntLoW] - CntHiW'(1);
    end else begin
      if (push_out) begin
        {room_borrow_q, room_lo_q} <= {1'b0, room_lo_q} - (CntLoW + 1)'(push_n);
      end else begin
        room_borrow_q <= 1'b0;
      end
      room_hi_q     <= room_hi;
      room_hi_dec_q <= room_hi - CntHiW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || job_start_i) begin
      err_q <= 1'b0;
    end else if (t2_fail) begin
      err_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_fail) begin
      err_code_q <= t2_fail_code;
      err_off_q  <= t2_fail_off;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i || job_start_i) begin
      eob_q <= 1'b0;
    end else if (t2_vld_q && t2_kind_q == TokEob && !err_q) begin
      eob_q <= 1'b1;
    end
  end

  // Debug events. A token counts when T2 passes it without an error: a literal (two for a
  // pair), a length (its distance symbol is not a literal/length symbol), an end of block.
  always_comb begin
    logic t2_ok;
    t2_ok = t2_vld_q && !stop_i && !err_q && !t2_fail;
    evt_symbols_o = 2'd0;
    if (t2_ok && t2_kind_q == TokLit) evt_symbols_o = t2_pair_q ? 2'd2 : 2'd1;
    if (t2_ok && (t2_kind_q == TokCopy || t2_kind_q == TokEob)) evt_symbols_o = 2'd1;
    evt_eob_o   = t2_ok && (t2_kind_q == TokEob);
    evt_stall_o = run_q && ent_vld_q && avail_ok && !err_q && !cmd_room_i;
  end

  // Fields the token stages do not use (kind, total of the saved entries; value bits above
  // the length width)
  logic unused_t1;
  assign unused_t1 = ^{t1_ent_q.kind, t1_ent_q.total, t1_dent_q.kind, t1_dent_q.total, t1_ev[15:9]};

  assign busy_o = run_q || t1_vld_q || t2_vld_q;
  assign eob_o = eob_q;
  assign produced_o = {prod_hi, prod_lo_q};
  assign room_o = {room_hi, room_lo_q};
  assign hist_o = hist_q;
  assign err_valid_o = err_q;
  assign err_code_o = err_code_q;
  assign err_off_o = err_off_q;

endmodule
