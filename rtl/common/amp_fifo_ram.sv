// amp_fifo_ram: synchronous FIFO with RAM storage and first-word fall-through.
// Function: holds up to Depth entries of Width bits in an amp_ram_2p. The RAM's one-cycle
//   read latency is hidden by a two-entry output buffer (an amp_fifo_sync) that is refilled
//   ahead of use: a RAM read starts whenever the RAM holds an entry and the buffer, counting
//   the read in flight, will have room for it.
// Latency: a word written in cycle n is visible on the read port in cycle n+3 at the
//   earliest (RAM write, RAM read, buffer write); amp_fifo_sync takes one cycle.
// Handshakes: write when wr_valid_i && wr_ready_o, read when rd_valid_o && rd_ready_i.
//   wr_ready_o is high below Depth entries, and at Depth entries when a read happens in the
//   same cycle. One write and one read per cycle are sustained at every level.
// level_o: all entries held (RAM, read in flight and output buffer), registered; at most Depth.
// Ordering: the RAM is read only at entries written in earlier cycles and never at the entry
//   written in the same cycle, so the RAM's read-during-write behaviour does not matter.
module amp_fifo_ram #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    // Clock and synchronous active-low reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Write port
    input  logic                       wr_valid_i,
    output logic                       wr_ready_o,
    input  logic [          Width-1:0] wr_data_i,
    // Read port
    output logic                       rd_valid_o,
    input  logic                       rd_ready_i,
    output logic [          Width-1:0] rd_data_o,
    // Status
    output logic [$clog2(Depth+1)-1:0] level_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);
  localparam int unsigned BufDepth = 2;
  localparam int unsigned BufLevelW = $clog2(BufDepth + 1);

  if (Depth < 2) begin : gen_check_depth
    $fatal(1, "amp_fifo_ram: Depth must be at least 2 (use amp_fifo_sync below that)");
  end
  if (Width < 1) begin : gen_check_width
    $fatal(1, "amp_fifo_ram: Width must be at least 1");
  end

  logic [    AddrW-1:0] wr_addr_q;
  logic [    AddrW-1:0] wr_addr_d;
  logic [    AddrW-1:0] rd_addr_q;
  logic [    AddrW-1:0] rd_addr_d;
  logic [   LevelW-1:0] ram_cnt_q;
  logic [   LevelW-1:0] ram_cnt_d;
  logic [   LevelW-1:0] level_q;
  logic [   LevelW-1:0] level_d;
  logic                 ram_rd_en;
  logic [    Width-1:0] ram_rd_data;
  logic                 rd_inflight_q;
  logic [BufLevelW-1:0] buf_level;
  logic [  BufLevelW:0] buf_used;
  logic                 unused_buf_wr_ready;
  logic                 wr_fire;
  logic                 rd_fire;

  // Write side: the level includes every stage, so the RAM never holds more than Depth.
  always_comb begin
    rd_fire    = rd_valid_o && rd_ready_i;
    wr_ready_o = (level_q != FullLevel) || rd_fire;
    wr_fire    = wr_valid_i && wr_ready_o;
  end

  // Prefetch: after this cycle the buffer holds buf_used - rd_fire words; a read started now
  // lands next cycle, so it may start while that number is below BufDepth.
  always_comb begin
    buf_used  = (BufLevelW + 1)'(buf_level) + (BufLevelW + 1)'(rd_inflight_q);
    ram_rd_en = (ram_cnt_q != '0) && ((buf_used < (BufLevelW + 1)'(BufDepth)) || rd_fire);
  end

  // Address increment with wrap at Depth - 1
  always_comb begin
    wr_addr_d = (wr_addr_q == LastAddr) ? '0 : wr_addr_q + 1'b1;
    rd_addr_d = (rd_addr_q == LastAddr) ? '0 : rd_addr_q + 1'b1;
  end

  // Counts: entries in the RAM, and entries in the whole FIFO
  always_comb begin
    ram_cnt_d = ram_cnt_q;
    if (wr_fire && !ram_rd_en) begin
      ram_cnt_d = ram_cnt_q + 1'b1;
    end else if (ram_rd_en && !wr_fire) begin
      ram_cnt_d = ram_cnt_q - 1'b1;
    end
  end

  always_comb begin
    level_d = level_q;
    if (wr_fire && !rd_fire) begin
      level_d = level_q + 1'b1;
    end else if (rd_fire && !wr_fire) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
    end else if (wr_fire) begin
      wr_addr_q <= wr_addr_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_addr_q <= '0;
    end else if (ram_rd_en) begin
      rd_addr_q <= rd_addr_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_cnt_q     <= '0;
      level_q       <= '0;
      rd_inflight_q <= 1'b0;
    end else begin
      ram_cnt_q     <= ram_cnt_d;
      level_q       <= level_d;
      rd_inflight_q <= ram_rd_en;
    end
  end

  amp_ram_2p #(
      .Words(Depth),
      .DataW(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (wr_fire),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_data_i)
  );

  // The prefetch rule guarantees room for each arriving word, so the buffer's write ready is
  // not needed (the bound checker of the buffer flags a dropped word).
  amp_fifo_sync #(
      .Width(Width),
      .Depth(BufDepth)
  ) u_out_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(rd_inflight_q),
      .wr_ready_o(unused_buf_wr_ready),
      .wr_data_i (ram_rd_data),
      .rd_valid_o(rd_valid_o),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data_o),
      .level_o   (buf_level)
  );

  assign level_o = level_q;

endmodule
