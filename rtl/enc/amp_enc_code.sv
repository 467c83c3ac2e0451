// amp_enc_code: code and extra-bit look-up for one group of W slots (Deflate spec., sections 3.2.5
//   and 3.2.6, fixed Huffman codes).
// Function: each enabled slot becomes one bit field in transmission order (least significant
//   bit first) with its length: a fixed-coded literal (8 or 9 bits) or match (length code,
//   length extra bits, distance code, distance extra bits: at most 31 bits), a stored byte
//   (8 bits) or a raw field of up to 32 bits given by the sequencer. Disabled slots have
//   length 0 and field 0. Huffman codes are bit-reversed, since they are sent most significant
//   bit first.
// Pipeline: stage 1 finds the code numbers and extra-bit counts (leading-one positions);
//   stage 2 joins the parts of each slot with shifts of at most 13 + 8 + 5 bits.
// Latency: 2 cycles of adv_i. Handshakes: none; both stages load when adv_i is high.
module amp_enc_code #(
    parameter int unsigned Slots = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    // Pipeline enable
    input  logic                                                              adv_i,
    // Group from the sequencer
    input  logic                                                              in_valid_i,
    input  amp_enc_pkg::amp_grp_kind_e                                        in_kind_i,
    input  amp_pkg::amp_tok_t          [Slots-1:0]                            in_tok_i,
    input  logic                       [Slots-1:0]                            in_slot_en_i,
    input  logic                       [Slots-1:0][                     31:0] in_raw_val_i,
    input  logic                       [Slots-1:0][amp_enc_pkg::SlotLenW-1:0] in_raw_len_i,
    input  logic                                                              in_align_i,
    input  logic                                                              in_flush_i,
    // Bit fields, one per slot
    output logic                                                              out_valid_o,
    output logic                       [Slots-1:0][                     31:0] out_field_o,
    output logic                       [Slots-1:0][amp_enc_pkg::SlotLenW-1:0] out_len_o,
    output logic                                                              out_align_o,
    output logic                                                              out_flush_o
);

  import amp_enc_pkg::*;

  // Parts of one slot after stage 1: a (literal or length Huffman code, stored byte or raw
  // field), b (length extra bits), c (distance code), d (distance extra bits).
  typedef struct packed {
    logic [31:0] a_val;
    logic [amp_enc_pkg::SlotLenW-1:0] a_len;
    logic [4:0] b_val;
    logic [2:0] b_len;
    logic [4:0] c_val;
    logic [2:0] c_len;
    logic [12:0] d_val;
    logic [3:0] d_len;
  } amp_parts_t;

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

  // Literal: codes 0x30 + v (8 bits, v < 144) or 0x100 + v (9 bits, v >= 144).
  function automatic amp_parts_t lit_parts(input logic [7:0] v);
    amp_parts_t p;
    p = '0;
    if (v < 8'd144) begin
      p.a_val = 32'(rev8(8'h30 + v));
      p.a_len = 6'd8;
    end else begin
      p.a_val = 32'(rev9({1'b1, v}));
      p.a_len = 6'd9;
    end
    return p;
  endfunction

  // Match: u = length - 3 and distance - 1; extra-bit counts from the leading-one positions.
  function automatic amp_parts_t match_parts(input logic [8:0] len, input logic [15:0] distance);
    amp_parts_t p;
    logic [7:0] lu;
    logic [14:0] du;
    logic [4:0] lidx;
    logic [2:0] le;
    logic [4:0] dcode;
    logic [3:0] de;
    int unsigned lm;
    int unsigned dm;
    p  = '0;
    lu = 8'(len - 9'd3);
    du = 15'(distance - 16'd1);
    lm = 0;
    for (int unsigned i = 0; i < 8; i++) if (lu[i]) lm = i;
    dm = 0;
    for (int unsigned i = 0; i < 15; i++) if (du[i]) dm = i;
    // Length code index (symbol - 257) and extra bits.
    if (len == 9'(amp_pkg::MatchLenMax)) begin
      lidx = 5'd28;
      le   = 3'd0;
    end else if (lu < 8'd8) begin
      lidx = 5'(lu);
      le   = 3'd0;
    end else begin
      le   = 3'(lm - 2);
      lidx = 5'(4 * (lm - 2) + 4) + 5'({lu[lm-1], lu[lm-2]});
    end
    if (lidx < 5'd23) begin
      p.a_val = 32'(rev7(7'(lidx) + 7'd1));
      p.a_len = 6'd7;
    end else begin
      p.a_val = 32'(rev8(8'(lidx) + 8'hA9));
      p.a_len = 6'd8;
    end
    p.b_val = 5'(lu & ((8'h1 << le) - 8'h1));
    p.b_len = le;
    // Distance code and extra bits.
    if (du < 15'd4) begin
      dcode = 5'(du);
      de    = 4'd0;
    end else begin
      de    = 4'(dm - 1);
      dcode = 5'(2 * (dm - 1) + 2) + 5'(du[dm-1]);
    end
    p.c_val = rev5(dcode);
    p.c_len = 3'd5;
    p.d_val = 13'(du & ((15'h1 << de) - 15'h1));
    p.d_len = de;
    return p;
  endfunction

  // Stage 1
  amp_parts_t [Slots-1:0] st1_parts_q;
  amp_parts_t [Slots-1:0] st1_parts_d;
  logic                   st1_valid_q;
  logic                   st1_align_q;
  logic                   st1_flush_q;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      st1_parts_d[s] = '0;
      if (in_slot_en_i[s]) begin
        unique case (in_kind_i)
          GrpRaw: begin
            st1_parts_d[s].a_val = in_raw_val_i[s];
            st1_parts_d[s].a_len = in_raw_len_i[s];
          end
          GrpStored: begin
            st1_parts_d[s].a_val = 32'(in_tok_i[s].len_lit[7:0]);
            st1_parts_d[s].a_len = 6'd8;
          end
          GrpFixed: begin
            if (in_tok_i[s].is_match) begin
              st1_parts_d[s] = match_parts(in_tok_i[s].len_lit, in_tok_i[s].distance);
            end else begin
              st1_parts_d[s] = lit_parts(in_tok_i[s].len_lit[7:0]);
            end
          end
          default: st1_parts_d[s] = '0;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st1_valid_q <= 1'b0;
    end else if (adv_i) begin
      st1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      st1_parts_q <= st1_parts_d;
      st1_align_q <= in_align_i;
      st1_flush_q <= in_flush_i;
    end
  end

  // Stage 2: field = a | b << len(a) | c << len(a,b) | d << len(a,b,c).
  logic [Slots-1:0][31:0] st2_field_d;
  logic [Slots-1:0][amp_enc_pkg::SlotLenW-1:0] st2_len_d;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      logic [amp_enc_pkg::SlotLenW-1:0] off_b;
      logic [amp_enc_pkg::SlotLenW-1:0] off_c;
      logic [amp_enc_pkg::SlotLenW-1:0] off_d;
      off_b = st1_parts_q[s].a_len;
      off_c = off_b + 6'(st1_parts_q[s].b_len);
      off_d = off_c + 6'(st1_parts_q[s].c_len);
      st2_field_d[s] = st1_parts_q[s].a_val | (32'(st1_parts_q[s].b_val) << off_b) |
          (32'(st1_parts_q[s].c_val) << off_c) | (32'(st1_parts_q[s].d_val) << off_d);
      st2_len_d[s] = off_d + 6'(st1_parts_q[s].d_len);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (adv_i) begin
      out_valid_o <= st1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      out_field_o <= st2_field_d;
      out_len_o   <= st2_len_d;
      out_align_o <= st1_align_q;
      out_flush_o <= st1_flush_q;
    end
  end

endmodule
