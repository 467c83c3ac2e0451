// amp_huff_pack: header packer of the Huffman table builder, shared by all lanes (between the
//   code stage and the lanes' output stages).
// Function: for each result of the code stage, in order: a dynamic block's header bits after
//   BTYPE are built from bit fields: HLIT, HDIST, HCLEN (14 bits); the code-length code
//   lengths in transmission order (3 bits each, in two fields); then one field per run-length
//   RAM word, the RleWordSyms symbols' bit-reversed code-length codes and extra bits joined
//   (at most 56 bits). Fields wait in a two-entry FIFO; the accumulator takes one when it
//   holds at most 64 bits and writes a 64-bit word to the result's header RAM slot whenever
//   it holds 64 bits, the rest as a last, partial word. The result then goes on as a short
//   record (coding, cost, header bit count) to its lane's output stage; a result of another
//   coding goes on at once. The header slot of a lane alternates per result of the lane, as
//   its code and run-length slots do.
// Latency: about 4 + run-length words + 3 cycles a dynamic result, 1 cycle otherwise.
// Handshakes: in_* and out_* valid/ready (in_ready_o with the record's write); the run-length
//   RAM read returns data the next cycle; the header RAM write is a strobe.
module amp_huff_pack
  import amp_huff_pkg::*;
#(
    parameter int unsigned NumLanes = 4
) (
    // Clock and synchronous active-low reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Result of the code stage
    input  logic                                           in_valid_i,
    output logic                                           in_ready_o,
    input  amp_huff_res_t                                  in_res_i,
    // Run-length RAM read (lane and slot of the result, word), data the next cycle
    output logic                                           rle_rd_en_o,
    output logic                                           rle_rd_slot_o,
    output logic          [   RleWordW-1:0]                rle_rd_word_o,
    input  logic          [RleWordSyms-1:0][RleEntryW-1:0] rle_rd_data_i,
    // Header RAM write (lane and slot of the result, word)
    output logic                                           hdr_wr_en_o,
    output logic                                           hdr_wr_slot_o,
    output logic          [HdrWordIdxW-1:0]                hdr_wr_word_o,
    output logic          [   HdrWordW-1:0]                hdr_wr_data_o,
    // Record to the result's lane
    output logic                                           out_valid_o,
    input  logic                                           out_ready_i,
    output amp_huff_rec_t                                  out_rec_o,
    // A result is being packed
    output logic                                           busy_o
);

  localparam int unsigned LaneIdxW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned FieldDepth = 2;
  localparam int unsigned ItemW = ClMaxLen + RleExtraW;  // one symbol: code and extra bits
  localparam int unsigned FieldW = RleWordSyms * ItemW;  // 56
  localparam int unsigned FieldNW = $clog2(FieldW + 1);
  localparam int unsigned AccW = 128;  // 64 bits held plus a field
  localparam int unsigned AccNW = $clog2(AccW + 1);
  localparam int unsigned ClSplit = 10;  // code-length code lengths in the first field

  if (RleWordSyms != 4) begin : gen_check_word
    $fatal(1, "amp_huff_pack: the field join is written for four symbols a word");
  end
  if (AccW < HdrWordW + FieldW) begin : gen_check_acc
    $fatal(1, "amp_huff_pack: the accumulator must hold a word and a field");
  end

  typedef struct packed {
    logic [FieldNW-1:0] n;
    logic [FieldW-1:0]  bits;
  } field_t;

  typedef enum logic [2:0] {
    StIdle,   // waiting for a result
    StTop,    // HLIT, HDIST, HCLEN field
    StCl0,    // first code-length code lengths field
    StCl1,    // second code-length code lengths field
    StRle,    // run-length RAM reads
    StFlush,  // accumulator emptied into the header RAM
    StRec     // record to the lane
  } state_e;

  state_e                                 state_q;
  state_e                                 state_d;
  logic   [            NumLanes-1:0]      slot_q;  // header slot of each lane's next result
  logic   [            RleWordW-1:0]      rle_word_q;
  logic   [            RleWordW-1:0]      rle_words;
  logic                                   rle_pend_q;
  logic   [            RleWordW-1:0]      rle_pend_word_q;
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
  logic                                   acc_last;
  logic                                   fields_done;
  logic   [         HdrWordIdxW-1:0]      hdr_word_q;
  logic   [            HdrBitsW-1:0]      hdr_bits_q;
  logic   [            LaneIdxW-1:0]      lane;
  logic                                   dyn;
  logic                                   rec_fire;

  assign lane       = LaneIdxW'(in_res_i.lane);
  assign dyn        = (in_res_i.choice == amp_pkg::HuffDynamic);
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
  // symbols past the result's count are empty.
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

  // Accumulator: a word out when 64 bits are held, a field in when at most 64 bits remain
  // after that; once the fields are done, the rest as the last word.
  always_comb begin
    fields_done    = (state_q == StFlush) && !rle_pend_q && !field_rd_valid;
    acc_emit       = (acc_n_q >= AccNW'(HdrWordW));
    acc_last       = fields_done && !acc_emit && (acc_n_q != '0);
    acc_n_kept     = acc_emit ? acc_n_q - AccNW'(HdrWordW) : acc_n_q;
    acc_take       = field_rd_valid && (acc_n_kept <= AccNW'(AccW - FieldW));
    field_rd_ready = acc_take;
    acc_d          = acc_emit ? (acc_q >> HdrWordW) : acc_q;
    acc_n_d        = acc_last ? '0 : acc_n_kept;
    if (acc_take) begin
      acc_d   = acc_d | (AccW'(field_rd_data.bits) << acc_n_kept);
      acc_n_d = acc_n_kept + AccNW'(field_rd_data.n);
    end
    hdr_wr_en_o   = acc_emit || acc_last;
    hdr_wr_slot_o = slot_q[lane];
    hdr_wr_word_o = hdr_word_q;
    hdr_wr_data_o = acc_q[HdrWordW-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      acc_q      <= '0;
      acc_n_q    <= '0;
      hdr_word_q <= '0;
      hdr_bits_q <= '0;
    end else begin
      acc_q   <= acc_d;
      acc_n_q <= acc_n_d;
      if (hdr_wr_en_o) hdr_word_q <= hdr_word_q + 1'b1;
      if (acc_take) hdr_bits_q <= hdr_bits_q + HdrBitsW'(field_rd_data.n);
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (in_valid_i) state_d = dyn ? StTop : StRec;
      StTop:   if (field_room) state_d = StCl0;
      StCl0:   if (field_room) state_d = StCl1;
      StCl1:   if (field_room) state_d = (rle_words == '0) ? StFlush : StRle;
      StRle:   if (field_room && rle_word_q == rle_words - 1'b1) state_d = StFlush;
      StFlush: if (fields_done && !acc_emit && !acc_last) state_d = StRec;
      StRec:   if (out_ready_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  assign rec_fire = (state_q == StRec) && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      rle_pend_q <= 1'b0;
      slot_q     <= '0;
    end else begin
      state_q    <= state_d;
      rle_pend_q <= rle_rd_en_o;
      if (rec_fire) slot_q[lane] <= !slot_q[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      rle_word_q <= '0;
    end else if (rle_rd_en_o) begin
      rle_word_q <= rle_word_q + 1'b1;
    end
    if (rle_rd_en_o) rle_pend_word_q <= rle_word_q;
  end

  assign rle_rd_en_o   = (state_q == StRle) && field_room;
  assign rle_rd_slot_o = slot_q[lane];
  assign rle_rd_word_o = rle_word_q;

  always_comb begin
    out_valid_o        = (state_q == StRec);
    out_rec_o.lane     = in_res_i.lane;
    out_rec_o.choice   = in_res_i.choice;
    out_rec_o.cost     = in_res_i.cost;
    out_rec_o.hdr_bits = dyn ? hdr_bits_q : '0;
    in_ready_o         = rec_fire;
  end

  // The field FIFO is written only with room counted ahead; its ready is not needed.
  logic unused_ready;
  assign unused_ready = field_wr_ready;

  assign busy_o = (state_q != StIdle);

endmodule
