// amp_huff_out: stage S5 of the Huffman table builder: the result beats of one lane (one
//   instance per lane, so a lane whose encoder holds its result port stalls no other lane).
// Function: for each record of the lane, in order: the HtabInfo beat (choice, cost; last
//   unless dynamic); for a dynamic block the ceil(316 / K) HtabCode beats read from the code
//   RAM, then the header bits after BTYPE in 32-bit HtabHdr beats, read 64 bits a word from
//   the header RAM that the shared packer (amp_huff_pack) filled: every beat but the last has
//   32 bits, the last 1 to 32. Beats wait in a two-entry FIFO whose head is the lane's result
//   port; a header entry gives out its low half, then its high half. The code and header RAMs
//   are shared by the lanes' instances: each read is a request that an arbiter outside
//   grants, one lane a cycle per RAM.
// Latency: the info beat 2 cycles after the record; one code beat a cycle, then one header
//   beat a cycle.
// Handshakes: in_* valid/ready (taken after the last beat is queued); out_* valid/ready, the
//   head of the beat FIFO. A RAM read is requested only when the beat FIFO has room for what
//   it returns; a granted read returns data the next cycle.
module amp_huff_out
  import amp_huff_pkg::*;
#(
    parameter int unsigned K = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    // Record of the packer
    input  logic                                                                  in_valid_i,
    output logic                                                                  in_ready_o,
    input  amp_huff_rec_t                                                         in_res_i,
    // Code RAM read request and its grant (data the next cycle)
    output logic                                                                  code_rd_en_o,
    input  logic                                                                  code_rd_gnt_i,
    output logic                    [$clog2((NumBins+K-1)/K)-1:0]                 code_rd_addr_o,
    input  logic                    [                      K-1:0][CodeW+LenW-1:0] code_rd_data_i,
    // Header RAM read request and its grant (data the next cycle)
    output logic                                                                  hdr_rd_en_o,
    input  logic                                                                  hdr_rd_gnt_i,
    output logic                    [            HdrWordIdxW-1:0]                 hdr_rd_word_o,
    input  logic                    [               HdrWordW-1:0]                 hdr_rd_data_i,
    // Result beats of the lane
    output logic                                                                  out_valid_o,
    input  logic                                                                  out_ready_i,
    output amp_pkg::amp_htab_kind_e                                               out_kind_o,
    output amp_pkg::amp_huff_e                                                    out_choice_o,
    output logic                    [                  CostW-1:0]                 out_cost_o,
    output logic                    [                      K-1:0][     CodeW-1:0] out_code_rev_o,
    output logic                    [                      K-1:0][      LenW-1:0] out_code_len_o,
    output logic                    [                       31:0]                 out_hdr_bits_o,
    output logic                    [                        5:0]                 out_hdr_nbits_o,
    output logic                                                                  out_last_o,
    // A result is being sent
    output logic                                                                  busy_o
);

  localparam int unsigned NumWords = (NumBins + K - 1) / K;
  localparam int unsigned WordW = $clog2(NumWords);
  localparam int unsigned PayW = K * (CodeW + LenW);
  localparam int unsigned BeatDepth = 2;
  localparam int unsigned HalfW = HdrWordW / 2;  // 32 bits a header beat
  localparam int unsigned WordNW = $clog2(HdrWordW + 1);

  if (PayW < HdrWordW + WordNW) begin : gen_check_k
    $fatal(1, "amp_huff_out: K entries must hold a header word and its bit count (K >= 4)");
  end
  if (HalfW != 32) begin : gen_check_hdr
    $fatal(1, "amp_huff_out: header words must be two 32-bit beats");
  end

  // Queued beat: the payload holds the code entries, {choice, cost} or {nbits, bits} of a
  // header word (1 to 64 bits).
  typedef struct packed {
    amp_pkg::amp_htab_kind_e kind;
    logic                    last;
    logic [PayW-1:0]         pay;
  } beat_t;

  typedef enum logic [1:0] {
    StIdle,  // waiting for a record
    StInfo,  // info beat
    StCode,  // code RAM reads
    StHdr    // header RAM reads
  } state_e;

  state_e                           state_q;
  state_e                           state_d;
  logic   [              WordW-1:0] word_q;
  logic   [        HdrWordIdxW-1:0] hdr_word_q;
  logic   [        HdrWordIdxW-1:0] hdr_last_word;
  logic   [             WordNW-1:0] hdr_last_n;
  logic                             code_pend_q;
  logic                             hdr_pend_q;
  logic                             hdr_pend_last_q;
  logic   [             WordNW-1:0] hdr_pend_n_q;  // bits of the word in flight
  logic   [$clog2(BeatDepth+1)-1:0] beat_level;
  logic                             beat_room;
  logic                             beat_wr_valid;
  logic                             beat_wr_ready;
  beat_t                            beat_wr_data;
  logic                             beat_rd_valid;
  logic                             beat_rd_ready;
  beat_t                            beat_rd_data;
  logic                             half_q;  // the head header entry's low half is out
  logic   [             WordNW-1:0] head_n;
  logic                             head_final;
  logic                             dyn;
  logic                             done;

  // Room for one more entry, counting one still to come from a read issued last cycle.
  assign beat_room = (32'(beat_level) + 32'(code_pend_q) + 32'(hdr_pend_q)) < BeatDepth;
  assign dyn = (in_res_i.choice == amp_pkg::HuffDynamic);
  // Header words of the result: ceil(bits / 64); the last one holds the rest, 1 to 64 bits.
  assign hdr_last_word = HdrWordIdxW'((in_res_i.hdr_bits - 1'b1) >> $clog2(HdrWordW));
  assign hdr_last_n = WordNW'(in_res_i.hdr_bits - (HdrBitsW'(hdr_last_word) << $clog2(HdrWordW)));

  // Beats into the beat FIFO: info, a code word, or a header word.
  always_comb begin
    beat_wr_valid = 1'b0;
    beat_wr_data  = '0;
    if (state_q == StInfo && beat_room) begin
      beat_wr_valid          = 1'b1;
      beat_wr_data.kind      = amp_pkg::HtabInfo;
      beat_wr_data.last      = !dyn;
      beat_wr_data.pay[39:0] = {in_res_i.choice, in_res_i.cost};
    end else if (code_pend_q) begin
      beat_wr_valid     = 1'b1;
      beat_wr_data.kind = amp_pkg::HtabCode;
      beat_wr_data.pay  = code_rd_data_i;
    end else if (hdr_pend_q) begin
      beat_wr_valid = 1'b1;
      beat_wr_data.kind = amp_pkg::HtabHdr;
      beat_wr_data.last = hdr_pend_last_q;
      beat_wr_data.pay[HdrWordW+WordNW-1:0] = {hdr_pend_n_q, hdr_rd_data_i};
    end
  end

  always_comb begin
    done = ((state_q == StInfo) && beat_room && !dyn) ||
           ((state_q == StHdr) && hdr_rd_gnt_i && hdr_rd_en_o && hdr_word_q == hdr_last_word);
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (in_valid_i) state_d = StInfo;
      StInfo:  if (beat_room) state_d = dyn ? StCode : StIdle;
      StCode:  if (code_rd_gnt_i && code_rd_en_o && word_q == WordW'(NumWords - 1)) state_d = StHdr;
      StHdr:   if (done) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      code_pend_q <= 1'b0;
      hdr_pend_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      code_pend_q <= code_rd_en_o && code_rd_gnt_i;
      hdr_pend_q  <= hdr_rd_en_o && hdr_rd_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      word_q     <= '0;
      hdr_word_q <= '0;
    end else begin
      if (code_rd_en_o && code_rd_gnt_i) word_q <= word_q + 1'b1;
      if (hdr_rd_en_o && hdr_rd_gnt_i) hdr_word_q <= hdr_word_q + 1'b1;
    end
    // The record may be taken with its last read: what the word in flight needs is kept.
    if (hdr_rd_en_o && hdr_rd_gnt_i) begin
      hdr_pend_last_q <= (hdr_word_q == hdr_last_word);
      hdr_pend_n_q    <= (hdr_word_q == hdr_last_word) ? hdr_last_n : WordNW'(HdrWordW);
    end
  end

  assign code_rd_en_o   = (state_q == StCode) && beat_room;
  assign code_rd_addr_o = word_q;
  assign hdr_rd_en_o    = (state_q == StHdr) && beat_room;
  assign hdr_rd_word_o  = hdr_word_q;

  amp_fifo_sync #(
      .Width($bits(beat_t)),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(beat_wr_valid),
      .wr_ready_o(beat_wr_ready),
      .wr_data_i (beat_wr_data),
      .rd_valid_o(beat_rd_valid),
      .rd_ready_i(beat_rd_ready),
      .rd_data_o (beat_rd_data),
      .level_o   (beat_level)
  );

  // A header entry of more than 32 bits leaves as two beats: the low half, then the rest.
  always_comb begin
    head_n        = beat_rd_data.pay[HdrWordW+:WordNW];
    head_final    = (beat_rd_data.kind != amp_pkg::HtabHdr) || half_q || (head_n <= WordNW'(HalfW));
    beat_rd_ready = out_ready_i && head_final;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (beat_rd_valid && out_ready_i) begin
      half_q <= !head_final;
    end
  end

  // Head of the beat FIFO, decoded by kind (fields of other kinds read as zero).
  always_comb begin
    out_valid_o     = beat_rd_valid;
    out_kind_o      = beat_rd_data.kind;
    out_last_o      = beat_rd_data.last && head_final;
    out_choice_o    = amp_pkg::HuffStored;
    out_cost_o      = '0;
    out_hdr_bits_o  = '0;
    out_hdr_nbits_o = '0;
    out_code_rev_o  = '0;
    out_code_len_o  = '0;
    if (beat_rd_data.kind == amp_pkg::HtabInfo) begin
      out_choice_o = amp_pkg::amp_huff_e'(beat_rd_data.pay[39:32]);
      out_cost_o   = beat_rd_data.pay[31:0];
    end
    if (beat_rd_data.kind == amp_pkg::HtabHdr) begin
      if (half_q) begin
        out_hdr_bits_o  = beat_rd_data.pay[HalfW+:HalfW];
        out_hdr_nbits_o = 6'(head_n - WordNW'(HalfW));
      end else begin
        out_hdr_bits_o  = beat_rd_data.pay[HalfW-1:0];
        out_hdr_nbits_o = (head_n > WordNW'(HalfW)) ? 6'(HalfW) : 6'(head_n);
      end
    end
    if (beat_rd_data.kind == amp_pkg::HtabCode) begin
      for (int unsigned k = 0; k < K; k++) begin
        {out_code_rev_o[k], out_code_len_o[k]} = beat_rd_data.pay[k*(CodeW+LenW)+:CodeW+LenW];
      end
    end
  end

  // The FIFO is written only with room counted ahead; its ready output is not needed.
  // The lane of the record is this instance's own (the record is routed by it).
  logic unused_ready;
  assign unused_ready = beat_wr_ready ^ (^in_res_i.lane);

  assign in_ready_o   = done;
  assign busy_o       = (state_q != StIdle) || beat_rd_valid;

endmodule
