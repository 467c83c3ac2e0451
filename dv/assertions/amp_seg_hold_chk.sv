// amp_seg_hold_chk: checker for amp_seg_hold, bound by module name (amp_seg_bind.sv). Checks
// that the encoder's stream has full beats but a command's last (the hold keeps data only),
// that nothing reaches the write DMA while a command is held, that a release is taken only
// while a command is held, that a command and a data beat offered to the write DMA stay
// offered and stable until taken, and that the hold FIFO never holds more than its RAM, input
// register and output buffer.
// Inputs only.
module amp_seg_hold_chk #(
    parameter int unsigned DataW  = 256,
    parameter int unsigned Depth  = 2048,
    parameter int unsigned LevelW = 12,
    parameter int unsigned AddrW  = 48
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         up_dat_valid,
    input logic                         up_dat_ready,
    input logic                         up_dat_last,
    input logic [$clog2(DataW/8+1)-1:0] up_dat_bytes,
    input logic                         dn_cmd_valid,
    input logic                         dn_cmd_ready,
    input logic [            AddrW-1:0] dn_cmd_addr,
    input logic [                 31:0] dn_cmd_cap,
    input logic                         dn_dat_valid,
    input logic                         dn_dat_ready,
    input logic [            DataW-1:0] dn_dat_data,
    input logic                         dn_dat_last,
    input logic                         rel_valid,
    input logic                         rel_ready,
    input logic                         held,
    input logic                         issue,
    input logic [           LevelW-1:0] fifo_level
);

  localparam int unsigned DataBytes = DataW / 8;

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  UpFullBeats_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   up_dat_valid && up_dat_ready && !up_dat_last |->
                   (32'(up_dat_bytes) == DataBytes));
  HeldQuiet_A :
  assert property (@(posedge clk_i) disable iff (chk_off) held |-> !dn_cmd_valid && !dn_dat_valid);
  RelOnlyHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) rel_valid && rel_ready |-> held);
  IssueHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   issue && !dn_cmd_ready |=>
                   issue && dn_cmd_valid && $stable(
      dn_cmd_addr
  ) && $stable(
      dn_cmd_cap
  ));
  DnDataHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   dn_dat_valid && !dn_dat_ready |=>
                   dn_dat_valid && $stable(
      dn_dat_data
  ) && $stable(
      dn_dat_last
  ));
  FifoBound_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(fifo_level) <= Depth + 3);

endmodule
