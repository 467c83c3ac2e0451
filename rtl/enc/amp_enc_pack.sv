// amp_enc_pack: bit accumulator and output beats of the encoder.
// Function: appends each merged group (GrpW bits, length in_len_i) at the fill level, after
//   rounding the fill level up to a byte boundary when in_align_i is set. When more than DataW
//   bits are held, the low DataW bits leave as one output beat. A group with in_flush_i (it
//   carries no bits) ends the stream: the held bits, rounded up to whole bytes, leave as the
//   beat with out_last_o, and the accumulator empties. Bits above the fill level are always
//   zero, so alignment pads with zeros; when the fill level is 0 the register is ignored.
// Invariant: between groups 0 to DataW bits are held and a group has at most GrpW <= DataW
//   bits, so one group yields at most one beat, and a flush beat is never longer than DataW.
// Latency: the beat of a group is at out_valid_o 1 cycle after the group (FIFO write, then
//   first-word fall-through).
// Handshakes: out_valid_o/out_ready_i AXI-style from a four-entry FIFO. adv_o (pipeline
//   enable of the whole encoder) is high while the FIFO holds at most two beats, so the beat
//   written under adv_o always finds room.
module amp_enc_pack #(
    parameter int unsigned GrpW  = 256,
    parameter int unsigned DataW = 256
) (
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Pipeline enable
    output logic                            adv_o,
    // Merged group
    input  logic                            in_valid_i,
    input  logic [                GrpW-1:0] in_bits_i,
    input  logic [amp_enc_pkg::GrpLenW-1:0] in_len_i,
    input  logic                            in_align_i,
    input  logic                            in_flush_i,
    // Output beats, bytes packed from bit 0
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output logic [               DataW-1:0] out_data_o,
    output logic [   $clog2(DataW/8+1)-1:0] out_bytes_o,
    output logic                            out_last_o
);

  localparam int unsigned BytesW = $clog2(DataW / 8 + 1);
  localparam int unsigned FillW = $clog2(DataW + 1);
  localparam int unsigned SumW = FillW + 1;
  localparam int unsigned CombW = 2 * DataW;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoW = DataW + BytesW + 1;
  localparam int unsigned LevelW = $clog2(FifoDepth + 1);

  if (GrpW > DataW || (DataW % 8) != 0) begin : gen_check_width
    $fatal(1, "amp_enc_pack: GrpW must not exceed DataW, DataW must be whole bytes");
  end

  logic [ DataW-1:0] acc_q;
  logic [ DataW-1:0] acc_d;
  logic [ FillW-1:0] fill_q;
  logic [ FillW-1:0] fill_d;
  logic [ FillW-1:0] fill_aligned;
  logic [  SumW-1:0] total;
  logic [  SumW-1:0] total_round;
  logic [ CombW-1:0] comb;
  logic              emit;
  logic [ FifoW-1:0] beat;
  logic [LevelW-1:0] fifo_level;
  logic              unused_fifo_ready;
  logic              step;

  always_comb begin
    adv_o = (fifo_level < LevelW'(FifoDepth - 1));
    step  = adv_o && in_valid_i;
  end

  // Alignment rounds the fill level up to a multiple of 8 (at most DataW, a multiple of 8).
  always_comb begin
    fill_aligned = fill_q;
    if (in_align_i && (fill_q[2:0] != 3'b000)) begin
      fill_aligned = {fill_q[FillW-1:3] + 1'b1, 3'b000};
    end
  end

  // The group joins the held bits; the register counts only below the fill level.
  always_comb begin
    comb        = (fill_q == '0) ? '0 : CombW'(acc_q);
    comb        = comb | (CombW'(in_bits_i) << fill_aligned);
    total       = SumW'(fill_aligned) + SumW'(in_len_i);
    total_round = {total[SumW-1:3] + (total[2:0] != 3'b000), 3'b000};
  end

  // Output decision and next accumulator state.
  always_comb begin
    emit   = in_flush_i || (total > SumW'(DataW));
    acc_d  = comb[DataW-1:0];
    fill_d = FillW'(total);
    if (in_flush_i) begin
      fill_d = '0;
    end else if (emit) begin
      acc_d  = comb[CombW-1:DataW];
      fill_d = FillW'(total - SumW'(DataW));
    end
  end

  always_comb begin
    beat = {in_flush_i, BytesW'(DataW / 8), comb[DataW-1:0]};
    if (in_flush_i) beat[FifoW-2-:BytesW] = BytesW'(total_round >> 3);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (step) begin
      fill_q <= fill_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) acc_q <= acc_d;
  end

  // The FIFO is written only under adv_o (level at most two), so its write ready is not needed.
  amp_fifo_sync #(
      .Width(FifoW),
      .Depth(FifoDepth)
  ) u_out_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(step && emit),
      .wr_ready_o(unused_fifo_ready),
      .wr_data_i (beat),
      .rd_valid_o(out_valid_o),
      .rd_ready_i(out_ready_i),
      .rd_data_o ({out_last_o, out_bytes_o, out_data_o}),
      .level_o   (fifo_level)
  );

endmodule
