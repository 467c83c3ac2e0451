// amp_zstd_huf_tab_chk: checker of the Huffman table unit (amp_zstd_huf_tab), bound by module
// name (amp_zstd_tab_bind.sv). Inputs only. A start only while idle; weights taken only while
// ready; done_o and err_o exclusive one-cycle ends of a build; every entry index written once,
// inside the table, and at done_o all 2**max_bits_o of them.

module amp_zstd_huf_tab_chk
  import amp_zstd_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                start_i,
    input logic                w_valid_i,
    input logic                w_ready_o,
    input logic                wr_valid_o,
    input logic [HufAddrW-1:0] wr_addr_o,
    input logic                done_o,
    input logic [         3:0] max_bits_o,
    input logic                err_o
);

  localparam int unsigned TableWords = 1 << HufAddrW;

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; the armed flag is the one value set by an initial block)
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Build in progress, entries written so far and which
  logic busy_q;
  logic [HufAddrW:0] entries_q;
  logic [TableWords-1:0] written_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      entries_q <= '0;
      written_q <= '0;
    end else if (start_i) begin
      busy_q    <= 1'b1;
      entries_q <= '0;
      written_q <= '0;
    end else begin
      if (done_o || err_o) busy_q <= 1'b0;
      if (wr_valid_o) begin
        entries_q <= entries_q + 1'b1;
        written_q[wr_addr_o] <= 1'b1;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) start_i |-> !busy_q || done_o || err_o);

  a_ready_in_build :
  assert property (@(posedge clk_i) disable iff (chk_off) w_ready_o |-> busy_q && !start_i);

  a_end_excl :
  assert property (@(posedge clk_i) disable iff (chk_off) !(done_o && err_o));

  a_end_in_build :
  assert property (@(posedge clk_i) disable iff (chk_off) done_o || err_o |-> busy_q);

  a_no_weight_at_end :
  assert property (@(posedge clk_i) disable iff (chk_off) done_o || err_o |-> !w_ready_o);

  a_entry_in_build :
  assert property (@(posedge clk_i) disable iff (chk_off) wr_valid_o |-> busy_q && !w_ready_o);

  a_entry_once :
  assert property (@(posedge clk_i) disable iff (chk_off) wr_valid_o |-> !written_q[wr_addr_o]);

  a_entry_count :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   done_o |-> entries_q == (HufAddrW + 1)'(1) << max_bits_o);

  // w_valid_i is the user's; it is not bound to be low outside a build
  logic unused_w_valid;
  assign unused_w_valid = w_valid_i;

endmodule
