// amp_zstd_wr_ck: record checksum of a Zstandard job after a destination write error.
// Function: checksum_o is that of the last frame whose content is complete within the bytes
//   before the first failed burst (doc/descriptors.rst, "First error"), 0x51D8E999 if none is.
//   That count is 0 or a burst boundary (output offset k * B - dst_off_i, B = 8 beats,
//   k >= 1), so of the frames that end in one burst only the last matters. A finished frame
//   (upd_i; end_i, the lane's pushed count; value_i) replaces the newest entry when it ends in
//   the same burst, else becomes the newest and the previous one enters a FIFO. Entries leave
//   in order into checksum_o once acked_i (bytes answered OKAY; it stops at the first error
//   response) reaches their end; the newest leaving takes the older ones with it.
// Bound (doc/units/inflate_lane.rst, "Zstandard checksum after a write error"): bursts not yet
//   taken that hold a frame end are at most MaxWrOut awaiting B, 5 before their grant and 3
//   answered, not yet taken: MaxWrOut + 8, below the MaxWrOut + 10 held (FIFO of
//   MaxWrOut + 8, head, newest). So the FIFO is found full only once responses have stopped;
//   the newest entry is then dropped, harmlessly: it ends past acked_i, which no longer grows
//   in the job. No entry leaves before acked_i reaches its end.
// Latency: a frame is placed 3 cycles after upd_i; an entry leaves the cycle after acked_i
//   reaches its end (a FIFO entry one cycle more), one a cycle.
// Handshakes: none. clear_i (job start; dst_off_i valid) empties the unit; open_i low (the
//   job's write not yet accepted) holds every entry; busy_o while a frame is placed or one due.
module amp_zstd_wr_ck #(
    parameter  int unsigned DataW    = 256,
    // Write bursts the write DMA keeps awaiting their response (all requesters)
    parameter  int unsigned MaxWrOut = amp_cfg_pkg::max_wr_outstanding(amp_cfg_pkg::ConfigServer),
    // Byte offset in an 8-beat burst block
    localparam int unsigned BlkW     = $clog2(amp_cfg_pkg::AxiMaxBurstBeats * DataW / 8)
) (
    // Clock and synchronous active-low reset
    input  logic            clk_i,
    input  logic            rst_ni,
    // Job start: the destination's byte offset in its burst block
    input  logic            clear_i,
    input  logic [BlkW-1:0] dst_off_i,
    // A frame's content complete: its end in the output and its checksum
    input  logic            upd_i,
    input  logic [    31:0] end_i,
    input  logic [    31:0] value_i,
    // Destination bytes answered OKAY (a register), valid while open_i
    input  logic            open_i,
    input  logic [    31:0] acked_i,
    // Checksum of the last frame that ends within the acknowledged bytes; a frame or one due
    output logic [    31:0] checksum_o,
    output logic            busy_o
);

  // The low 32 bits of XXH64 (seed 0) of no bytes: no frame complete. A frame of no content
  // has the same checksum, so a frame that ends at offset 0 (key 1 when dst_off_i is not 0,
  // beside the first burst's frames) never needs an entry of its own.
  localparam logic [31:0] XxhEmpty = 32'h51D8_E999;
  localparam int unsigned BurstBytes = amp_cfg_pkg::AxiMaxBurstBeats * DataW / 8;
  localparam int unsigned OfsW = BlkW + 1;
  // Burst key of an end e: ceil((e + dst_off) / B), the bursts to be answered before e
  localparam int unsigned SumW = 33;
  localparam int unsigned KeyW = SumW - BlkW;
  localparam int unsigned Depth = MaxWrOut + 8;
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned EntryW = 64;

  if (BurstBytes != (1 << BlkW)) begin : gen_check_burst
    $fatal(1, "amp_zstd_wr_ck: an 8-beat burst block must be a power of two bytes");
  end
  if (MaxWrOut < 1) begin : gen_check_out
    $fatal(1, "amp_zstd_wr_ck: MaxWrOut must be at least 1");
  end

  logic [  OfsW-1:0] key_ofs_q;
  logic              s1_valid_q;
  logic [      31:0] s1_end_q;
  logic [      31:0] s1_value_q;
  logic [  SumW-1:0] s1_sum;
  logic              unused_sum_lo;
  logic              s2_valid_q;
  logic [  KeyW-1:0] s2_key_q;
  logic [      31:0] s2_end_q;
  logic [      31:0] s2_value_q;
  logic              nw_valid_q;
  logic [  KeyW-1:0] nw_key_q;
  logic [      31:0] nw_end_q;
  logic [      31:0] nw_value_q;
  logic              same;
  logic              nw_take;
  logic              push_req;
  logic              ff_push;
  logic              ff_valid;
  logic              ff_full;
  logic              ff_pop;
  logic              unused_ff_wready;
  logic [EntryW-1:0] ff_rdata;
  logic [LevelW-1:0] ff_level;
  logic              hd_valid_q;
  logic [      31:0] hd_end_q;
  logic [      31:0] hd_value_q;
  logic              hd_take;
  logic [      31:0] ck_q;

  // ---------------------------------------------------------------------------------------------
  // Place: the frame is registered (S1), its burst key computed from registers (S2), then
  // compared with the newest entry's (a register), so each stage holds one 33-bit add or
  // compare. Keys only grow with the ends, so a key that differs is a later burst.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (clear_i) key_ofs_q <= OfsW'(BurstBytes - 1) + OfsW'(dst_off_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= upd_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_i) begin
      s1_end_q   <= end_i;
      s1_value_q <= value_i;
    end
  end

  assign s1_sum = SumW'(s1_end_q) + SumW'(key_ofs_q);
  // The offset in the block does not enter the key
  assign unused_sum_lo = ^s1_sum[BlkW-1:0];

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_key_q   <= s1_sum[SumW-1:BlkW];
      s2_end_q   <= s1_end_q;
      s2_value_q <= s1_value_q;
    end
  end

  // The newest entry leaves when acked_i reaches its end: every older entry ends at or before
  // it, so they leave with it (the FIFO and the head are emptied). A frame placed in that
  // cycle becomes the newest whatever its key. Otherwise a frame in another burst pushes the
  // newest into the FIFO; at a full FIFO (responses stopped, see above) that entry is dropped.
  always_comb begin
    nw_take  = open_i && nw_valid_q && (nw_end_q <= acked_i);
    same     = nw_valid_q && (s2_key_q == nw_key_q);
    push_req = s2_valid_q && nw_valid_q && !same && !nw_take;
    ff_full  = (ff_level == LevelW'(Depth));
    ff_push  = push_req && !ff_full;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      nw_valid_q <= 1'b0;
    end else if (s2_valid_q) begin
      nw_valid_q <= 1'b1;
    end else if (nw_take) begin
      nw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      nw_key_q   <= s2_key_q;
      nw_end_q   <= s2_end_q;
      nw_value_q <= s2_value_q;
    end
  end

  amp_fifo_sync #(
      .Width(EntryW),
      .Depth(Depth)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni && !clear_i && !nw_take),
      .wr_valid_i(ff_push),
      .wr_ready_o(unused_ff_wready),
      .wr_data_i ({nw_end_q, nw_value_q}),
      .rd_valid_o(ff_valid),
      .rd_ready_i(ff_pop),
      .rd_data_o (ff_rdata),
      .level_o   (ff_level)
  );

  // ---------------------------------------------------------------------------------------------
  // Head: the oldest entry, moved out of the FIFO into registers so that its compare with
  // acked_i starts at registers; refilled in the cycle it leaves (one a cycle). The newest
  // leaving in the same cycle takes precedence (it empties the head and the FIFO).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    hd_take = open_i && hd_valid_q && (hd_end_q <= acked_i);
    ff_pop  = ff_valid && (!hd_valid_q || hd_take);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || nw_take) begin
      hd_valid_q <= 1'b0;
    end else if (ff_pop) begin
      hd_valid_q <= 1'b1;
    end else if (hd_take) begin
      hd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ff_pop) begin
      hd_end_q   <= ff_rdata[EntryW-1-:32];
      hd_value_q <= ff_rdata[31:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      ck_q <= XxhEmpty;
    end else if (nw_take) begin
      ck_q <= nw_value_q;
    end else if (hd_take) begin
      ck_q <= hd_value_q;
    end
  end

  assign checksum_o = ck_q;
  // A frame being placed, an entry due, or the head being refilled
  assign busy_o = s1_valid_q || s2_valid_q || nw_take || hd_take || (ff_valid && !hd_valid_q);

endmodule
