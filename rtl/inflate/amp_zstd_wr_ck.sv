// amp_zstd_wr_ck: record checksum of a Zstandard job after a destination write error.
// Function: the record's checksum is that of the last frame whose content was complete; after a
//   write error it must be complete in the bytes before the first failed burst. Each frame's
//   end (output offset, from the lane's pushed count) and its checksum enter a FIFO of Depth
//   entries when the frame walk finishes the frame; the head leaves into checksum_o once the
//   write DMA has acknowledged the destination up to its end (acked_i, bytes answered OKAY;
//   it stops at the first error response). checksum_o is thus the checksum of the last frame
//   that ends at or before the acknowledged bytes. A frame that finds the FIFO full pushes the
//   head out unconfirmed (then checksum_o may name a frame that ends past a later failed
//   burst: only when more than Depth frames end within one write round trip).
// Latency: a head leaves one cycle after its end is acknowledged, one a cycle.
// Handshakes: none. clear_i (job start) empties the FIFO; open_i low (the job's write command
//   not yet accepted: acked_i is the previous command's) holds the heads; busy_o while a head
//   is due.
module amp_zstd_wr_ck #(
    parameter int unsigned Depth = 4
) (
    // Clock and synchronous active-low reset
    input  logic        clk_i,
    input  logic        rst_ni,
    // Job start
    input  logic        clear_i,
    // A frame's content complete: its end in the output and its checksum
    input  logic        upd_i,
    input  logic [31:0] end_i,
    input  logic [31:0] value_i,
    // Destination bytes acknowledged OKAY, valid while open_i
    input  logic        open_i,
    input  logic [31:0] acked_i,
    // Checksum of the last frame that ends within the acknowledged bytes; a head due
    output logic [31:0] checksum_o,
    output logic        busy_o
);

  // The low 32 bits of XXH64 (seed 0) of no bytes: no frame complete
  localparam logic [31:0] XxhEmpty = 32'h51D8_E999;
  localparam int unsigned EntryW = 64;

  logic                       ff_valid;
  logic                       ff_full;
  logic                       ff_pop;
  logic                       unused_ff_wready;
  logic [         EntryW-1:0] ff_rdata;
  logic [$clog2(Depth+1)-1:0] ff_level;
  logic [               31:0] head_end;
  logic [               31:0] head_value;
  logic                       head_acked;
  logic [               31:0] ck_q;

  always_comb begin
    head_end   = ff_rdata[EntryW-1-:32];
    head_value = ff_rdata[31:0];
    head_acked = open_i && (head_end <= acked_i);
    ff_full    = (ff_level == ($clog2(Depth + 1))'(Depth));
    // A push into a full FIFO takes the head out in the same cycle (amp_fifo_sync then has room)
    ff_pop     = ff_valid && (head_acked || (upd_i && ff_full));
  end

  amp_fifo_sync #(
      .Width(EntryW),
      .Depth(Depth)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni && !clear_i),
      .wr_valid_i(upd_i),
      .wr_ready_o(unused_ff_wready),
      .wr_data_i ({end_i, value_i}),
      .rd_valid_o(ff_valid),
      .rd_ready_i(ff_pop),
      .rd_data_o (ff_rdata),
      .level_o   (ff_level)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      ck_q <= XxhEmpty;
    end else if (ff_pop) begin
      ck_q <= head_value;
    end
  end

  assign checksum_o = ck_q;
  assign busy_o     = ff_valid && head_acked;

endmodule
