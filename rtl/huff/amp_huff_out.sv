// amp_huff_out: stage S5 of the Huffman table builder: the result beats of each request.
// Function: for each result, in order: the HtabInfo beat (choice, cost; last unless dynamic);
//   for a dynamic block the ceil(316 / K) HtabCode beats read from the code RAM, then the
//   header bits after BTYPE in 32-bit HtabHdr beats. The header is built from bit fields:
//   HLIT, HDIST, HCLEN (14 bits); the code-length code lengths in transmission order (3 bits
//   each, in two fields); then one field per run-length RAM word, the RleWordSyms symbols'
//   bit-reversed code-length codes and extra bits joined (at most 56 bits). Fields wait in a
//   four-entry FIFO; the accumulator takes one when it holds at most 40 bits and gives out a
//   beat when it holds more than 32, so every beat but the last has 32 bits and the rest,
//   1 to 32 bits, is the last beat. Beats wait in a FIFO whose head goes to the request's
//   lane.
// Latency: the info beat 2 cycles after the result; one code beat a cycle; header beats at
//   one a cycle once the first fields are in (about three cycles after the last code beat).
// Handshakes: in_* valid/ready (taken after the last beat is queued); out_* valid/ready, the
//   head of the beat FIFO. RAM reads return data the next cycle; a read is issued only when
//   the FIFO it feeds has room for what it returns.
module amp_huff_out
  import amp_huff_pkg::*;
#(
    parameter int unsigned K = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    // Result of the code stage
    input  logic                                                                  in_valid_i,
    output logic                                                                  in_ready_o,
    input  amp_huff_res_t                                                         in_res_i,
    // Code RAM read (data the next cycle)
    output logic                                                                  code_rd_en_o,
    output logic                    [$clog2((NumBins+K-1)/K)-1:0]                 code_rd_addr_o,
    input  logic                    [                      K-1:0][CodeW+LenW-1:0] code_rd_data_i,
    // Run-length RAM read (data the next cycle)
    output logic                                                                  rle_rd_en_o,
    output logic                    [               RleWordW-1:0]                 rle_rd_word_o,
    input  logic                    [            RleWordSyms-1:0][ RleEntryW-1:0] rle_rd_data_i,
    // Result beats, to lane out_lane_o
    output logic                                                                  out_valid_o,
    input  logic                                                                  out_ready_i,
    output logic                    [                  LaneW-1:0]                 out_lane_o,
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
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned FieldDepth = 4;
  localparam int unsigned ItemW = ClMaxLen + RleExtraW;  // one symbol: code and extra bits
  localparam int unsigned FieldW = RleWordSyms * ItemW;  // 56
  localparam int unsigned FieldNW = $clog2(FieldW + 1);
  localparam int unsigned AccW = 96;  // 40 bits held plus a field
  localparam int unsigned AccNW = $clog2(AccW + 1);
  localparam int unsigned ClSplit = 10;  // code-length code lengths in the first field

  if (PayW < 40) begin : gen_check_k
    $fatal(1, "amp_huff_out: K entries must hold an info beat (K >= 3)");
  end
  if (RleWordSyms != 4) begin : gen_check_word
    $fatal(1, "amp_huff_out: the field join is written for four symbols a word");
  end

  // Queued beat: the payload holds the code entries, {choice, cost} or {nbits, bits}.
  typedef struct packed {
    logic [LaneW-1:0]        lane;
    amp_pkg::amp_htab_kind_e kind;
    logic                    last;
    logic [PayW-1:0]         pay;
  } beat_t;

  typedef struct packed {
    logic [FieldNW-1:0] n;
    logic [FieldW-1:0]  bits;
  } field_t;

  typedef enum logic [2:0] {
    StIdle,  // waiting for a result
    StInfo,  // info beat
    StCode,  // code RAM reads
    StTop,   // HLIT, HDIST, HCLEN field
    StCl0,   // first code-length code lengths field
    StCl1,   // second code-length code lengths field
    StRle,   // run-length RAM reads
    StFlush  // accumulator emptied, last beat
  } state_e;

  state_e                                 state_q;
  state_e                                 state_d;
  logic   [               WordW-1:0]      word_q;
  logic   [            RleWordW-1:0]      rle_word_q;
  logic   [            RleWordW-1:0]      rle_words;
  logic                                   code_pend_q;
  logic                                   rle_pend_q;
  logic   [            RleWordW-1:0]      rle_pend_word_q;
  logic   [ $clog2(BeatDepth+1)-1:0]      beat_level;
  logic                                   beat_room;
  logic                                   beat_wr_valid;
  logic                                   beat_wr_ready;
  beat_t                                  beat_wr_data;
  logic                                   beat_rd_valid;
  beat_t                                  beat_rd_data;
  logic   [$clog2(FieldDepth+1)-1:0]      field_level;
  logic                                   field_room;
  logic                                   field_wr_valid;
  logic                                   field_wr_ready;
  field_t                                 field_wr_data;
  logic                                   field_rd_valid;
  logic                                   field_rd_ready;
  field_t                                 field_rd_data;
  field_t                                 rle_field;
  field_t                                 seq_field;
  logic   [              ClSyms-1:0][2:0] cl_len_perm;
  logic   [                AccW-1:0]      acc_q;
  logic   [               AccNW-1:0]      acc_n_q;
  logic   [                AccW-1:0]      acc_d;
  logic   [               AccNW-1:0]      acc_n_d;
  logic   [               AccNW-1:0]      acc_n_kept;
  logic                                   acc_emit;
  logic                                   acc_take;
  logic                                   fields_done;
  logic                                   flush;
  logic                                   done;

  // Room for one more entry, counting one still to come from a read issued last cycle.
  assign beat_room  = (32'(beat_level) + 32'(code_pend_q)) < BeatDepth;
  assign field_room = (32'(field_level) + 32'(rle_pend_q)) < FieldDepth;
  assign rle_words  = RleWordW'((in_res_i.rle_count + RleIdxW'(RleWordSyms - 1)) >> 2);

  // Code-length code lengths in transmission order.
  always_comb begin
    for (int unsigned p = 0; p < ClSyms; p++) cl_len_perm[p] = in_res_i.cl_len[cl_order(p)];
  end

  // Fields made by the sequencer: the fixed fields, then the code-length code lengths.
  always_comb begin
    seq_field = '0;
    unique case (state_q)
      StTop: begin
        seq_field.bits = FieldW'({
          4'(in_res_i.ncl - ClSymW'(4)),
          5'(in_res_i.ndist - BinW'(1)),
          5'(in_res_i.nlit - BinW'(257))
        });
        seq_field.n = FieldNW'(14);
      end
      StCl0: begin
        for (int unsigned p = 0; p < ClSplit; p++) begin
          if (p < 32'(in_res_i.ncl)) begin
            seq_field.bits = seq_field.bits | (FieldW'(cl_len_perm[p]) << (3 * p));
            seq_field.n    = seq_field.n + FieldNW'(3);
          end
        end
      end
      StCl1: begin
        for (int unsigned p = ClSplit; p < ClSyms; p++) begin
          if (p < 32'(in_res_i.ncl)) begin
            seq_field.bits = seq_field.bits | (FieldW'(cl_len_perm[p]) << (3 * (p - ClSplit)));
            seq_field.n    = seq_field.n + FieldNW'(3);
          end
        end
      end
      default: ;
    endcase
  end

  // A run-length word as one field: each symbol's code then extra bits, symbols in order;
  // symbols past the request's count are empty.
  always_comb begin
    logic [RleWordSyms-1:0][ItemW-1:0] item_bits;
    logic [RleWordSyms-1:0][      3:0] item_n;
    logic [    2*ItemW-1:0]            pair_bits [2];
    logic [            4:0]            pair_n    [2];
    for (int unsigned i = 0; i < RleWordSyms; i++) begin
      logic [   ClSymW-1:0] sym;
      logic [RleExtraW-1:0] extra;
      logic [          2:0] len;
      logic [          2:0] extra_n;
      sym = rle_rd_data_i[i][RleEntryW-1:RleExtraW];
      extra = rle_rd_data_i[i][RleExtraW-1:0];
      len = in_res_i.cl_len[sym];
      extra_n = (sym == ClSymW'(16)) ? 3'd2 : (sym == ClSymW'(17)) ? 3'd3 :
                (sym == ClSymW'(18)) ? 3'd7 : 3'd0;
      item_bits[i] = ItemW'(in_res_i.cl_code_rev[sym]) | (ItemW'(extra) << len);
      item_n[i] = 4'(len) + 4'(extra_n);
      if ((32'(rle_pend_word_q) << 2) + i >= 32'(in_res_i.rle_count)) begin
        item_bits[i] = '0;
        item_n[i]    = '0;
      end
    end
    for (int unsigned j = 0; j < 2; j++) begin
      pair_bits[j] = (2 * ItemW)'(item_bits[2*j]) | ((2 * ItemW)'(item_bits[2*j+1]) << item_n[2*j]);
      pair_n[j] = 5'(item_n[2*j]) + 5'(item_n[2*j+1]);
    end
    rle_field.bits = FieldW'(pair_bits[0]) | (FieldW'(pair_bits[1]) << pair_n[0]);
    rle_field.n    = FieldNW'(pair_n[0]) + FieldNW'(pair_n[1]);
  end

  always_comb begin
    field_wr_valid = 1'b0;
    field_wr_data  = seq_field;
    if (rle_pend_q) begin
      field_wr_valid = 1'b1;
      field_wr_data  = rle_field;
    end else if ((state_q == StTop || state_q == StCl0 || state_q == StCl1) && field_room) begin
      field_wr_valid = (seq_field.n != '0);
    end
  end

  amp_fifo_sync #(
      .Width($bits(field_t)),
      .Depth(FieldDepth)
  ) u_field_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(field_wr_valid),
      .wr_ready_o(field_wr_ready),
      .wr_data_i (field_wr_data),
      .rd_valid_o(field_rd_valid),
      .rd_ready_i(field_rd_ready),
      .rd_data_o (field_rd_data),
      .level_o   (field_level)
  );

  // Accumulator: a beat out when more than 32 bits are held (and the beat FIFO has room),
  // a field in when at most 40 bits remain after that.
  always_comb begin
    fields_done = (state_q == StFlush) && !rle_pend_q && !field_rd_valid;
    acc_emit = (acc_n_q > AccNW'(32)) && !code_pend_q && (32'(beat_level) < BeatDepth);
    flush          = fields_done && !acc_emit && (acc_n_q <= AccNW'(32)) && !code_pend_q &&
                     (32'(beat_level) < BeatDepth);
    acc_n_kept = acc_emit ? acc_n_q - AccNW'(32) : acc_n_q;
    acc_take = field_rd_valid && (acc_n_kept <= AccNW'(AccW - FieldW));
    field_rd_ready = acc_take;
    acc_d = acc_emit ? (acc_q >> 32) : acc_q;
    acc_n_d = acc_n_kept;
    if (acc_take) begin
      acc_d   = acc_d | (AccW'(field_rd_data.bits) << acc_n_kept);
      acc_n_d = acc_n_kept + AccNW'(field_rd_data.n);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      acc_q   <= '0;
      acc_n_q <= '0;
    end else begin
      acc_q   <= acc_d;
      acc_n_q <= acc_n_d;
    end
  end

  // Beats into the beat FIFO: info, a code word, or a header beat.
  always_comb begin
    beat_wr_valid     = 1'b0;
    beat_wr_data      = '0;
    beat_wr_data.lane = in_res_i.lane;
    if (state_q == StInfo && beat_room) begin
      beat_wr_valid          = 1'b1;
      beat_wr_data.kind      = amp_pkg::HtabInfo;
      beat_wr_data.last      = (in_res_i.choice != amp_pkg::HuffDynamic);
      beat_wr_data.pay[39:0] = {in_res_i.choice, in_res_i.cost};
    end else if (code_pend_q) begin
      beat_wr_valid     = 1'b1;
      beat_wr_data.kind = amp_pkg::HtabCode;
      beat_wr_data.pay  = code_rd_data_i;
    end else if (acc_emit) begin
      beat_wr_valid          = 1'b1;
      beat_wr_data.kind      = amp_pkg::HtabHdr;
      beat_wr_data.pay[37:0] = {6'd32, acc_q[31:0]};
    end else if (flush) begin
      beat_wr_valid          = 1'b1;
      beat_wr_data.kind      = amp_pkg::HtabHdr;
      beat_wr_data.last      = 1'b1;
      beat_wr_data.pay[37:0] = {6'(acc_n_q), acc_q[31:0]};
    end
  end

  always_comb begin
    done = ((state_q == StInfo) && beat_room && (in_res_i.choice != amp_pkg::HuffDynamic)) || flush;
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (in_valid_i) state_d = StInfo;
      StInfo:  if (beat_room) state_d = (in_res_i.choice == amp_pkg::HuffDynamic) ? StCode : StIdle;
      StCode:  if (beat_room && word_q == WordW'(NumWords - 1)) state_d = StTop;
      StTop:   if (field_room) state_d = StCl0;
      StCl0:   if (field_room) state_d = StCl1;
      StCl1:   if (field_room) state_d = (rle_words == '0) ? StFlush : StRle;
      StRle:   if (field_room && rle_word_q == rle_words - 1'b1) state_d = StFlush;
      StFlush: if (flush) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      code_pend_q <= 1'b0;
      rle_pend_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      code_pend_q <= code_rd_en_o;
      rle_pend_q  <= rle_rd_en_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      word_q     <= '0;
      rle_word_q <= '0;
    end else begin
      if (code_rd_en_o) word_q <= word_q + 1'b1;
      if (rle_rd_en_o) rle_word_q <= rle_word_q + 1'b1;
    end
    if (rle_rd_en_o) rle_pend_word_q <= rle_word_q;
  end

  assign code_rd_en_o   = (state_q == StCode) && beat_room;
  assign code_rd_addr_o = word_q;
  assign rle_rd_en_o    = (state_q == StRle) && field_room;
  assign rle_rd_word_o  = rle_word_q;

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
      .rd_ready_i(out_ready_i),
      .rd_data_o (beat_rd_data),
      .level_o   (beat_level)
  );

  // Head of the beat FIFO, decoded by kind (fields of other kinds read as zero).
  always_comb begin
    out_valid_o     = beat_rd_valid;
    out_lane_o      = beat_rd_data.lane;
    out_kind_o      = beat_rd_data.kind;
    out_last_o      = beat_rd_data.last;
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
      out_hdr_bits_o  = beat_rd_data.pay[31:0];
      out_hdr_nbits_o = beat_rd_data.pay[37:32];
    end
    if (beat_rd_data.kind == amp_pkg::HtabCode) begin
      for (int unsigned k = 0; k < K; k++) begin
        {out_code_rev_o[k], out_code_len_o[k]} = beat_rd_data.pay[k*(CodeW+LenW)+:CodeW+LenW];
      end
    end
  end

  // The FIFOs are written only with room counted ahead; their ready outputs are not needed.
  logic unused_ready;
  assign unused_ready = beat_wr_ready ^ field_wr_ready;

  assign in_ready_o   = done;
  assign busy_o       = (state_q != StIdle) || beat_rd_valid;

endmodule
