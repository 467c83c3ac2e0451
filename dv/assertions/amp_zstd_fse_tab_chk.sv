// amp_zstd_fse_tab_chk: checker of the FSE table unit (amp_zstd_fse_tab), bound by module name
// (amp_zstd_tab_bind.sv). Inputs only. A start only while idle (or in the cycle of done_o or
// err_o); kind and mode held through a build; done_o and err_o exclusive one-cycle ends of a
// build; the window advance at most 32 bits, within the bits in the block, 0 without a valid
// window; cells only during a build, in ascending state order from 0, and at done_o exactly
// 2**log_o of them (one for RLE).

module amp_zstd_fse_tab_chk
  import amp_zstd_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     start_i,
    input fse_kind_e                kind_i,
    input fse_mode_e                mode_i,
    input logic                     win_valid_i,
    input logic      [         5:0] win_avail_i,
    input logic      [         5:0] adv_o,
    input logic                     wr_valid_o,
    input logic      [FseAddrW-1:0] wr_addr_o,
    input logic                     done_o,
    input logic      [ FseLogW-1:0] log_o,
    input logic                     err_o
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; the armed flag is the one value set by an initial block)
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Build in progress and the cells written so far
  logic busy_q;
  logic [FseAddrW:0] cells_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      cells_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      cells_q <= '0;
    end else begin
      if (done_o || err_o) busy_q <= 1'b0;
      if (wr_valid_o) cells_q <= cells_q + 1'b1;
    end
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) start_i |-> !busy_q || done_o || err_o);

  a_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   busy_q && !start_i && !done_o && !err_o |-> $stable(
      kind_i
  ) && $stable(
      mode_i
  ));

  a_end_excl :
  assert property (@(posedge clk_i) disable iff (chk_off) !(done_o && err_o));

  a_end_in_build :
  assert property (@(posedge clk_i) disable iff (chk_off) done_o || err_o |-> busy_q);

  a_adv_max :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_o <= 6'd32);

  a_adv_valid :
  assert property (@(posedge clk_i) disable iff (chk_off) !win_valid_i |-> adv_o == '0);

  a_adv_avail :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_o <= win_avail_i);

  a_cell_in_build :
  assert property (@(posedge clk_i) disable iff (chk_off) wr_valid_o |-> busy_q && !err_o);

  a_cell_order :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   wr_valid_o |-> {1'b0, wr_addr_o} == cells_q);

  a_cell_count :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   done_o |-> cells_q + 1'b1 == (FseAddrW + 1)'(1) << log_o);

endmodule
