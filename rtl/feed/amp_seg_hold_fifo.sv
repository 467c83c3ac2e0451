// amp_seg_hold_fifo: FIFO of a lane's held segment output, in one single-port RAM.
// Function: holds up to Depth words of Width bits in an amp_ram_1p (one access a cycle), plus
//   an input register and a two-entry output buffer (amp_fifo_sync). Each cycle the port
//   writes the input register's word when the RAM has room, else reads the oldest word into
//   the output buffer when the buffer, counting the read in flight, will have room: writes
//   have priority, so a writer that sends one word a cycle is never stalled while the RAM has
//   room, and the reader gets every cycle without a write.
// Latency: a word written in cycle n is on the read port in cycle n+4 at the earliest (input
//   register, RAM write, RAM read, buffer write).
// Handshakes: write when wr_valid_i && wr_ready_o, read when rd_valid_o && rd_ready_i.
// level_o: every word held (input register, RAM, read in flight, output buffer), registered.
// Ordering: the RAM reads only words written in earlier cycles (one port: a read and a write
//   never share a cycle), so its read-during-write behaviour never matters.
module amp_seg_hold_fifo #(
    parameter int unsigned Width = 256,
    parameter int unsigned Depth = 2048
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
    output logic [$clog2(Depth+4)-1:0] level_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RamCntW = $clog2(Depth + 1);
  localparam int unsigned LevelW = $clog2(Depth + 4);
  localparam logic [RamCntW-1:0] RamFull = RamCntW'(Depth);
  localparam int unsigned BufDepth = 2;
  localparam int unsigned BufLevelW = $clog2(BufDepth + 1);

  if (Depth < 4 || (Depth & (Depth - 1)) != 0) begin : gen_check_depth
    $fatal(1, "amp_seg_hold_fifo: Depth must be a power of two, at least 4");
  end
  if (Width < 1) begin : gen_check_width
    $fatal(1, "amp_seg_hold_fifo: Width must be at least 1");
  end

  logic                 in_valid_q;
  logic [    Width-1:0] in_data_q;
  logic [    AddrW-1:0] wr_addr_q;
  logic [    AddrW-1:0] rd_addr_q;
  logic [  RamCntW-1:0] ram_cnt_q;
  logic [   LevelW-1:0] level_q;
  logic                 rd_inflight_q;
  logic                 ram_we;
  logic                 ram_re;
  logic [    Width-1:0] ram_rdata;
  logic [BufLevelW-1:0] buf_level;
  logic [  BufLevelW:0] buf_used;
  logic                 wr_fire;
  logic                 rd_fire;
  logic                 unused_buf_wr_ready;

  // Port choice: the input register's word first, else a prefetch read. After this cycle the
  // buffer holds buf_used - rd_fire words; a read started now lands next cycle.
  always_comb begin
    rd_fire = rd_valid_o && rd_ready_i;
    ram_we = in_valid_q && (ram_cnt_q != RamFull);
    buf_used = (BufLevelW + 1)'(buf_level) + (BufLevelW + 1)'(rd_inflight_q);
    ram_re = !ram_we && (ram_cnt_q != '0) && ((buf_used < (BufLevelW + 1)'(BufDepth)) || rd_fire);
    wr_ready_o = !in_valid_q || ram_we;
    wr_fire = wr_valid_i && wr_ready_o;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (wr_fire) begin
      in_valid_q <= 1'b1;
    end else if (ram_we) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire) in_data_q <= wr_data_i;
  end

  // Addresses wrap at Depth (a power of two).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
    end else if (ram_we) begin
      wr_addr_q <= wr_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_addr_q <= '0;
    end else if (ram_re) begin
      rd_addr_q <= rd_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_cnt_q     <= '0;
      rd_inflight_q <= 1'b0;
    end else begin
      ram_cnt_q     <= ram_cnt_q + RamCntW'(ram_we) - RamCntW'(ram_re);
      rd_inflight_q <= ram_re;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + LevelW'(wr_fire) - LevelW'(rd_fire);
    end
  end

  amp_ram_1p #(
      .Words(Depth),
      .DataW(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_we || ram_re),
      .we_i   (ram_we),
      .addr_i (ram_we ? wr_addr_q : rd_addr_q),
      .wdata_i(in_data_q),
      .rdata_o(ram_rdata)
  );

  // The prefetch rule guarantees room for each arriving word, so the buffer's write ready is
  // not needed.
  amp_fifo_sync #(
      .Width(Width),
      .Depth(BufDepth)
  ) u_out_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(rd_inflight_q),
      .wr_ready_o(unused_buf_wr_ready),
      .wr_data_i (ram_rdata),
      .rd_valid_o(rd_valid_o),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data_o),
      .level_o   (buf_level)
  );

  assign level_o = level_q;

endmodule
