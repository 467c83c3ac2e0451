// amp_enc_code: code and extra-bit look-up for one group of Slots slots (Deflate spec.,
//   sections 3.2.5 to 3.2.7).
// Function: each enabled slot becomes one bit field in transmission order (least significant
//   bit first) with its length: a token with fixed codes (literal 8 or 9 bits, match at most
//   31 bits) or with the dynamic codes of table set in_set_i (match at most 15 + 5 + 15 + 13
//   = 48 bits), a stored byte (8 bits) or a raw field of up to 32 bits. Disabled slots have
//   length 0 and field 0. Fixed codes are bit-reversed here; dynamic table entries are
//   bit-reversed by the builder.
// Pipeline: stage 1 finds the symbol numbers and extra bits (leading-one positions) and reads
//   the literal RAM copies (address from the group register); stage 2 reads the flop tables
//   and decodes the entries; stage 3 joins the parts of each slot (shifts of at most 35 bits).
// Table release: rel_o is raised when a group marked in_rel_i (a dynamic block's end-of-block
//   code) leaves stage 1 for stage 2, the last cycle in which its block's tables are read.
// Literal RAM sharing: lit_row_used_o is high while the RAM copies' held output belongs to the
//   group in stage 1 (a dynamic group), so that another reader of a copy (the code-table
//   window) reads only while neither it nor lit_rd_en_o is high.
// Latency: 3 cycles of adv_i. Handshakes: none; all stages load when adv_i is high.
module amp_enc_code #(
    parameter int unsigned Slots = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                                    clk_i,
    input  logic                                                                    rst_ni,
    // Pipeline enable
    input  logic                                                                    adv_i,
    // Group from the sequencer
    input  logic                                                                    in_valid_i,
    input  amp_enc_pkg::amp_grp_kind_e                                              in_kind_i,
    input  amp_pkg::amp_tok_t          [Slots-1:0]                                  in_tok_i,
    input  logic                       [Slots-1:0]                                  in_slot_en_i,
    input  logic                       [Slots-1:0][                     31:0]       in_raw_val_i,
    input  logic                       [Slots-1:0][amp_enc_pkg::SlotLenW-1:0]       in_raw_len_i,
    input  logic                                                                    in_set_i,
    input  logic                                                                    in_rel_i,
    input  logic                                                                    in_align_i,
    input  logic                                                                    in_flush_i,
    // Literal table copies (read data 1 cycle after the enable) and flop tables
    output logic                                                                    lit_rd_en_o,
    output logic                       [Slots-1:0][                      6:0]       lit_rd_addr_o,
    output logic                                                                    lit_row_used_o,
    input  logic                       [Slots-1:0][                     63:0]       lit_rd_row_i,
    input  logic                       [      1:0][  amp_enc_pkg::HiSyms-1:0][15:0] hi_tab_i,
    input  logic                       [      1:0][  amp_enc_pkg::HiSyms-1:0][15:0] dist_tab_i,
    // Table release
    output logic                                                                    rel_o,
    output logic                                                                    rel_set_o,
    // Bit fields, one per slot
    output logic                                                                    out_valid_o,
    output logic                       [Slots-1:0][   amp_enc_pkg::SlotW-1:0]       out_field_o,
    output logic                       [Slots-1:0][amp_enc_pkg::SlotLenW-1:0]       out_len_o,
    output logic                                                                    out_align_o,
    output logic                                                                    out_flush_o
);

  import amp_enc_pkg::*;

  // Where the first part of a slot comes from after stage 1.
  typedef enum logic [1:0] {
    SrcVal = 2'd0,  // a_val and a_len as given
    SrcLit = 2'd1,  // literal RAM entry a_idx[1:0] of the row read
    SrcHi  = 2'd2   // flop table of bins 256..285, entry a_idx
  } amp_src_e;

  // Parts of one slot: a (literal or length code, stored byte or raw field), b (length extra
  // bits), c (distance code), d (distance extra bits).
  typedef struct packed {
    amp_src_e            a_src;
    logic [HiIdxW-1:0]   a_idx;
    logic                c_tab;  // distance code from the distance table, entry c_idx
    logic [HiIdxW-1:0]   c_idx;
    logic [31:0]         a_val;
    logic [SlotLenW-1:0] a_len;
    logic [4:0]          b_val;
    logic [2:0]          b_len;
    logic [14:0]         c_val;
    logic [3:0]          c_len;
    logic [12:0]         d_val;
    logic [3:0]          d_len;
  } amp_parts_t;

  // Symbols of a match (Deflate spec., section 3.2.5): length code index (symbol - 257) and
  // its extra bits, distance code and its extra bits.
  typedef struct packed {
    logic [4:0]  lidx;
    logic [2:0]  le;
    logic [4:0]  lext;
    logic [4:0]  dcode;
    logic [3:0]  de;
    logic [12:0] dext;
  } amp_match_syms_t;

  function automatic logic [8:0] rev9(input logic [8:0] x);
    logic [8:0] r;
    for (int unsigned i = 0; i < 9; i++) r[i] = x[8-i];
    return r;
  endfunction

  function automatic logic [7:0] rev8(input logic [7:0] x);
    logic [7:0] r;
    for (int unsigned i = 0; i < 8; i++) r[i] = x[7-i];
    return r;
  endfunction

  function automatic logic [6:0] rev7(input logic [6:0] x);
    logic [6:0] r;
    for (int unsigned i = 0; i < 7; i++) r[i] = x[6-i];
    return r;
  endfunction

  function automatic logic [4:0] rev5(input logic [4:0] x);
    logic [4:0] r;
    for (int unsigned i = 0; i < 5; i++) r[i] = x[4-i];
    return r;
  endfunction

  // Low len bits set (len 0 .. 32).
  function automatic logic [31:0] raw_mask(input logic [SlotLenW-1:0] len);
    return 32'((33'(1) << len) - 33'(1));
  endfunction

  // u = length - 3 and distance - 1; extra-bit counts from the leading-one positions.
  function automatic amp_match_syms_t match_syms(input logic [8:0] len,
                                                 input logic [15:0] distance);
    amp_match_syms_t m;
    logic [7:0] lu;
    logic [14:0] du;
    int unsigned lm;
    int unsigned dm;
    lu = 8'(len - 9'd3);
    du = 15'(distance - 16'd1);
    lm = 0;
    for (int unsigned i = 0; i < 8; i++) if (lu[i]) lm = i;
    dm = 0;
    for (int unsigned i = 0; i < 15; i++) if (du[i]) dm = i;
    if (len == 9'(amp_pkg::MatchLenMax)) begin
      m.lidx = 5'd28;
      m.le   = 3'd0;
    end else if (lu < 8'd8) begin
      m.lidx = 5'(lu);
      m.le   = 3'd0;
    end else begin
      m.le   = 3'(lm - 2);
      m.lidx = 5'(4 * (lm - 2) + 4) + 5'({lu[lm-1], lu[lm-2]});
    end
    m.lext = 5'(lu & ((8'h1 << m.le) - 8'h1));
    if (du < 15'd4) begin
      m.dcode = 5'(du);
      m.de    = 4'd0;
    end else begin
      m.de    = 4'(dm - 1);
      m.dcode = 5'(2 * (dm - 1) + 2) + 5'(du[dm-1]);
    end
    m.dext = 13'(du & ((15'h1 << m.de) - 15'h1));
    return m;
  endfunction

  // Fixed literal: codes 0x30 + v (8 bits, v < 144) or 0x100 + v (9 bits, v >= 144).
  function automatic amp_parts_t fixed_lit(input logic [7:0] v);
    amp_parts_t p;
    p = '0;
    if (v < 8'd144) begin
      p.a_val = 32'(rev8(8'h30 + v));
      p.a_len = SlotLenW'(8);
    end else begin
      p.a_val = 32'(rev9({1'b1, v}));
      p.a_len = SlotLenW'(9);
    end
    return p;
  endfunction

  // Fixed match: length codes 257..279 are 7 bits, 280..285 8 bits; distance codes 5 bits.
  function automatic amp_parts_t fixed_match(input amp_match_syms_t m);
    amp_parts_t p;
    p = '0;
    if (m.lidx < 5'd23) begin
      p.a_val = 32'(rev7(7'(m.lidx) + 7'd1));
      p.a_len = SlotLenW'(7);
    end else begin
      p.a_val = 32'(rev8(8'(m.lidx) + 8'hA9));
      p.a_len = SlotLenW'(8);
    end
    p.b_val = m.lext;
    p.b_len = m.le;
    p.c_val = 15'(rev5(m.dcode));
    p.c_len = 4'd5;
    p.d_val = m.dext;
    p.d_len = m.de;
    return p;
  endfunction

  // Dynamic token: the codes come from the tables in stage 2.
  function automatic amp_parts_t dyn_tok(input amp_pkg::amp_tok_t t);
    amp_parts_t p;
    amp_match_syms_t m;
    p = '0;
    m = match_syms(t.len_lit, t.distance);
    if (t.is_match) begin
      p.a_src = SrcHi;
      p.a_idx = HiIdxW'(m.lidx) + 1'b1;
      p.b_val = m.lext;
      p.b_len = m.le;
      p.c_tab = 1'b1;
      p.c_idx = m.dcode;
      p.d_val = m.dext;
      p.d_len = m.de;
    end else if (t.len_lit[8]) begin
      // Symbol 256: the end-of-block code, entry 0 of the flop table.
      p.a_src = SrcHi;
      p.a_idx = '0;
    end else begin
      p.a_src = SrcLit;
      p.a_idx = HiIdxW'(t.len_lit[1:0]);
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------------------------
  amp_parts_t [Slots-1:0] st1_parts_q;
  amp_parts_t [Slots-1:0] st1_parts_d;
  logic                   st1_valid_q;
  logic                   st1_dyn_q;
  logic                   st1_set_q;
  logic                   st1_rel_q;
  logic                   st1_align_q;
  logic                   st1_flush_q;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      st1_parts_d[s] = '0;
      if (in_slot_en_i[s]) begin
        unique case (in_kind_i)
          // Raw fields are masked to their length: the bytes of a re-read beat past its
          // byte count are not defined, and the packer needs every bit above a length zero.
          GrpRaw: begin
            st1_parts_d[s].a_val = in_raw_val_i[s] & raw_mask(in_raw_len_i[s]);
            st1_parts_d[s].a_len = in_raw_len_i[s];
          end
          GrpStored: begin
            st1_parts_d[s].a_val = 32'(in_tok_i[s].len_lit[7:0]);
            st1_parts_d[s].a_len = SlotLenW'(8);
          end
          GrpFixed: begin
            if (in_tok_i[s].is_match) begin
              st1_parts_d[s] = fixed_match(match_syms(in_tok_i[s].len_lit, in_tok_i[s].distance));
            end else begin
              st1_parts_d[s] = fixed_lit(in_tok_i[s].len_lit[7:0]);
            end
          end
          GrpDyn:  st1_parts_d[s] = dyn_tok(in_tok_i[s]);
          default: st1_parts_d[s] = '0;
        endcase
      end
    end
  end

  // Literal RAM read: only dynamic groups need it; the RAM output holds while the pipeline
  // stands, so stage 2 sees the row of the group in stage 1.
  always_comb begin
    lit_rd_en_o = adv_i && in_valid_i && (in_kind_i == GrpDyn);
    for (int unsigned s = 0; s < Slots; s++) begin
      lit_rd_addr_o[s] = {in_set_i, in_tok_i[s].len_lit[7:2]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st1_valid_q <= 1'b0;
      st1_dyn_q   <= 1'b0;
    end else if (adv_i) begin
      st1_valid_q <= in_valid_i;
      st1_dyn_q   <= in_valid_i && (in_kind_i == GrpDyn);
    end
  end

  assign lit_row_used_o = st1_dyn_q;

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      st1_parts_q <= st1_parts_d;
      st1_set_q   <= in_set_i;
      st1_rel_q   <= in_rel_i;
      st1_align_q <= in_align_i;
      st1_flush_q <= in_flush_i;
    end
  end

  assign rel_o     = adv_i && st1_valid_q && st1_rel_q;
  assign rel_set_o = st1_set_q;

  // ---------------------------------------------------------------------------------------------
  // Stage 2: table entries
  // ---------------------------------------------------------------------------------------------
  amp_parts_t [Slots-1:0] st2_parts_q;
  amp_parts_t [Slots-1:0] st2_parts_d;
  logic                   st2_valid_q;
  logic                   st2_align_q;
  logic                   st2_flush_q;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      logic [  EntryW-1:0] a_entry;
      logic [  EntryW-1:0] c_entry;
      logic [CodeLenW-1:0] a_clen;
      logic [CodeLenW-1:0] c_clen;
      st2_parts_d[s] = st1_parts_q[s];
      a_entry = hi_tab_i[st1_set_q][st1_parts_q[s].a_idx];
      if (st1_parts_q[s].a_src == SrcLit) begin
        a_entry = lit_rd_row_i[s][st1_parts_q[s].a_idx[1:0]*EntryW+:EntryW];
      end
      c_entry = dist_tab_i[st1_set_q][st1_parts_q[s].c_idx];
      a_clen  = entry_len(a_entry);
      c_clen  = entry_len(c_entry);
      if (st1_parts_q[s].a_src != SrcVal) begin
        st2_parts_d[s].a_val = 32'(entry_code(a_entry, a_clen));
        st2_parts_d[s].a_len = SlotLenW'(a_clen);
      end
      if (st1_parts_q[s].c_tab) begin
        st2_parts_d[s].c_val = entry_code(c_entry, c_clen);
        st2_parts_d[s].c_len = c_clen;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st2_valid_q <= 1'b0;
    end else if (adv_i) begin
      st2_valid_q <= st1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      st2_parts_q <= st2_parts_d;
      st2_align_q <= st1_align_q;
      st2_flush_q <= st1_flush_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: field = a | b << len(a) | c << len(a,b) | d << len(a,b,c)
  // ---------------------------------------------------------------------------------------------
  logic [Slots-1:0][   SlotW-1:0] st3_field_d;
  logic [Slots-1:0][SlotLenW-1:0] st3_len_d;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      logic [SlotLenW-1:0] off_b;
      logic [SlotLenW-1:0] off_c;
      logic [SlotLenW-1:0] off_d;
      off_b = st2_parts_q[s].a_len;
      off_c = off_b + SlotLenW'(st2_parts_q[s].b_len);
      off_d = off_c + SlotLenW'(st2_parts_q[s].c_len);
      st3_field_d[s] = SlotW'(st2_parts_q[s].a_val) |
          (SlotW'(st2_parts_q[s].b_val) << off_b) | (SlotW'(st2_parts_q[s].c_val) << off_c) |
          (SlotW'(st2_parts_q[s].d_val) << off_d);
      st3_len_d[s] = off_d + SlotLenW'(st2_parts_q[s].d_len);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (adv_i) begin
      out_valid_o <= st2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      out_field_o <= st3_field_d;
      out_len_o   <= st3_len_d;
      out_align_o <= st2_align_q;
      out_flush_o <= st2_flush_q;
    end
  end

endmodule
