// amp_fifo_sync_fv: formal harness for amp_fifo_sync (SymbiYosys).
// The inputs are free. The properties are those of amp_fifo_sync_chk, written as immediate
// assertions: level bound, level against a reference count, valid/ready flags against the
// level, read port held while stalled, and every word read equal to the scoreboard head.
module amp_fifo_sync_fv #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             wr_valid_i,
    input logic [Width-1:0] wr_data_i,
    input logic             rd_ready_i
);

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned SbAddrW = $clog2(Depth + 1);
  localparam int unsigned SbDepth = 1 << SbAddrW;

  logic              wr_ready_o;
  logic              rd_valid_o;
  logic [ Width-1:0] rd_data_o;
  logic [LevelW-1:0] level_o;

  amp_fifo_sync #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready_o),
      .wr_data_i (wr_data_i),
      .rd_valid_o(rd_valid_o),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data_o),
      .level_o   (level_o)
  );

`ifdef FORMAL
  logic               init_q = 1'b1;
  logic               past_rst_ni_q;
  logic               past_rd_stall_q;
  logic [  Width-1:0] past_rd_data_q;
  logic               wr_fire;
  logic               rd_fire;
  logic               check_past;
  logic [SbAddrW-1:0] sb_wr_ptr_q;
  logic [SbAddrW-1:0] sb_rd_ptr_q;
  logic [   LevelW:0] sb_level_q;
  logic [  Width-1:0] sb_mem_q        [SbDepth];

  assign wr_fire    = wr_valid_i && wr_ready_o;
  assign rd_fire    = rd_valid_o && rd_ready_i;
  assign check_past = rst_ni && past_rst_ni_q && !init_q;

  always_ff @(posedge clk_i) begin
    init_q          <= 1'b0;
    past_rst_ni_q   <= rst_ni;
    past_rd_stall_q <= rd_valid_o && !rd_ready_i;
    past_rd_data_q  <= rd_data_o;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sb_wr_ptr_q <= '0;
      sb_rd_ptr_q <= '0;
      sb_level_q  <= '0;
    end else begin
      if (wr_fire) sb_wr_ptr_q <= sb_wr_ptr_q + 1'b1;
      if (rd_fire) sb_rd_ptr_q <= sb_rd_ptr_q + 1'b1;
      sb_level_q <= sb_level_q + (LevelW + 1)'(wr_fire) - (LevelW + 1)'(rd_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire) sb_mem_q[sb_wr_ptr_q] <= wr_data_i;
  end

  // The run starts in reset.
  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      LevelMax_A : assert (32'(level_o) <= Depth);
      LevelModel_A : assert ((LevelW + 1)'(level_o) == sb_level_q);
      RdValidLevel_A : assert (rd_valid_o == (level_o != '0));
      WrReadyLevel_A : assert (wr_ready_o == ((32'(level_o) < Depth) || rd_ready_i));
      RdDataOrder_A : assert (!rd_valid_o || rd_data_o == sb_mem_q[sb_rd_ptr_q]);
    end
    if (check_past) begin
      RdValidHeld_A : assert (!past_rd_stall_q || rd_valid_o);
      RdDataStable_A : assert (!past_rd_stall_q || rd_data_o == past_rd_data_q);
    end
  end
`endif

endmodule
