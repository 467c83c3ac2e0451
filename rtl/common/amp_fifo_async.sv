// amp_fifo_async: asynchronous FIFO with Gray-coded pointers, first-word fall-through.
// Function: Depth entries of Width bits in flops, written in the wr_clk_i domain and read in
//   the rd_clk_i domain. Each side keeps a binary and a Gray pointer one bit wider than the
//   address; the Gray pointer crosses to the other side through an amp_sync_2ff (one bit
//   changes per increment, so a sample is always the old or the new value).
// Latency: a written word is visible at the read port 2 to 3 rd_clk_i cycles after the write.
//   A read frees its entry for the writer 2 to 3 wr_clk_i cycles later.
// Handshakes: write when wr_valid_i && wr_ready_o, read when rd_valid_o && rd_ready_i.
//   Full and empty are computed from synchronized, hence older, pointers: they are
//   conservative (the writer may see full and the reader empty for a few cycles too long). At
//   near-equal clocks Depth 8 sustains about one word per cycle, Depth 4 about 0.8.
// Hazards: the storage is written in one domain and read combinationally in the other; an
//   entry is read only after its write has been seen through the pointer synchronizer.
//   Both resets must be asserted together.
module amp_fifo_async #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 8
) (
    // Write domain
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [Width-1:0] wr_data_i,
    // Read domain
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PtrW = AddrW + 1;
  // Gray pointers one lap apart differ in exactly their top two bits.
  localparam logic [PtrW-1:0] LapMask = PtrW'(3) << (PtrW - 2);

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_check_depth
    $fatal(1, "amp_fifo_async: Depth must be a power of two and at least 2");
  end
  if (Width < 1) begin : gen_check_width
    $fatal(1, "amp_fifo_async: Width must be at least 1");
  end

  function automatic logic [PtrW-1:0] bin_to_gray(input logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  logic [Width-1:0] mem_q           [Depth];
  logic [ PtrW-1:0] wr_bin_q;
  logic [ PtrW-1:0] wr_bin_d;
  logic [ PtrW-1:0] wr_gray_q;
  logic [ PtrW-1:0] wr_gray_rd_sync;
  logic [ PtrW-1:0] rd_bin_q;
  logic [ PtrW-1:0] rd_bin_d;
  logic [ PtrW-1:0] rd_gray_q;
  logic [ PtrW-1:0] rd_gray_wr_sync;
  logic [ PtrW-1:0] full_gray;
  logic             wr_fire;
  logic             rd_fire;

  // Write side: full when the write pointer is one lap ahead of the synchronized read
  // pointer, which in Gray code is the read pointer with its top two bits inverted.
  always_comb begin
    full_gray  = rd_gray_wr_sync ^ LapMask;
    wr_ready_o = (wr_gray_q != full_gray);
    wr_fire    = wr_valid_i && wr_ready_o;
    wr_bin_d   = wr_bin_q + 1'b1;
  end

  always_ff @(posedge wr_clk_i) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_fire) begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= bin_to_gray(wr_bin_d);
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    logic entry_we;
    assign entry_we = wr_fire && (wr_bin_q[AddrW-1:0] == AddrW'(i));
    always_ff @(posedge wr_clk_i) begin
      if (entry_we) mem_q[i] <= wr_data_i;
    end
  end

  // Read side: empty when the read pointer equals the synchronized write pointer.
  always_comb begin
    rd_valid_o = (rd_gray_q != wr_gray_rd_sync);
    rd_fire    = rd_valid_o && rd_ready_i;
    rd_bin_d   = rd_bin_q + 1'b1;
    rd_data_o  = mem_q[rd_bin_q[AddrW-1:0]];
  end

  always_ff @(posedge rd_clk_i) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_fire) begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= bin_to_gray(rd_bin_d);
    end
  end

  amp_sync_2ff #(
      .Width (PtrW),
      .Stages(2)
  ) u_sync_wr_ptr (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_rd_sync)
  );

  amp_sync_2ff #(
      .Width (PtrW),
      .Stages(2)
  ) u_sync_rd_ptr (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_wr_sync)
  );

endmodule
