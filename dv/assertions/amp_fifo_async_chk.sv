// amp_fifo_async_chk: checker for amp_fifo_async, bound by module name.
// Checks the valid/ready rules on both ports, that the writer never has more than Depth
// words outstanding, that the reader never reads an unwritten word, and the order and value
// of every word read against a scoreboard of the words written. The scoreboard counters sit
// in their own domains and are compared across domains in simulation only. Inputs only.
module amp_fifo_async_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 8
) (
    input logic             wr_clk_i,
    input logic             wr_rst_ni,
    input logic             wr_valid_i,
    input logic             wr_ready_o,
    input logic [Width-1:0] wr_data_i,
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             rd_valid_o,
    input logic             rd_ready_i,
    input logic [Width-1:0] rd_data_o
);

  // Checks start once the checker has seen its reset low at a clock edge: out of random
  // initial state a reset that comes from a synchronizer may read high before its first
  // clock edge, while the reference state here is not yet reset. (Verification code only:
  // the armed flag is the one value set by an initial block.)
  logic wr_chk_armed_q;
  logic wr_chk_off;

  initial wr_chk_armed_q = 1'b0;

  always @(posedge wr_clk_i) begin
    if (!wr_rst_ni) wr_chk_armed_q <= 1'b1;
  end

  assign wr_chk_off = !wr_rst_ni || !wr_chk_armed_q;

  logic rd_chk_armed_q;
  logic rd_chk_off;

  initial rd_chk_armed_q = 1'b0;

  always @(posedge rd_clk_i) begin
    if (!rd_rst_ni) rd_chk_armed_q <= 1'b1;
  end

  assign rd_chk_off = !rd_rst_ni || !rd_chk_armed_q;


  localparam int unsigned SbAddrW = $clog2(Depth) + 1;
  localparam int unsigned SbDepth = 1 << SbAddrW;

  logic             wr_fire;
  logic             rd_fire;
  logic [     31:0] sb_wr_cnt_q;
  logic [     31:0] sb_rd_cnt_q;
  logic [Width-1:0] sb_mem_q    [SbDepth];
  logic [Width-1:0] sb_head;

  assign wr_fire = wr_valid_i && wr_ready_o;
  assign rd_fire = rd_valid_o && rd_ready_i;
  assign sb_head = sb_mem_q[sb_rd_cnt_q[SbAddrW-1:0]];

  always_ff @(posedge wr_clk_i) begin
    if (!wr_rst_ni) begin
      sb_wr_cnt_q <= '0;
    end else if (wr_fire) begin
      sb_wr_cnt_q <= sb_wr_cnt_q + 1;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_fire) sb_mem_q[sb_wr_cnt_q[SbAddrW-1:0]] <= wr_data_i;
  end

  always_ff @(posedge rd_clk_i) begin
    if (!rd_rst_ni) begin
      sb_rd_cnt_q <= '0;
    end else if (rd_fire) begin
      sb_rd_cnt_q <= sb_rd_cnt_q + 1;
    end
  end

  // Write domain
  WrValidHeld_A :
  assert property (@(posedge wr_clk_i) disable iff (wr_chk_off)
    wr_valid_i && !wr_ready_o |=> wr_valid_i);
  WrDataStable_A :
  assert property (@(posedge wr_clk_i) disable iff (wr_chk_off)
    wr_valid_i && !wr_ready_o |=> $stable(
      wr_data_i
  ));
  NoOverflow_A :
  assert property (@(posedge wr_clk_i) disable iff (wr_chk_off) sb_wr_cnt_q - sb_rd_cnt_q <= Depth);

  // Read domain
  RdValidHeld_A :
  assert property (@(posedge rd_clk_i) disable iff (rd_chk_off)
    rd_valid_o && !rd_ready_i |=> rd_valid_o);
  RdDataStable_A :
  assert property (@(posedge rd_clk_i) disable iff (rd_chk_off)
    rd_valid_o && !rd_ready_i |=> $stable(
      rd_data_o
  ));
  NoUnderflow_A :
  assert property (@(posedge rd_clk_i) disable iff (rd_chk_off)
    rd_valid_o |-> sb_wr_cnt_q != sb_rd_cnt_q);
  RdDataOrder_A :
  assert property (@(posedge rd_clk_i) disable iff (rd_chk_off)
    rd_valid_o |-> rd_data_o == sb_head);

endmodule
