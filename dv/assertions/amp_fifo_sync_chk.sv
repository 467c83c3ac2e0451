// amp_fifo_sync_chk: protocol and data checker for amp_fifo_sync, bound by module name.
// Checks the valid/ready rules on both ports, the level against a reference count, the
// ready/valid flags against the level, and the order and value of every word read against a
// scoreboard of the words written (no word lost, duplicated or changed). Each property is
// one expression, so the SymbiYosys harness reads this same checker; EnvFree = 1 (formal
// harness) leaves out the write-port rules of the producer, whose inputs the proof leaves
// free. Inputs only.
module amp_fifo_sync_chk #(
    parameter int unsigned Width   = 8,
    parameter int unsigned Depth   = 4,
    parameter bit          EnvFree = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       wr_valid_i,
    input logic                       wr_ready_o,
    input logic [          Width-1:0] wr_data_i,
    input logic                       rd_valid_o,
    input logic                       rd_ready_i,
    input logic [          Width-1:0] rd_data_o,
    input logic [$clog2(Depth+1)-1:0] level_o
);

  // Checks start once the checker has seen its reset low at a clock edge: out of random
  // initial state a reset that comes from a synchronizer may read high before its first
  // clock edge, while the reference state here is not yet reset. (Verification code only:
  // the armed flag is the one value set by an initial block.)
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;


  // Scoreboard: a circular buffer larger than Depth, so an overflow shows as a level error.
  localparam int unsigned SbAddrW = $clog2(Depth + 1);
  localparam int unsigned SbDepth = 1 << SbAddrW;

  logic               wr_fire;
  logic               rd_fire;
  logic [SbAddrW-1:0] sb_wr_ptr_q;
  logic [SbAddrW-1:0] sb_rd_ptr_q;
  logic [       31:0] sb_level_q;
  logic [  Width-1:0] sb_mem_q    [SbDepth];
  logic [  Width-1:0] sb_head;

  logic               was_full_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      was_full_q <= 1'b0;
    end else if (32'(level_o) == Depth) begin
      was_full_q <= 1'b1;
    end
  end

  assign wr_fire = wr_valid_i && wr_ready_o;
  assign rd_fire = rd_valid_o && rd_ready_i;
  assign sb_head = sb_mem_q[sb_rd_ptr_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sb_wr_ptr_q <= '0;
      sb_rd_ptr_q <= '0;
      sb_level_q  <= '0;
    end else begin
      if (wr_fire) sb_wr_ptr_q <= sb_wr_ptr_q + 1'b1;
      if (rd_fire) sb_rd_ptr_q <= sb_rd_ptr_q + 1'b1;
      sb_level_q <= sb_level_q + 32'(wr_fire) - 32'(rd_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire) sb_mem_q[sb_wr_ptr_q] <= wr_data_i;
  end

  // One cycle back: a stalled port (valid without ready) and its data
  logic             past_wr_stall_q;
  logic             past_rd_stall_q;
  logic [Width-1:0] past_wr_data_q;
  logic [Width-1:0] past_rd_data_q;

  always_ff @(posedge clk_i) begin
    past_wr_stall_q <= wr_valid_i && !wr_ready_o && !chk_off;
    past_rd_stall_q <= rd_valid_o && !rd_ready_i && !chk_off;
    past_wr_data_q  <= wr_data_i;
    past_rd_data_q  <= rd_data_o;
  end

  // Write port: the producer holds valid and data until accepted
  if (!EnvFree) begin : gen_env_assert
    WrValidHeld_A :
    assert property (@(posedge clk_i) disable iff (chk_off) !past_wr_stall_q || wr_valid_i);
    WrDataStable_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
        !past_wr_stall_q || wr_data_i == past_wr_data_q);
  end

  // Read port: the FIFO holds valid and data until taken
  RdValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !past_rd_stall_q || rd_valid_o);
  RdDataStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      !past_rd_stall_q || rd_data_o == past_rd_data_q);

  // Level and flags
  LevelMax_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(level_o) <= Depth);
  LevelModel_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(level_o) == sb_level_q);
  RdValidLevel_A :
  assert property (@(posedge clk_i) disable iff (chk_off) rd_valid_o == (level_o != '0));
  WrReadyLevel_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    wr_ready_o == ((32'(level_o) < Depth) || rd_ready_i));

  // Data: every word read is the oldest word written and not yet read
  RdDataOrder_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !rd_valid_o || rd_data_o == sb_head);

  // Full; a write and a read in one cycle while full; drained after being full
  Full_C :
  cover property (@(posedge clk_i) disable iff (chk_off) 32'(level_o) == Depth);
  FullPass_C :
  cover property (@(posedge clk_i) disable iff (chk_off)
      32'(level_o) == Depth && wr_fire && rd_fire);
  DrainedAfterFull_C :
  cover property (@(posedge clk_i) disable iff (chk_off) was_full_q && level_o == '0);

endmodule
