// amp_enc_tab: dynamic code tables and header buffer of the encoder.
// Function: takes the Huffman table builder's results on `htab` (amp_htab_if beats: HtabInfo,
//   then for a dynamic block HtabCode and HtabHdr). Each result's choice goes to a two-entry
//   FIFO for the sequencer. The codes of a dynamic block are written into one of two table
//   sets (set s = the s-th dynamic block mod 2), so that the next block's codes load while the
//   current block is coded: literals 0..255 into W copies of a 128 x 64 amp_ram_2p (one copy
//   per token slot; rows {set, literal[7:2]}, four 16-bit entries a row, amp_enc_pkg entry
//   form), bins 256..285 and the distance bins into flops. The header bits are collected into
//   rows of W 32-bit fields in a FIFO that holds one whole header.
// Set protocol: a set is loaded only while free; it becomes full after its last code beat and
//   free again on rel_i, which the pipeline raises once the block's last table read is done.
// Window: win_rd_en_i reads row win_rd_addr_i of literal copy 0 (on lit_rd_row_o[0]) in a
//   cycle without lit_rd_en_i; ld_set_o is the set being loaded next (the other one was loaded
//   last).
// Latency: a table set is full 1 cycle after its last HtabCode beat; a header row is at
//   hdr_valid_o 1 cycle after its last beat. RAM read data 1 cycle after lit_rd_en_i.
// Throughput: one HtabCode beat every K/4 cycles for literal beats (one RAM row a cycle),
//   one a cycle otherwise; one HtabInfo or HtabHdr beat a cycle.
// Handshakes: htab, info_*, hdr_* are AXI-style; rel_i is a one-cycle pulse.
module amp_enc_tab #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W      = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW = $clog2(W + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // Builder results for this lane
           amp_htab_if.dst                                                 htab,
    // Block codings to the sequencer, in block order
    output logic                                                           info_valid_o,
    input  logic                                                           info_ready_i,
    output amp_pkg::amp_huff_e                                             info_choice_o,
    // Header rows to the sequencer: W fields of 32 bits, the row's last field of a header
    // (hdr_end_o) has hdr_last_nbits_o bits
    output logic                                                           hdr_valid_o,
    input  logic                                                           hdr_ready_i,
    output logic               [     W-1:0][                   31:0]       hdr_bits_o,
    output logic               [CountW-1:0]                                hdr_count_o,
    output logic                                                           hdr_end_o,
    output logic               [       5:0]                                hdr_last_nbits_o,
    // Table sets: full flags, release
    output logic               [       1:0]                                set_full_o,
    input  logic                                                           rel_i,
    input  logic                                                           rel_set_i,
    // Literal tables, one read port per slot: address {set, literal[7:2]}
    input  logic                                                           lit_rd_en_i,
    input  logic               [     W-1:0][                    6:0]       lit_rd_addr_i,
    output logic               [     W-1:0][                   63:0]       lit_rd_row_o,
    // Code-table window: a read of literal copy 0 while lit_rd_en_i is low; set loaded next
    input  logic                                                           win_rd_en_i,
    input  logic               [       6:0]                                win_rd_addr_i,
    output logic                                                           ld_set_o,
    // Tables of bins 256..285 and of the distance bins, both sets
    output logic               [       1:0][amp_enc_pkg::HiSyms-1:0][15:0] hi_tab_o,
    output logic               [       1:0][amp_enc_pkg::HiSyms-1:0][15:0] dist_tab_o
);

  import amp_pkg::*;
  import amp_enc_pkg::*;

  localparam int unsigned K = amp_cfg_pkg::hist_bins_per_beat(Config);
  localparam int unsigned EntriesPerRow = 64 / EntryW;
  localparam int unsigned RowsPerBeat = K / EntriesPerRow;
  localparam int unsigned PhaseW = (RowsPerBeat > 1) ? $clog2(RowsPerBeat) : 1;
  localparam int unsigned LitBeats = 256 / K;
  localparam int unsigned CodeBeats = (HistBins + K - 1) / K;
  localparam int unsigned BeatW = $clog2(CodeBeats);
  localparam int unsigned RamRows = 128;
  // A header has at most 14 + 19 * 3 + 316 * 7 bits, 72 beats (every length sent alone with a
  // code of at most 7 bits is the longest case: a repeat symbol costs less per length it
  // covers). The FIFO holds 64 beats (a power-of-two row count, so that its array stays within
  // the flow's flop-array limit) and the staging row W more: a whole header in the server
  // configuration; in bring-up the longest headers wait for the sequencer for up to 4 beats.
  localparam int unsigned HdrRows = 64 / W;
  localparam int unsigned HdrRowW = W * 32 + CountW + 1 + 6;
  localparam int unsigned InfoW = $bits(amp_huff_e);

  if (K % EntriesPerRow != 0 || (1 << PhaseW) < RowsPerBeat || 256 % K != 0) begin : gen_check_k
    $fatal(1, "amp_enc_tab: bins a beat must be a multiple of 4 that divides 256");
  end
  if (2 * LitBeats * RowsPerBeat != RamRows) begin : gen_check_rows
    $fatal(1, "amp_enc_tab: two sets of literal rows must fill the 128-row RAM");
  end
  if (LitBeats >= CodeBeats) begin : gen_check_order
    $fatal(1, "amp_enc_tab: flop-table beats must follow the literal beats");
  end

  typedef enum logic [1:0] {
    LdInfo,
    LdCode,
    LdHdr
  } amp_ld_state_e;

  amp_ld_state_e                               state_q;
  amp_ld_state_e                               state_d;
  logic                                        ld_sel_q;
  logic          [                  1:0]       set_full_q;
  logic          [            BeatW-1:0]       beat_q;
  logic          [           PhaseW-1:0]       phase_q;
  logic          [           CountW-1:0]       col_q;
  logic                                        htab_fire;
  logic                                        info_wr_ready;
  logic                                        code_go;
  logic                                        lit_beat;
  logic                                        phase_last;
  logic                                        code_last;
  logic          [                W-1:0][31:0] stg_q;
  logic          [                W-1:0][31:0] row_bits;
  logic                                        row_push;
  logic                                        hdr_fifo_ready;
  logic          [$clog2(HdrRows+1)-1:0]       hdr_level;

  // ---------------------------------------------------------------------------------------------
  // Beat acceptance
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    lit_beat   = (beat_q < BeatW'(LitBeats));
    phase_last = (phase_q == PhaseW'(RowsPerBeat - 1));
    code_last  = (beat_q == BeatW'(CodeBeats - 1));
    code_go    = (state_q == LdCode) && htab.valid && !set_full_q[ld_sel_q];
    unique case (state_q)
      LdInfo:  htab.ready = info_wr_ready;
      LdCode:  htab.ready = !set_full_q[ld_sel_q] && (!lit_beat || phase_last);
      LdHdr:   htab.ready = hdr_fifo_ready;
      default: htab.ready = 1'b0;
    endcase
    htab_fire = htab.valid && htab.ready;
  end

  // A header row leaves for the FIFO when it is full or the header ends; the FIFO has room
  // for a whole header, so its ready is a registered level compare.
  always_comb begin
    hdr_fifo_ready = (hdr_level < ($clog2(HdrRows + 1))'(HdrRows));
    row_push       = (state_q == LdHdr) && htab_fire && (htab.last || (col_q == CountW'(W - 1)));
    row_bits       = stg_q;
    for (int unsigned c = 0; c < W; c++) begin
      if (col_q == CountW'(c)) row_bits[c] = htab.hdr_bits;
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LdInfo: begin
        if (htab_fire && !htab.last && (htab.choice == HuffDynamic)) state_d = LdCode;
      end
      LdCode: begin
        if (htab_fire && code_last) state_d = LdHdr;
      end
      LdHdr: begin
        if (htab_fire && htab.last) state_d = LdInfo;
      end
      default: state_d = LdInfo;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= LdInfo;
      ld_sel_q   <= 1'b0;
      set_full_q <= '0;
      beat_q     <= '0;
      phase_q    <= '0;
      col_q      <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == LdInfo) begin
        beat_q  <= '0;
        phase_q <= '0;
      end else if (code_go) begin
        phase_q <= (lit_beat && !phase_last) ? phase_q + 1'b1 : '0;
        if (htab_fire) beat_q <= beat_q + 1'b1;
      end
      if (state_q == LdCode && htab_fire && code_last) begin
        set_full_q[ld_sel_q] <= 1'b1;
        ld_sel_q             <= !ld_sel_q;
      end
      if (rel_i) set_full_q[rel_set_i] <= 1'b0;
      if (row_push) begin
        col_q <= '0;
      end else if (state_q == LdHdr && htab_fire) begin
        col_q <= col_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LdHdr && htab_fire) stg_q <= row_bits;
  end

  assign set_full_o = set_full_q;

  // ---------------------------------------------------------------------------------------------
  // Block codings
  // ---------------------------------------------------------------------------------------------
  logic [InfoW-1:0] info_data;
  logic [      1:0] unused_info_level;
  logic             unused_cost;

  // The cost is the builder's figure for the coding it chose; the encoder needs only the choice.
  assign unused_cost = ^{htab.cost, htab.kind};

  amp_fifo_sync #(
      .Width(InfoW),
      .Depth(2)
  ) u_info_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i((state_q == LdInfo) && htab.valid),
      .wr_ready_o(info_wr_ready),
      .wr_data_i (htab.choice),
      .rd_valid_o(info_valid_o),
      .rd_ready_i(info_ready_i),
      .rd_data_o (info_data),
      .level_o   (unused_info_level)
  );

  assign info_choice_o = amp_huff_e'(info_data);

  // ---------------------------------------------------------------------------------------------
  // Literal tables: a write register broadcast to the W RAM copies
  // ---------------------------------------------------------------------------------------------
  logic        ram_we_q;
  logic [ 6:0] ram_waddr_q;
  logic [63:0] ram_wdata_q;
  logic [63:0] ram_wdata_d;
  logic        ram_we_d;
  logic [ 5:0] ram_row;

  always_comb begin
    ram_we_d    = code_go && lit_beat;
    ram_row     = 6'(beat_q) * 6'(RowsPerBeat) + 6'(phase_q);
    ram_wdata_d = '0;
    for (int unsigned p = 0; p < RowsPerBeat; p++) begin
      if (phase_q == PhaseW'(p)) begin
        for (int unsigned e = 0; e < EntriesPerRow; e++) begin
          ram_wdata_d[e*EntryW+:EntryW] =
              entry_make(htab.code_rev[p*EntriesPerRow+e], htab.code_len[p*EntriesPerRow+e]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_we_q <= 1'b0;
    end else begin
      ram_we_q <= ram_we_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_we_d) begin
      ram_waddr_q <= {ld_sel_q, ram_row};
      ram_wdata_q <= ram_wdata_d;
    end
  end

  // Read port of each copy: copy 0 also serves the window in cycles without a look-up read.
  logic [W-1:0]      ram_rd_en;
  logic [W-1:0][6:0] ram_rd_addr;

  always_comb begin
    ram_rd_en   = {W{lit_rd_en_i}};
    ram_rd_addr = lit_rd_addr_i;
    if (!lit_rd_en_i && win_rd_en_i) begin
      ram_rd_en[0]   = 1'b1;
      ram_rd_addr[0] = win_rd_addr_i;
    end
  end

  assign ld_set_o = ld_sel_q;

  for (genvar s = 0; s < W; s++) begin : gen_lit_ram
    amp_ram_2p #(
        .Words(RamRows),
        .DataW(64)
    ) u_lit_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd_en[s]),
        .rd_addr_i(ram_rd_addr[s]),
        .rd_data_o(lit_rd_row_o[s]),
        .wr_en_i  (ram_we_q),
        .wr_addr_i(ram_waddr_q),
        .wr_data_i(ram_wdata_q)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Flop tables: entry j of the high table is bin 256 + j, of the distance table bin 286 + j
  // ---------------------------------------------------------------------------------------------
  logic [1:0][HiSyms-1:0][EntryW-1:0] hi_q;
  logic [1:0][HiSyms-1:0][EntryW-1:0] dist_q;

  for (genvar t = 0; t < 2; t++) begin : gen_flop_set
    for (genvar j = 0; j < HiSyms; j++) begin : gen_flop_entry
      localparam int unsigned HiBin = 256 + j;
      localparam int unsigned DistBin = LitLenSyms + j;
      logic              hi_we;
      logic              dist_we;
      logic [EntryW-1:0] hi_e_q;
      logic [EntryW-1:0] dist_e_q;
      assign hi_we   = code_go && htab_fire && (ld_sel_q == t) && (beat_q == BeatW'(HiBin / K));
      assign dist_we = code_go && htab_fire && (ld_sel_q == t) && (beat_q == BeatW'(DistBin / K));
      always_ff @(posedge clk_i) begin
        if (hi_we) hi_e_q <= entry_make(htab.code_rev[HiBin%K], htab.code_len[HiBin%K]);
      end
      always_ff @(posedge clk_i) begin
        if (dist_we) dist_e_q <= entry_make(htab.code_rev[DistBin%K], htab.code_len[DistBin%K]);
      end
      assign hi_q[t][j]   = hi_e_q;
      assign dist_q[t][j] = dist_e_q;
    end
  end

  assign hi_tab_o   = hi_q;
  assign dist_tab_o = dist_q;

  // ---------------------------------------------------------------------------------------------
  // Header rows
  // ---------------------------------------------------------------------------------------------
  logic [HdrRowW-1:0] hdr_wr_data;
  logic [HdrRowW-1:0] hdr_rd_data;
  logic               unused_hdr_wr_ready;

  assign hdr_wr_data = {htab.hdr_nbits, htab.last, CountW'(col_q + 1'b1), row_bits};

  amp_fifo_sync #(
      .Width(HdrRowW),
      .Depth(HdrRows)
  ) u_hdr_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(row_push),
      .wr_ready_o(unused_hdr_wr_ready),
      .wr_data_i (hdr_wr_data),
      .rd_valid_o(hdr_valid_o),
      .rd_ready_i(hdr_ready_i),
      .rd_data_o (hdr_rd_data),
      .level_o   (hdr_level)
  );

  assign {hdr_last_nbits_o, hdr_end_o, hdr_count_o, hdr_bits_o} = hdr_rd_data;

endmodule
