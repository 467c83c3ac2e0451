// amp_reg_slice_chk: protocol and data checker for amp_reg_slice, bound by module name.
// Checks the valid/ready rules on both channels, the occupancy (at most two words) against
// the flags, and the order and value of every word out against a scoreboard of the words
// in. Inputs only.
module amp_reg_slice_chk #(
    parameter int unsigned Width = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [Width-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [Width-1:0] out_data_o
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


  localparam int unsigned Capacity = 2;
  localparam int unsigned SbAddrW = 2;
  localparam int unsigned SbDepth = 1 << SbAddrW;

  logic             in_fire;
  logic             out_fire;
  logic [     31:0] sb_in_cnt_q;
  logic [     31:0] sb_out_cnt_q;
  logic [     31:0] sb_level;
  logic [Width-1:0] sb_mem_q     [SbDepth];
  logic [Width-1:0] sb_head;

  assign in_fire  = in_valid_i && in_ready_o;
  assign out_fire = out_valid_o && out_ready_i;
  assign sb_level = sb_in_cnt_q - sb_out_cnt_q;
  assign sb_head  = sb_mem_q[sb_out_cnt_q[SbAddrW-1:0]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sb_in_cnt_q  <= '0;
      sb_out_cnt_q <= '0;
    end else begin
      if (in_fire) sb_in_cnt_q <= sb_in_cnt_q + 1;
      if (out_fire) sb_out_cnt_q <= sb_out_cnt_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) sb_mem_q[sb_in_cnt_q[SbAddrW-1:0]] <= in_data_i;
  end

  InValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) in_valid_i && !in_ready_o |=> in_valid_i);
  InDataStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) in_valid_i && !in_ready_o |=> $stable(
      in_data_i
  ));
  OutValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    out_valid_o && !out_ready_i |=> out_valid_o);
  OutDataStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) out_valid_o && !out_ready_i |=> $stable(
      out_data_o
  ));

  Occupancy_A :
  assert property (@(posedge clk_i) disable iff (chk_off) sb_level <= Capacity);
  InReadyOccupancy_A :
  assert property (@(posedge clk_i) disable iff (chk_off) in_ready_o == (sb_level < Capacity));
  OutValidOccupancy_A :
  assert property (@(posedge clk_i) disable iff (chk_off) out_valid_o == (sb_level != 0));
  OutDataOrder_A :
  assert property (@(posedge clk_i) disable iff (chk_off) out_valid_o |-> out_data_o == sb_head);

endmodule
