// amp_wr_if_chk: protocol checker of one write-DMA requester port (amp_wr_if), flat inputs,
// from the interface's definition. Handshakes: cmd, dat and done valid held until ready with
// a stable payload. Stream: dat_bytes is DataW / 8 on every beat but a stream's last and never
// above it. Done reports: known codes (none, output overflow, write SLVERR or DECERR); one per
// command and in command order, each after its command and the last beat of its stream; the
// bytes reported are the stream's bytes when no error is reported and the stream fits the
// capacity, the capacity after an overflow (which needs a stream longer than the capacity),
// and no more than either after a write error. Commands accepted and not reported never exceed
// CmdCap. Acknowledged beats: 0 and no error in the cycle after a command's acceptance, never
// falling until the next acceptance, and held while ack_err is high. A model of the commands
// in flight (capacity and stream bytes, Depth entries) pairs each done with its command.
// Inputs only.
module amp_wr_if_chk #(
    parameter  int unsigned DataW  = 256,
    parameter  int unsigned AddrW  = 48,
    parameter  int unsigned LenW   = 32,
    parameter  int unsigned CmdCap = 4,
    localparam int unsigned Bytes  = DataW / 8,
    localparam int unsigned BytesW = $clog2(Bytes + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    // Command
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input logic              [ AddrW-1:0] cmd_addr,
    input logic              [  LenW-1:0] cmd_cap,
    // Data
    input logic                           dat_valid,
    input logic                           dat_ready,
    input logic              [ DataW-1:0] dat_data,
    input logic              [BytesW-1:0] dat_bytes,
    input logic                           dat_last,
    // Completion
    input logic                           done_valid,
    input logic                           done_ready,
    input amp_pkg::amp_err_e              done_err,
    input logic              [  LenW-1:0] done_bytes,
    input logic              [  LenW-1:0] ack_beats,
    input logic                           ack_err
);

  localparam int unsigned Depth = 8;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned CntW = 8;

  if (DataW % 8 != 0 || Bytes < 2 || CmdCap == 0 || CmdCap >= Depth) begin : gen_param_check
    initial $fatal(1, "amp_wr_if_chk: DataW %0d or CmdCap %0d not supported", DataW, CmdCap);
  end

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  logic            cmd_fire;
  logic            dat_fire;
  logic            done_fire;
  logic            err_wr;
  // Commands accepted, streams ended (dat_last taken) and done reports taken, modulo 2**CntW
  logic [CntW-1:0] cmd_cnt_q;
  logic [CntW-1:0] str_cnt_q;
  logic [CntW-1:0] done_cnt_q;
  logic [CntW-1:0] cmd_open;
  logic [CntW-1:0] str_open;
  // Bytes of the stream being received; per model entry the capacity and the stream bytes
  logic [  LenW:0] acc_q;
  logic [  LenW:0] acc_sum;
  logic [LenW-1:0] cap_q      [Depth];
  logic [  LenW:0] sbytes_q   [Depth];
  logic [LenW-1:0] head_cap;
  logic [  LenW:0] head_bytes;
  logic [LenW-1:0] ack_prev_q;

  always_comb begin
    cmd_fire = cmd_valid && cmd_ready;
    dat_fire = dat_valid && dat_ready;
    done_fire = done_valid && done_ready;
    err_wr = (done_err == amp_pkg::ErrWrSlverr) || (done_err == amp_pkg::ErrWrDecerr);
    cmd_open = cmd_cnt_q - done_cnt_q;
    str_open = str_cnt_q - done_cnt_q;
    acc_sum = acc_q + (LenW + 1)'(dat_bytes);
    head_cap = cap_q[done_cnt_q[IdxW-1:0]];
    head_bytes = sbytes_q[done_cnt_q[IdxW-1:0]];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_cnt_q  <= '0;
      str_cnt_q  <= '0;
      done_cnt_q <= '0;
      acc_q      <= '0;
    end else begin
      if (cmd_fire) cmd_cnt_q <= cmd_cnt_q + CntW'(1);
      if (dat_fire && dat_last) str_cnt_q <= str_cnt_q + CntW'(1);
      if (done_fire) done_cnt_q <= done_cnt_q + CntW'(1);
      if (dat_fire) acc_q <= dat_last ? '0 : acc_sum;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) cap_q[cmd_cnt_q[IdxW-1:0]] <= cmd_cap;
    if (dat_fire && dat_last) sbytes_q[str_cnt_q[IdxW-1:0]] <= acc_sum;
    ack_prev_q <= ack_beats;
  end

  // Handshakes
  CmdValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_valid && !cmd_ready |=> cmd_valid);
  CmdStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_valid && !cmd_ready |=> $stable(
      {cmd_addr, cmd_cap}
  ));
  DatValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) dat_valid && !dat_ready |=> dat_valid);
  DatStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) dat_valid && !dat_ready |=> $stable(
      {dat_data, dat_bytes, dat_last}
  ));
  DoneValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid && !done_ready |=> done_valid);
  DoneStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid && !done_ready |=> $stable(
      {done_err, done_bytes}
  ));

  // Beats: whole except a stream's last
  DatBytes_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_valid |-> 32'(dat_bytes) <= Bytes &&
                        (dat_last || 32'(dat_bytes) == Bytes));

  // Commands in flight and the checker's model
  CmdCap_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(cmd_open) <= CmdCap);
  ModelRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_fire && dat_last |-> 32'(str_open) < Depth);

  // Done reports: each after its command and its stream, in command order
  DoneCode_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid |-> done_err == amp_pkg::ErrNone ||
                         done_err == amp_pkg::ErrOutOverflow || err_wr);
  DoneCmd_A :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> cmd_open != '0);
  DoneStream_A :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> str_open != '0);
  DoneBytes_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && done_err == amp_pkg::ErrNone |->
      head_bytes <= (LenW + 1)'(head_cap) && (LenW + 1)'(done_bytes) == head_bytes);
  DoneOverflow_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && done_err == amp_pkg::ErrOutOverflow |->
      head_bytes > (LenW + 1)'(head_cap) && done_bytes == head_cap);
  DoneWrErr_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && err_wr |->
      (LenW + 1)'(done_bytes) <= head_bytes && done_bytes <= head_cap);

  // Acknowledged beats of the open command
  AckClear_A :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_fire |=> ack_beats == '0 && !ack_err);
  AckRise_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !cmd_fire |=> ack_beats >= ack_prev_q);
  AckErrHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ack_err && !cmd_fire |=> ack_err && ack_beats == ack_prev_q);

  Known_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !$isunknown(
      {cmd_valid, cmd_ready, dat_valid, dat_ready, done_valid, done_ready, ack_err}
  ));

  // Cover points: a command offered with CmdCap in flight; a done with a write error
  CmdAtCap_C :
  cover property (@(posedge clk_i) disable iff (chk_off) cmd_valid && 32'(cmd_open) == CmdCap);
  DoneWrErr_C :
  cover property (@(posedge clk_i) disable iff (chk_off) done_fire && err_wr);

endmodule
