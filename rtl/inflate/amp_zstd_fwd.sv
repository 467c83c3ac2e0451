// amp_zstd_fwd: forward bit window on the block RAM (doc/units/zstd_decoder.rst, "Compressed
//   blocks").
// Function: view_o holds the 64 block bits from the read position (view_o[0] the bit at the
//   position, the format's little-endian bit order); the position is set by a byte seek and
//   advanced by adv_n_i bits. Holds the word of the position and the next one.
// Latency: seek_i to valid_o: two RAM reads (plus arbitration); an advance into the next word
//   refills one word (valid_o low until it arrives).
// Handshakes: seek_i (one cycle) sets the position. ram_req_o/ram_addr_o are held until
//   ram_gnt_i; the word is on ram_rdata_i with ram_rvalid_i. adv_i (adv_n_i <= 64 bits) is
//   legal only while valid_o.
module amp_zstd_fwd
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Position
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
  // The outstanding read: its target word (0 or 1), granted this cycle, dropped after a seek
  logic                busy_q;
  logic                busy_d;
  logic                tgt_q;
  logic                drop_q;
  logic                rvalid;
  logic [BlkWordW-1:0] w0_idx;

  assign w0_idx  = BlkWordW'(pos_q >> 7);
  assign rvalid  = ram_rvalid_i && !drop_q;
  assign valid_o = ok0_q && ok1_q;
  assign view_o  = 64'({w1_q, w0_q} >> pos_q[6:0]);
  assign pos_o   = pos_q;

  // The advance: an add within the word (adv_n_i <= 64 < 128), its carry into the word
  // index selecting the index or the index plus 1 (formed from the register), so the advance
  // waits on an 8-bit add, not on the position's full width
  logic [        7:0] adv_low;
  logic               adv_carry;
  logic [BlkBitW-1:0] adv_pos;
  logic [BlkBitW-8:0] pos_word_next;

  assign pos_word_next = pos_q[BlkBitW-1:7] + (BlkBitW - 7)'(1);
  assign adv_low       = {1'b0, pos_q[6:0]} + {1'b0, adv_n_i};
  assign adv_carry     = adv_low[7];
  assign adv_pos       = {adv_carry ? pos_word_next : pos_q[BlkBitW-1:7], adv_low[6:0]};

  // One request at a time: the word of the position first, then the next. The request is
  // made from registers only (not held back by a seek in the same cycle, which would put the
  // walks' logic before the block RAM's arbiter); a word granted in the cycle of a seek is
  // for the old position and is dropped like one outstanding at the seek.
  always_comb begin
    ram_req_o  = !busy_q && (!ok0_q || !ok1_q);
    ram_addr_o = ok0_q ? w0_idx + BlkWordW'(1) : w0_idx;
  end

  always_comb begin
    pos_d  = pos_q;
    ok0_d  = ok0_q;
    ok1_d  = ok1_q;
    w0_en  = 1'b0;
    w1_en  = 1'b0;
    shift  = 1'b0;
    busy_d = busy_q;
    if (ram_req_o && ram_gnt_i) busy_d = 1'b1;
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
    if (adv_i) begin
      pos_d = adv_pos;
      if (adv_carry) begin
        shift = 1'b1;
        ok1_d = 1'b0;
      end
    end
    if (seek_i) begin
      pos_d  = {seek_byte_i, 3'b000};
      ok0_d  = 1'b0;
      ok1_d  = 1'b0;
      busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ok0_q  <= 1'b0;
      ok1_q  <= 1'b0;
      busy_q <= 1'b0;
      drop_q <= 1'b0;
      tgt_q  <= 1'b0;
    end else begin
      ok0_q  <= ok0_d;
      ok1_q  <= ok1_d;
      busy_q <= busy_d;
      drop_q <= seek_i && (busy_q || (ram_req_o && ram_gnt_i));
      if (ram_req_o && ram_gnt_i) tgt_q <= ok0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pos_q <= pos_d;
    if (w0_en) begin
      w0_q <= ram_rdata_i;
    end else if (shift) begin
      w0_q <= w1_q;
    end
    if (w1_en) w1_q <= ram_rdata_i;
  end

endmodule
