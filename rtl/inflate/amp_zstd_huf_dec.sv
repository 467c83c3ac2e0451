// amp_zstd_huf_dec: one Huffman-coded literal stream of a Zstandard literals section
//   ("Zstandard Compression Format", section "Huffman-coded Streams"), with its copy of the
//   decoding table; doc/units/zstd_decoder.rst, "Compressed blocks".
// Function: count_i literals from the backward window (amp_zstd_bwd): the table entry at the
//   window's top max_bits_i bits (0 once no bit is left) gives the literal and its length;
//   the literals are packed 16 to a word into the literal RAM from base_word_i. The stream
//   fails (err_o) on a missing padding bit, a code longer than the bits left, or bits left
//   after the count.
// Latency: one literal a cycle (each entry's cycle reads the next entry at the window after
//   its code), two more cycles per word of 16 literals written.
// Handshakes: tab_we_i writes a table word (between streams; the copy's read port is separate,
//   amp_ram_2p, so nothing on the read address is shared). start_i (one cycle) begins a stream
//   (its window loaded in the same cycle); done_o or err_o is held from the stream's end to
//   the next start_i. wr_req_o with wr_addr_o/wr_data_o is held until wr_gnt_i.
module amp_zstd_huf_dec
  import amp_zstd_pkg::*;
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Decoding table word writes (amp_zstd_huf_pack) and the table's code length
    input  logic                           tab_we_i,
    input  logic        [HufWordAddrW-1:0] tab_addr_i,
    input  logic        [    HufWordW-1:0] tab_word_i,
    input  logic        [             3:0] max_bits_i,
    // Stream start
    input  logic                           start_i,
    input  logic        [    BlkByteW-1:0] count_i,
    input  logic        [    BlkWordW-1:0] base_word_i,
    // Backward window
    input  logic                           bwd_ready_i,
    input  logic                           bwd_nopad_i,
    input  logic                           win_valid_i,
    input  logic        [            63:0] win_i,
    input  logic signed [    BwdLeftW-1:0] left_i,
    output logic                           take_o,
    output logic        [             6:0] take_n_o,
    // Literal RAM words
    output logic                           wr_req_o,
    output logic        [    BlkWordW-1:0] wr_addr_o,
    output logic        [    BlkDataW-1:0] wr_data_o,
    input  logic                           wr_gnt_i,
    // Result
    output logic                           done_o,
    output logic                           err_o
);

  typedef enum logic [2:0] {
    HdIdle,
    HdWait,
    HdLook,
    HdUse,
    HdFlush,
    HdEnd,
    HdDone,
    HdErr
  } hd_state_e;

  hd_state_e                 state_q;
  hd_state_e                 state_d;
  logic       [BlkByteW-1:0] cnt_q;
  logic       [BlkByteW-1:0] cnt_d;
  logic       [         4:0] fill_q;
  logic       [         4:0] fill_d;
  logic       [BlkWordW-1:0] word_q;
  logic       [BlkWordW-1:0] word_d;
  logic       [BlkDataW-1:0] acc_q;
  logic                      acc_en;
  logic                      tab_rd;
  logic       [HufAddrW-1:0] tab_idx;
  logic       [HufWordW-1:0] tab_rword;
  logic       [HufLaneW-1:0] lane_q;
  huf_entry_t                entry;

  // Table index: the top max_bits of the window (0 once the stream has no bit left: the
  // window is 0 there), or, in the cycle a code is taken, of the window after that code. The
  // index after a code of each possible length is formed from the window alone, beside the
  // table read; the entry's length then only selects among them (the loop from the table's
  // output to its read address is one multiplexer).
  logic       [HufAddrW-1:0] idx_after [1 << $bits(entry.nb_bits)];

  always_comb begin
    for (int n = 0; n < (1 << $bits(entry.nb_bits)); n++) begin
      logic [HufMaxBits-1:0] top;
      top          = HufMaxBits'((win_i << n) >> (64 - HufMaxBits));
      idx_after[n] = HufAddrW'(top >> (4'(HufMaxBits) - max_bits_i));
    end
    tab_idx = idx_after[0];
    if (state_q == HdUse) tab_idx = idx_after[entry.nb_bits];
  end

  // The stream's table copy: four entries a word; the lane of the read is kept for the
  // output select
  amp_ram_2p #(
      .Words(1 << HufWordAddrW),
      .DataW(HufWordW)
  ) u_tab (
      .clk_i    (clk_i),
      .rd_en_i  (tab_rd),
      .rd_addr_i(tab_idx[HufAddrW-1:HufLaneW]),
      .rd_data_o(tab_rword),
      .wr_en_i  (tab_we_i),
      .wr_addr_i(tab_addr_i),
      .wr_data_i(tab_word_i)
  );

  always_ff @(posedge clk_i) begin
    if (tab_rd) lane_q <= tab_idx[HufLaneW-1:0];
  end

  assign entry = huf_entry_t'(tab_rword[$bits(huf_entry_t)*lane_q+:$bits(huf_entry_t)]);

  always_comb begin
    state_d  = state_q;
    cnt_d    = cnt_q;
    fill_d   = fill_q;
    word_d   = word_q;
    acc_en   = 1'b0;
    tab_rd   = 1'b0;
    take_o   = 1'b0;
    take_n_o = 7'(entry.nb_bits);
    wr_req_o = 1'b0;
    unique case (state_q)
      HdIdle: ;
      // The window finds the padding bit
      HdWait: begin
        if (bwd_nopad_i) begin
          state_d = HdErr;
        end else if (bwd_ready_i) begin
          state_d = HdLook;
        end
      end
      // The next literal's table read
      HdLook: begin
        if (cnt_q == '0) begin
          state_d = HdEnd;
        end else if (win_valid_i) begin
          tab_rd  = 1'b1;
          state_d = HdUse;
        end
      end
      // Its entry: the code's bits taken, the literal packed
      // The next literal's table read from the window after this code, so one literal a
      // cycle while the window is valid and the word has room
      // The window advances by the code before the check that enough bits were left (the
      // take does not wait for the compare); a failing stream ends there (HdErr)
      HdUse: begin
        if (win_valid_i) take_o = 1'b1;
        if ($signed(BwdLeftW'(entry.nb_bits)) > left_i) begin
          state_d = HdErr;
        end else if (win_valid_i) begin
          acc_en = 1'b1;
          fill_d = fill_q + 5'd1;
          cnt_d  = cnt_q - BlkByteW'(1);
          if (fill_q == 5'd15 || cnt_q == BlkByteW'(1)) begin
            state_d = HdFlush;
          end else begin
            tab_rd = 1'b1;
          end
        end
      end
      // A word of literals to the literal RAM
      HdFlush: begin
        wr_req_o = 1'b1;
        if (wr_gnt_i) begin
          fill_d  = '0;
          word_d  = word_q + BlkWordW'(1);
          state_d = HdLook;
        end
      end
      // The count is reached: the stream must end exactly
      HdEnd: begin
        state_d = (left_i == '0) ? HdDone : HdErr;
      end
      HdDone, HdErr: ;
      default: state_d = HdIdle;
    endcase
    if (start_i) begin
      state_d = HdWait;
      cnt_d   = count_i;
      fill_d  = '0;
      word_d  = base_word_i;
    end
  end

  assign wr_addr_o = word_q;
  assign wr_data_o = acc_q;
  assign done_o    = (state_q == HdDone);
  assign err_o     = (state_q == HdErr);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= HdIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cnt_q  <= cnt_d;
    fill_q <= fill_d;
    word_q <= word_d;
    if (acc_en) acc_q[{fill_q[3:0], 3'b000}+:8] <= entry.sym;
  end

  // The window's bits below the longest code are not used here
  logic unused_win;
  assign unused_win = ^win_i[63-HufMaxBits:0];

endmodule
