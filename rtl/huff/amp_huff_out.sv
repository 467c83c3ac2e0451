// amp_huff_out: stage S5 of the Huffman table builder: the result beats of each request.
// Function: for each result, in order: the HtabInfo beat (choice, cost; last unless dynamic);
//   for a dynamic block the ceil(316 / K) HtabCode beats read from the code RAM, then the
//   header bits after BTYPE packed into 32-bit HtabHdr beats: HLIT, HDIST, HCLEN (14 bits),
//   the ncl code-length code lengths in transmission order (3 bits each, four an item), then
//   each run-length symbol from the run-length RAM as its bit-reversed code-length code and its
//   extra bits. The packer takes one item (at most 16 bits) a cycle and gives out a beat when
//   more than 32 bits are held, so every beat but the last has 32 bits; the rest, 1 to 32
//   bits, is the last beat. Beats wait in a FIFO whose head goes to the request's lane.
// Latency: first beat 2 cycles after the result; one code beat a cycle; one header item a
//   cycle (RAM read, then the packer).
// Handshakes: in_* valid/ready (taken after the last beat is queued); out_* valid/ready, the
//   head of the FIFO; RAM reads return data the next cycle, and a read is issued only when
//   the FIFO has room for the beat it may make.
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
    output logic                    [                RleIdxW-1:0]                 rle_rd_idx_o,
    input  logic                    [                 ClSymW-1:0]                 rle_rd_sym_i,
    input  logic                    [              RleExtraW-1:0]                 rle_rd_extra_i,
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
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned ItemW = 16;
  localparam int unsigned AccW = 48;

  if (PayW < 40) begin : gen_check_k
    $fatal(1, "amp_huff_out: K entries must hold an info beat (K >= 3)");
  end

  // Queued beat: the payload holds the code entries, {choice, cost} or {nbits, bits}.
  typedef struct packed {
    logic [LaneW-1:0]        lane;
    amp_pkg::amp_htab_kind_e kind;
    logic                    last;
    logic [PayW-1:0]         pay;
  } beat_t;

  typedef enum logic [2:0] {
    StIdle,  // waiting for a result
    StInfo,  // info beat
    StCode,  // code RAM reads
    StTop,  // HLIT, HDIST, HCLEN
    StCl,  // code-length code lengths, four an item
    StRle,  // run-length RAM reads
    StFlush,  // last header beat
    StDone  // result released
  } state_e;

  state_e                                state_q;
  state_e                                state_d;
  logic   [              WordW-1:0]      word_q;
  logic   [             ClSymW-1:0]      clpos_q;
  logic   [            RleIdxW-1:0]      rle_q;
  logic                                  code_pend_q;  // code read returns this cycle
  logic                                  rle_pend_q;  // run-length read returns this cycle
  logic                                  room;
  logic   [$clog2(FifoDepth+1)-1:0]      fifo_level;
  logic                                  fifo_wr_valid;
  logic                                  fifo_wr_ready;
  beat_t                                 fifo_wr_data;
  logic                                  fifo_rd_valid;
  beat_t                                 fifo_rd_data;
  logic   [               AccW-1:0]      acc_q;
  logic   [                    5:0]      acc_n_q;
  logic                                  item_valid;
  logic   [              ItemW-1:0]      item_bits;
  logic   [                    4:0]      item_n;
  logic   [               AccW-1:0]      acc_sum;
  logic   [                    6:0]      acc_n_sum;
  logic                                  pack_beat;
  logic                                  flush_beat;
  logic   [             ClSyms-1:0][2:0] cl_len_perm;
  logic   [                    2:0]      rle_len;
  logic   [                    2:0]      rle_extra_n;

  // Room for one more beat, counting a beat still to come from a read issued last cycle.
  assign room = (32'(fifo_level) + 32'(code_pend_q) + 32'(rle_pend_q)) < FifoDepth;

  // Code-length code lengths in transmission order.
  always_comb begin
    for (int unsigned p = 0; p < ClSyms; p++) cl_len_perm[p] = in_res_i.cl_len[cl_order(p)];
  end

  // Header items: the fixed fields, four code-length code lengths, or a run-length symbol.
  always_comb begin
    item_valid = 1'b0;
    item_bits = '0;
    item_n = '0;
    rle_len = in_res_i.cl_len[rle_rd_sym_i];
    rle_extra_n = (rle_rd_sym_i == ClSymW'(16)) ? 3'd2 :
                  (rle_rd_sym_i == ClSymW'(17)) ? 3'd3 :
                  (rle_rd_sym_i == ClSymW'(18)) ? 3'd7 : 3'd0;
    if (rle_pend_q) begin
      item_valid = 1'b1;
      item_bits  = ItemW'(in_res_i.cl_code_rev[rle_rd_sym_i]) | (ItemW'(rle_rd_extra_i) << rle_len);
      item_n     = 5'(rle_len) + 5'(rle_extra_n);
    end else if (state_q == StTop && room) begin
      item_valid = 1'b1;
      item_bits = ItemW'({
        4'(in_res_i.ncl - ClSymW'(4)), 5'(in_res_i.ndist - BinW'(1)), 5'(in_res_i.nlit - BinW'(257))
      });
      item_n = 5'd14;
    end else if (state_q == StCl && room) begin
      item_valid = 1'b1;
      for (int unsigned k = 0; k < 4; k++) begin
        if (32'(clpos_q) + k < 32'(in_res_i.ncl)) begin
          item_bits = item_bits | (ItemW'(cl_len_perm[32'(clpos_q)+k]) << (3 * k));
          item_n    = item_n + 5'd3;
        end
      end
    end
  end

  // Packer: a beat of 32 bits when more than 32 are held; the flush sends the rest.
  always_comb begin
    acc_sum    = acc_q | (AccW'(item_bits) << acc_n_q);
    acc_n_sum  = 7'(acc_n_q) + 7'(item_n);
    pack_beat  = item_valid && (acc_n_sum > 7'd32);
    flush_beat = (state_q == StFlush) && !rle_pend_q && room;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      acc_q   <= '0;
      acc_n_q <= '0;
    end else if (item_valid) begin
      acc_q   <= pack_beat ? (acc_sum >> 32) : acc_sum;
      acc_n_q <= pack_beat ? 6'(acc_n_sum - 7'd32) : 6'(acc_n_sum);
    end
  end

  // Beats into the FIFO: info, a code word, or a header beat.
  always_comb begin
    fifo_wr_valid     = 1'b0;
    fifo_wr_data      = '0;
    fifo_wr_data.lane = in_res_i.lane;
    if (state_q == StInfo && room) begin
      fifo_wr_valid          = 1'b1;
      fifo_wr_data.kind      = amp_pkg::HtabInfo;
      fifo_wr_data.last      = (in_res_i.choice != amp_pkg::HuffDynamic);
      fifo_wr_data.pay[39:0] = {in_res_i.choice, in_res_i.cost};
    end else if (code_pend_q) begin
      fifo_wr_valid     = 1'b1;
      fifo_wr_data.kind = amp_pkg::HtabCode;
      fifo_wr_data.pay  = code_rd_data_i;
    end else if (pack_beat) begin
      fifo_wr_valid          = 1'b1;
      fifo_wr_data.kind      = amp_pkg::HtabHdr;
      fifo_wr_data.pay[37:0] = {6'd32, acc_sum[31:0]};
    end else if (flush_beat) begin
      fifo_wr_valid          = 1'b1;
      fifo_wr_data.kind      = amp_pkg::HtabHdr;
      fifo_wr_data.last      = 1'b1;
      fifo_wr_data.pay[37:0] = {acc_n_q, acc_q[31:0]};
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: if (in_valid_i) state_d = StInfo;
      StInfo: if (room) state_d = (in_res_i.choice == amp_pkg::HuffDynamic) ? StCode : StDone;
      StCode: if (room && word_q == WordW'(NumWords - 1)) state_d = StTop;
      StTop: if (room) state_d = StCl;
      StCl: if (room && 32'(clpos_q) + 4 >= 32'(in_res_i.ncl)) state_d = StRle;
      StRle:
      if (in_res_i.rle_count == '0 || (room && rle_q == in_res_i.rle_count - 1'b1))
        state_d = StFlush;
      StFlush: if (flush_beat) state_d = StDone;
      StDone: state_d = StIdle;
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
      word_q  <= '0;
      clpos_q <= '0;
      rle_q   <= '0;
    end else begin
      if (code_rd_en_o) word_q <= word_q + 1'b1;
      if (state_q == StCl && room) clpos_q <= clpos_q + ClSymW'(4);
      if (rle_rd_en_o) rle_q <= rle_q + 1'b1;
    end
  end

  assign code_rd_en_o   = (state_q == StCode) && room;
  assign code_rd_addr_o = word_q;
  assign rle_rd_en_o    = (state_q == StRle) && room && (in_res_i.rle_count != '0);
  assign rle_rd_idx_o   = rle_q;

  amp_fifo_sync #(
      .Width($bits(beat_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(fifo_wr_valid),
      .wr_ready_o(fifo_wr_ready),
      .wr_data_i (fifo_wr_data),
      .rd_valid_o(fifo_rd_valid),
      .rd_ready_i(out_ready_i),
      .rd_data_o (fifo_rd_data),
      .level_o   (fifo_level)
  );

  // Head of the FIFO, decoded by kind (fields of other kinds read as zero).
  always_comb begin
    out_valid_o     = fifo_rd_valid;
    out_lane_o      = fifo_rd_data.lane;
    out_kind_o      = fifo_rd_data.kind;
    out_last_o      = fifo_rd_data.last;
    out_choice_o    = amp_pkg::HuffStored;
    out_cost_o      = '0;
    out_hdr_bits_o  = '0;
    out_hdr_nbits_o = '0;
    out_code_rev_o  = '0;
    out_code_len_o  = '0;
    if (fifo_rd_data.kind == amp_pkg::HtabInfo) begin
      out_choice_o = amp_pkg::amp_huff_e'(fifo_rd_data.pay[39:32]);
      out_cost_o   = fifo_rd_data.pay[31:0];
    end
    if (fifo_rd_data.kind == amp_pkg::HtabHdr) begin
      out_hdr_bits_o  = fifo_rd_data.pay[31:0];
      out_hdr_nbits_o = fifo_rd_data.pay[37:32];
    end
    if (fifo_rd_data.kind == amp_pkg::HtabCode) begin
      for (int unsigned k = 0; k < K; k++) begin
        {out_code_rev_o[k], out_code_len_o[k]} = fifo_rd_data.pay[k*(CodeW+LenW)+:CodeW+LenW];
      end
    end
  end

  logic unused_fifo_ready;
  assign unused_fifo_ready = fifo_wr_ready;

  assign in_ready_o        = (state_q == StDone);
  assign busy_o            = (state_q != StIdle) || fifo_rd_valid;

endmodule
