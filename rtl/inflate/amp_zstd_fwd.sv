// amp_zstd_fwd: forward bit window on the block RAM (doc/units/zstd_decoder.rst, "Compressed
//   blocks").
// Function: view_o holds the 64 block bits from the read position (view_o[0] the bit at the
//   position, the format's little-endian bit order); the position is set by a byte seek and
//   advanced by adv_n_i bits. Holds the word of the position and the next one.
// Latency: seek_i to valid_o: two RAM reads (plus arbitration); an advance is seen in the view
//   of the next cycle (one field a cycle); an advance into the next word refills one word
//   (valid_o low until it arrives). The requests are registered (below): the cycles are those
//   of a window that applies them at once.
// Handshakes: seek_i (one cycle) sets the position. ram_req_o/ram_addr_o are held until
//   ram_gnt_i or the next seek; the word is on ram_rvalid_i/ram_rdata_i the cycle after the
//   grant. adv_i (adv_n_i <= 64 bits) is legal only while valid_o; a seek in its cycle wins.
module amp_zstd_fwd
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Position requests (registered at the port)
    input  logic                seek_i,
    input  logic [BlkByteW-1:0] seek_byte_i,
    input  logic                adv_i,
    input  logic [         6:0] adv_n_i,
    // Block RAM word requests
    output logic                ram_req_o,
    output logic [BlkWordW-1:0] ram_addr_o,
    input  logic                ram_gnt_i,
    input  logic                ram_rvalid_i,
    input  logic [BlkDataW-1:0] ram_rdata_i,
    // Window
    output logic                valid_o,
    output logic [        63:0] view_o,
    output logic [ BlkBitW-1:0] pos_o
);

  // A consumer's advance and seek depend on the view of the same cycle, so they are taken
  // into registers at the port with no logic of the window behind them: no path runs from
  // this window through a consumer and back into its position or words in one cycle. The
  // view is then formed from the position and the pending advance, both registers:
  //   cur = pos_q + adv_n_q (a 7-bit add, its carry selecting the word index or the index
  //   plus 1), view = {w1, w0} >> cur[6:0].
  // A pending advance that carries into the next word shifts the words at the clock edge; in
  // its cycle the view is not valid and the refill of the new upper word is requested, as a
  // window that moved at once would request it in that cycle. A pending seek (seek_q) is
  // applied in its cycle: the view is not valid, the seek's word is requested, and a word
  // that arrives then (granted for the old position) is dropped.
  logic                seek_q;
  logic [BlkByteW-1:0] seek_byte_q;
  logic [         6:0] adv_n_q;
  logic [         6:0] adv_n_d;
  logic [ BlkBitW-1:0] pos_q;
  logic [ BlkBitW-1:0] pos_d;
  logic [BlkDataW-1:0] w0_q;
  logic [BlkDataW-1:0] w1_q;
  logic                ok0_q;
  logic                ok1_q;
  logic                ok0_d;
  logic                ok1_d;
  logic                w0_en;
  logic                w1_en;
  logic                shift;
  // The outstanding read: its target word (0 or 1); the word comes the cycle after the grant
  logic                busy_q;
  logic                busy_d;
  logic                tgt_q;
  logic                gnt;
  logic                rvalid;
  logic [BlkWordW-1:0] w0_idx;
  logic [BlkWordW-1:0] seek_idx;

  // The position of the view: the pending advance added within the word (adv_n_q <= 64 <
  // 128), its carry into the word index selecting the index or the index plus 1 (formed from
  // the register)
  logic [         7:0] cur_low;
  logic                cur_carry;
  logic [ BlkBitW-1:0] cur_pos;
  logic [ BlkBitW-8:0] pos_word_next;

  assign pos_word_next = pos_q[BlkBitW-1:7] + (BlkBitW - 7)'(1);
  assign cur_low       = {1'b0, pos_q[6:0]} + {1'b0, adv_n_q};
  assign cur_carry     = cur_low[7];
  assign cur_pos       = {cur_carry ? pos_word_next : pos_q[BlkBitW-1:7], cur_low[6:0]};

  assign w0_idx        = BlkWordW'(pos_q >> 7);
  assign seek_idx      = BlkWordW'(seek_byte_q >> 4);
  assign gnt           = ram_req_o && ram_gnt_i;
  assign rvalid        = ram_rvalid_i && !seek_q;
  assign valid_o       = ok0_q && ok1_q && !cur_carry && !seek_q;
  assign view_o        = 64'({w1_q, w0_q} >> cur_low[6:0]);
  assign pos_o         = cur_pos;

  // One request at a time, from registers only (the walks' logic stays out of the block
  // RAM's arbiter): a pending seek's word; else the word of the position, then the next;
  // with a pending advance into the next word, the word after the next (the new upper word).
  // A seek may request while a word is outstanding: that word arrives in the seek's cycle
  // and is dropped.
  always_comb begin
    ram_req_o = seek_q || (!busy_q && (!ok0_q || !ok1_q || cur_carry));
    if (seek_q) begin
      ram_addr_o = seek_idx;
    end else if (!ok0_q) begin
      ram_addr_o = w0_idx;
    end else if (cur_carry) begin
      ram_addr_o = w0_idx + BlkWordW'(2);
    end else begin
      ram_addr_o = w0_idx + BlkWordW'(1);
    end
  end

  // The requests of this cycle, to be applied in the next; a seek pending with an advance
  // wins (its position, its word, the view not valid), so the seek does not gate the advance
  assign adv_n_d = adv_i ? adv_n_i : '0;

  // Words and position: the arriving word, the pending advance, the pending seek
  always_comb begin
    pos_d  = cur_pos;
    ok0_d  = ok0_q;
    ok1_d  = ok1_q;
    w0_en  = 1'b0;
    w1_en  = 1'b0;
    shift  = 1'b0;
    busy_d = busy_q;
    if (rvalid) begin
      busy_d = 1'b0;
      if (!tgt_q) begin
        ok0_d = 1'b1;
        w0_en = 1'b1;
      end else begin
        ok1_d = 1'b1;
        w1_en = 1'b1;
      end
    end
    if (cur_carry) begin
      shift = 1'b1;
      ok1_d = 1'b0;
    end
    if (seek_q) begin
      pos_d  = {seek_byte_q, 3'b000};
      ok0_d  = 1'b0;
      ok1_d  = 1'b0;
      busy_d = 1'b0;
    end
    if (gnt) busy_d = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seek_q  <= 1'b0;
      adv_n_q <= '0;
      ok0_q   <= 1'b0;
      ok1_q   <= 1'b0;
      busy_q  <= 1'b0;
      tgt_q   <= 1'b0;
    end else begin
      seek_q  <= seek_i;
      adv_n_q <= adv_n_d;
      ok0_q   <= ok0_d;
      ok1_q   <= ok1_d;
      busy_q  <= busy_d;
      if (gnt) tgt_q <= ok0_q && !seek_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seek_i) seek_byte_q <= seek_byte_i;
    pos_q <= pos_d;
    if (w0_en) begin
      w0_q <= ram_rdata_i;
    end else if (shift) begin
      w0_q <= w1_q;
    end
    if (w1_en) w1_q <= ram_rdata_i;
  end

endmodule
