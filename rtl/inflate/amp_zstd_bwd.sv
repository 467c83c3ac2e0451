// amp_zstd_bwd: backward bit window on the block RAM (doc/units/zstd_decoder.rst, "Backward
//   bit window").
// Function: for the stream in block bytes [start_i, end_i): the padding bit of the last byte,
//   then win_o, the 64 bits just below the read position (win_o[63] the next bit; bits below
//   the stream read as 0) and left_o, the bits not yet read (signed; below 0 after reads past
//   the start). Holds two block words and fetches the next lower one when the read position
//   enters the lower word.
// Latency: load_i to ready_o: one cycle (the bounds registered) and two RAM reads (plus
//   arbitration); win_valid_o low for at most the refill of one word after 128 bits are
//   consumed.
// Handshakes: load_i (one cycle) restarts the window. ram_req_o/ram_addr_o are held until
//   ram_gnt_i; the word is on ram_rdata_i in the cycle of ram_rvalid_i. take_i consumes take_n_i
//   (<= 64) bits and is legal only while win_valid_o. nopad_o and ready_o hold until load_i.
module amp_zstd_bwd
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Stream bounds (bytes of the block)
    input  logic                       load_i,
    input  logic        [BlkByteW-1:0] start_i,
    input  logic        [BlkByteW-1:0] end_i,
    // Block RAM word requests
    output logic                       ram_req_o,
    output logic        [BlkWordW-1:0] ram_addr_o,
    input  logic                       ram_gnt_i,
    input  logic                       ram_rvalid_i,
    input  logic        [BlkDataW-1:0] ram_rdata_i,
    // Window
    output logic                       ready_o,
    output logic                       nopad_o,
    output logic                       win_valid_o,
    output logic        [        63:0] win_o,
    output logic signed [BwdLeftW-1:0] left_o,
    input  logic                       take_i,
    input  logic        [         6:0] take_n_i
);

  // Width of the read position's offset in the two buffered words (64 to 256)
  localparam int unsigned RelW = 9;

  typedef enum logic [1:0] {
    BwIdle,
    BwLoad,
    BwFetchHi,
    BwRun
  } bw_state_e;

  bw_state_e                  state_q;
  bw_state_e                  state_d;
  logic        [ BlkBitW-1:0] start_bit_q;
  logic        [BlkWordW-1:0] start_word_q;
  logic        [BlkByteW-1:0] end_q;
  logic        [BlkByteW-1:0] last_byte_q;
  // Read position (bit address of the first bit not to read, clamped at the start) and the
  // word index of the upper buffered word
  logic        [ BlkBitW-1:0] pos_q;
  logic        [ BlkBitW-1:0] pos_d;
  logic signed [BwdLeftW-1:0] left_q;
  logic signed [BwdLeftW-1:0] left_d;
  logic        [BlkWordW-1:0] wh_q;
  logic        [BlkWordW-1:0] wh_d;
  logic        [BlkDataW-1:0] hi_q;
  logic        [BlkDataW-1:0] hi_d;
  logic        [BlkDataW-1:0] lo_q;
  logic        [BlkDataW-1:0] lo_d;
  logic                       lo_ok_q;
  logic                       lo_ok_d;
  logic                       req_q;
  logic                       req_d;
  logic        [BlkWordW-1:0] req_addr_q;
  logic        [BlkWordW-1:0] req_addr_d;
  logic                       nopad_q;
  logic                       nopad_d;
  logic        [    RelW-1:0] rel;
  logic        [    RelW-1:0] rel_next;
  logic        [         7:0] last_byte;
  logic        [         2:0] pad_bit;
  logic        [       255:0] pair;
  logic        [        63:0] raw_win;
  logic        [        63:0] keep_mask;
  // A word granted in the cycle of a load belongs to the previous stream: dropped
  logic                       drop_q;
  logic                       rvalid;

  assign rvalid = ram_rvalid_i && !drop_q;

  // Offset of the read position inside the two buffered words: rel = pos - 128 * (wh - 1),
  // kept between 64 and 256 (the shift below keeps it there), so its low 9 bits are exact.
  // The window's shift (rel - 64) and its mask (the bits left, 0 to 64) are registered with
  // the position, so the window is one shift and one AND from registers.
  function automatic logic [RelW-1:0] rel_of(input logic [RelW-1:0] pos_low,
                                             input logic [1:0] wh_low);
    return pos_low + RelW'(128) - {wh_low, 7'b0};
  endfunction

  function automatic logic [6:0] keep_of(input logic signed [BwdLeftW-1:0] left);
    logic [6:0] k;
    if (left <= 0) k = 7'd0;
    else if (left >= $signed(BwdLeftW'(64))) k = 7'd64;
    else k = 7'(left);
    return k;
  endfunction

  logic [RelW-1:0] low_q;
  logic [     6:0] keep_q;

  logic [RelW-1:0] rel_d;
  logic [RelW-1:0] rel_start;
  logic            take_to_start;

  assign rel = rel_of(pos_q[RelW-1:0], wh_q[1:0]);

  // A take reaches the stream's start when it is at least the bits above the start, which
  // are max(left, 0) (the position stops at the start while left goes on falling): compared
  // on the low 7 bits of left, beside the offset's subtraction, so the refill decision does
  // not wait for the position's full-width compare
  assign rel_start = rel_of(start_bit_q[RelW-1:0], wh_q[1:0]);

  always_comb begin
    logic left_small;
    left_small    = left_q[BwdLeftW-1:7] == '0;
    take_to_start = left_q[BwdLeftW-1] || (left_small && left_q[6:0] <= take_n_i);
  end

  // The padding bit: the highest set bit of the stream's last byte
  always_comb begin
    last_byte = ram_rdata_i[{last_byte_q[3:0], 3'b000}+:8];
    pad_bit   = 3'd0;
    for (int b = 1; b < 8; b++) begin
      if (last_byte[b]) pad_bit = 3'(b);
    end
  end

  // The window: bits [rel - 64, rel) of {hi, lo}, the bits below the stream's start cleared
  always_comb begin
    pair      = {hi_q, lo_q};
    raw_win   = 64'(pair >> low_q);
    keep_mask = (keep_q[6]) ? '1 : ~(64'hFFFF_FFFF_FFFF_FFFF >> keep_q[5:0]);
    win_o     = raw_win & keep_mask;
  end

  assign ready_o     = (state_q == BwRun);
  assign win_valid_o = (state_q == BwRun) && (lo_ok_q || rel >= RelW'(192));
  assign left_o      = left_q;
  assign nopad_o     = nopad_q;
  assign ram_req_o   = req_q;
  assign ram_addr_o  = req_addr_q;

  // Next state: load, the last word and its padding bit, then reads and refills
  always_comb begin
    state_d    = state_q;
    pos_d      = pos_q;
    left_d     = left_q;
    wh_d       = wh_q;
    hi_d       = hi_q;
    lo_d       = lo_q;
    lo_ok_d    = lo_ok_q;
    req_d      = req_q && !ram_gnt_i;
    req_addr_d = req_addr_q;
    nopad_d    = nopad_q;
    rel_next   = rel;
    rel_d      = rel;
    unique case (state_q)
      BwIdle:  ;
      // The registered bounds: an empty stream, or the request of its last byte's word
      BwLoad: begin
        nopad_d    = end_q <= start_bit_q[BlkBitW-1:3];
        state_d    = nopad_d ? BwIdle : BwFetchHi;
        req_d      = !nopad_d;
        req_addr_d = BlkWordW'((end_q - BlkByteW'(1)) >> 4);
      end
      // The word of the last byte
      BwFetchHi: begin
        if (rvalid) begin
          if (last_byte == 8'd0) begin
            nopad_d = 1'b1;
            state_d = BwIdle;
          end else begin
            hi_d    = ram_rdata_i;
            wh_d    = BlkWordW'(last_byte_q >> 4);
            pos_d   = {last_byte_q, pad_bit};
            left_d  = $signed(BwdLeftW'({last_byte_q, pad_bit})) - $signed(BwdLeftW'(start_bit_q));
            rel_d   = rel_of({last_byte_q[5:0], pad_bit}, last_byte_q[5:4]);
            state_d = BwRun;
            if (BlkWordW'(last_byte_q >> 4) > start_word_q) begin
              lo_ok_d    = 1'b0;
              req_d      = 1'b1;
              req_addr_d = BlkWordW'(last_byte_q >> 4) - BlkWordW'(1);
            end else begin
              lo_d    = '0;
              lo_ok_d = 1'b1;
            end
          end
        end
      end
      // Reads; the lower word arrives; the upper word is used up
      BwRun: begin
        if (rvalid) begin
          lo_d    = ram_rdata_i;
          lo_ok_d = 1'b1;
        end
        if (take_i) begin
          left_d = left_q - $signed(BwdLeftW'(take_n_i));
          if (take_to_start) begin
            pos_d    = start_bit_q;
            rel_next = rel_start;
          end else begin
            pos_d    = pos_q - BlkBitW'(take_n_i);
            rel_next = rel - RelW'(take_n_i);
          end
        end
        rel_d = rel_next;
        if (rel_next <= RelW'(128) && lo_ok_q && wh_q > start_word_q) begin
          rel_d = rel_next + RelW'(128);
          hi_d  = lo_q;
          wh_d  = wh_q - BlkWordW'(1);
          if (wh_q - BlkWordW'(1) > start_word_q) begin
            lo_ok_d    = 1'b0;
            req_d      = 1'b1;
            req_addr_d = wh_q - BlkWordW'(2);
          end else begin
            lo_d    = '0;
            lo_ok_d = 1'b1;
          end
        end
      end
      default: state_d = BwIdle;
    endcase
    // A load registers the bounds (the walks compute them late in the cycle); the next
    // cycle checks them and asks for the last word
    if (load_i) begin
      nopad_d = 1'b0;
      state_d = BwLoad;
      req_d   = 1'b0;
      lo_ok_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= BwIdle;
      req_q   <= 1'b0;
      nopad_q <= 1'b0;
      lo_ok_q <= 1'b0;
      drop_q  <= 1'b0;
    end else begin
      drop_q  <= load_i && ram_gnt_i;
      state_q <= state_d;
      req_q   <= req_d;
      nopad_q <= nopad_d;
      lo_ok_q <= lo_ok_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      start_bit_q  <= {start_i, 3'b000};
      start_word_q <= BlkWordW'(start_i >> 4);
      end_q        <= end_i;
    end
    if (state_q == BwLoad) last_byte_q <= end_q - BlkByteW'(1);
    pos_q      <= pos_d;
    left_q     <= left_d;
    low_q      <= rel_d - RelW'(64);
    keep_q     <= keep_of(left_d);
    wh_q       <= wh_d;
    hi_q       <= hi_d;
    lo_q       <= lo_d;
    req_addr_q <= req_addr_d;
  end

endmodule
