// amp_fifo_sync_fv: formal harness for amp_fifo_sync (SymbiYosys).
// The inputs are free. The properties are those of amp_fifo_sync_chk, instanced on the FIFO's
// ports (level bound, level against a reference count, valid/ready flags against the level,
// read port held while stalled, every word read equal to the scoreboard head). The run starts
// in reset.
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

  amp_fifo_sync_chk #(
      .Width  (Width),
      .Depth  (Depth),
      .EnvFree(1'b1)
  ) u_chk (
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
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule
