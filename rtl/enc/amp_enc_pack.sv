// amp_enc_pack: bit accumulator and output beats of the encoder.
// Function: appends each merged group (GrpW bits, length in_len_i) to the bits held, after
//   rounding the fill level up to a byte boundary when in_align_i is set, and sends the low
//   DataW bits as an output beat while more than DataW bits are held: a group of up to
//   GrpW <= 2 * DataW bits yields 0, 1 or 2 beats. A group with in_flush_i (it carries no bits)
//   ends the stream: the held bits, rounded up to whole bytes, leave as the beat with
//   out_last_o, and the accumulator empties. Between groups 1 to DataW bits are held (0 only
//   before the first group and after a flush); bits above the fill level are always zero, so
//   alignment pads with zeros.
// Pipeline: P0 position (the fill-level loop: alignment, add, beat count; a 10-bit add);
//   P1 and P2 shift the group to its position (by the low 5 bits, then by multiples of 32);
//   P3 joins it to the held bits and writes 0 to 2 beats into the output FIFO.
// Output FIFO: two banks of BankDepth beats; beats go to the banks alternately and are read
//   alternately, so two beats can be written in one cycle and one read.
// Latency: a group's beats are at out_valid_o 4 cycles after the group (P0 .. P3, then
//   first-word fall-through).
// Handshakes: out_valid_o/out_ready_i AXI-style. adv_o (pipeline enable of the whole encoder)
//   is high while each bank has room for one beat, so the beats written under adv_o always
//   find room; it is a function of registered levels only.
module amp_enc_pack #(
    parameter int unsigned GrpW  = 384,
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
  localparam int unsigned SumW = $clog2(DataW + GrpW + 1);
  localparam int unsigned LowW = GrpW + 31;
  localparam int unsigned SpanW = DataW + GrpW;
  localparam int unsigned CombW = 3 * DataW;
  localparam int unsigned HighW = FillW - 5;
  localparam int unsigned BankDepth = 2;
  localparam int unsigned BankLevelW = $clog2(BankDepth + 1);
  localparam int unsigned BeatW = DataW + BytesW + 1;

  if (GrpW > 2 * DataW || (DataW % 32) != 0) begin : gen_check_width
    $fatal(1, "amp_enc_pack: GrpW must not exceed 2 * DataW, DataW must be whole words");
  end

  // ---------------------------------------------------------------------------------------------
  // P0: position. The fill level is the only loop of the packer.
  // ---------------------------------------------------------------------------------------------
  logic [FillW-1:0] fill_q;
  logic [FillW-1:0] fill_d;
  logic [FillW-1:0] start;
  logic [ SumW-1:0] total;
  logic [      1:0] nbeats;
  logic             step;

  always_comb begin
    start = fill_q;
    if (in_align_i && (fill_q[2:0] != 3'b000)) start = {fill_q[FillW-1:3] + 1'b1, 3'b000};
    total = SumW'(start) + SumW'(in_len_i);
    if (in_flush_i) begin
      nbeats = 2'd1;
      fill_d = '0;
    end else if (total > SumW'(2 * DataW)) begin
      nbeats = 2'd2;
      fill_d = FillW'(total - SumW'(2 * DataW));
    end else if (total > SumW'(DataW)) begin
      nbeats = 2'd1;
      fill_d = FillW'(total - SumW'(DataW));
    end else begin
      nbeats = 2'd0;
      fill_d = FillW'(total);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (step) begin
      fill_q <= fill_d;
    end
  end

  logic             p0_valid_q;
  logic [ GrpW-1:0] p0_bits_q;
  logic [FillW-1:0] p0_start_q;
  logic [      1:0] p0_nbeats_q;
  logic             p0_keep_q;
  logic             p0_flush_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
    end else if (adv_o) begin
      p0_valid_q <= in_valid_i;
    end
  end

  // keep: bits are held before this group (the accumulator register is ignored otherwise).
  always_ff @(posedge clk_i) begin
    if (adv_o) begin
      p0_bits_q   <= in_bits_i;
      p0_start_q  <= start;
      p0_nbeats_q <= nbeats;
      p0_keep_q   <= (fill_q != '0);
      p0_flush_q  <= in_flush_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P1: shift by the start position's low 5 bits
  // ---------------------------------------------------------------------------------------------
  logic             p1_valid_q;
  logic [ LowW-1:0] p1_bits_q;
  logic [HighW-1:0] p1_high_q;
  logic [FillW-1:0] p1_start_q;
  logic [      1:0] p1_nbeats_q;
  logic             p1_keep_q;
  logic             p1_flush_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (adv_o) begin
      p1_valid_q <= p0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_o) begin
      p1_bits_q   <= LowW'(p0_bits_q) << p0_start_q[4:0];
      p1_high_q   <= p0_start_q[FillW-1:5];
      p1_start_q  <= p0_start_q;
      p1_nbeats_q <= p0_nbeats_q;
      p1_keep_q   <= p0_keep_q;
      p1_flush_q  <= p0_flush_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P2: shift by multiples of 32 bits
  // ---------------------------------------------------------------------------------------------
  logic             p2_valid_q;
  logic [SpanW-1:0] p2_bits_q;
  logic [FillW-1:0] p2_start_q;
  logic [      1:0] p2_nbeats_q;
  logic             p2_keep_q;
  logic             p2_flush_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else if (adv_o) begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_o) begin
      p2_bits_q   <= SpanW'(p1_bits_q) << {p1_high_q, 5'b00000};
      p2_start_q  <= p1_start_q;
      p2_nbeats_q <= p1_nbeats_q;
      p2_keep_q   <= p1_keep_q;
      p2_flush_q  <= p1_flush_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P3: join and emit. The group's bits start at or above the fill level of the held bits.
  // ---------------------------------------------------------------------------------------------
  logic [ DataW-1:0] acc_q;
  logic [ DataW-1:0] acc_d;
  logic [ CombW-1:0] comb;
  logic [ BeatW-1:0] beat0;
  logic [ BeatW-1:0] beat1;
  logic [BytesW-1:0] flush_bytes;

  assign step = adv_o && in_valid_i;

  always_comb begin
    comb = CombW'(p2_bits_q);
    if (p2_keep_q) comb = comb | CombW'(acc_q);
    unique case (p2_nbeats_q)
      2'd1:    acc_d = comb[2*DataW-1:DataW];
      2'd2:    acc_d = comb[3*DataW-1:2*DataW];
      default: acc_d = comb[DataW-1:0];
    endcase
    // The flush group starts byte aligned and carries no bits: its start is the stream end.
    flush_bytes = BytesW'(p2_start_q >> 3);
    beat0 = {p2_flush_q, p2_flush_q ? flush_bytes : BytesW'(DataW / 8), comb[DataW-1:0]};
    beat1 = {1'b0, BytesW'(DataW / 8), comb[2*DataW-1:DataW]};
  end

  always_ff @(posedge clk_i) begin
    if (adv_o && p2_valid_q) acc_q <= acc_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Output FIFO banks
  // ---------------------------------------------------------------------------------------------
  logic                       wsel_q;
  logic                       rsel_q;
  logic [1:0]                 bank_we;
  logic [1:0][     BeatW-1:0] bank_wdata;
  logic [1:0]                 bank_valid;
  logic [1:0]                 bank_re;
  logic [1:0][     BeatW-1:0] bank_rdata;
  logic [1:0][BankLevelW-1:0] bank_level;
  logic [1:0]                 unused_bank_ready;
  logic                       emit0;
  logic                       emit1;

  always_comb begin
    adv_o = (bank_level[0] < BankLevelW'(BankDepth)) && (bank_level[1] < BankLevelW'(BankDepth));
    emit0 = adv_o && p2_valid_q && (p2_nbeats_q != 2'd0);
    emit1 = adv_o && p2_valid_q && (p2_nbeats_q == 2'd2);
    // Beat 0 goes to bank wsel_q, beat 1 to the other; reads take bank rsel_q.
    bank_we[0] = wsel_q ? emit1 : emit0;
    bank_we[1] = wsel_q ? emit0 : emit1;
    bank_wdata[0] = wsel_q ? beat1 : beat0;
    bank_wdata[1] = wsel_q ? beat0 : beat1;
    bank_re[0] = !rsel_q && out_ready_i;
    bank_re[1] = rsel_q && out_ready_i;
    out_valid_o = rsel_q ? bank_valid[1] : bank_valid[0];
    {out_last_o, out_bytes_o, out_data_o} = rsel_q ? bank_rdata[1] : bank_rdata[0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wsel_q <= 1'b0;
      rsel_q <= 1'b0;
    end else begin
      if (emit0 && !emit1) wsel_q <= !wsel_q;
      if (out_valid_o && out_ready_i) rsel_q <= !rsel_q;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    amp_fifo_sync #(
        .Width(BeatW),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .wr_valid_i(bank_we[b]),
        .wr_ready_o(unused_bank_ready[b]),
        .wr_data_i (bank_wdata[b]),
        .rd_valid_o(bank_valid[b]),
        .rd_ready_i(bank_re[b]),
        .rd_data_o (bank_rdata[b]),
        .level_o   (bank_level[b])
    );
  end

endmodule
