// Write-DMA requester interface.
// A requester opens a write with cmd_* (destination address and capacity), then sends the bytes
// as a packed stream on dat_* (every beat but the last carries DataW/8 bytes, byte 0 of the
// stream in dat_data[7:0] of its first beat; dat_last ends the write). The DMA aligns the stream
// to the destination and issues INCR bursts of at most 8 beats that never cross 4 KiB.
// The DMA never writes at or past cmd_addr + cmd_cap: bytes beyond the capacity are accepted and
// dropped, and the write ends with ErrOutOverflow. A BRESP of SLVERR or DECERR ends it with
// ErrWrSlverr or ErrWrDecerr; the rest of the stream is accepted and dropped. done_* reports once
// per command, only after the write response of the command's last data write has returned;
// done_bytes counts the bytes kept, after an error response the bytes before the command's first
// failed burst (that burst and those after it are not counted).
// Commands may be queued ahead of their data; streams and done reports follow command order.
// ack_beats counts the beats of the open command's bursts answered OKAY, from 0 at the
// command's acceptance up to its first error response, which raises ack_err (held until the
// next command is accepted) and stops the count; bursts are issued and answered in stream
// order, so the destination is written from the command's address up to the end of that many
// beats (aligned down at the start). Both are meaningful for a requester that opens a command
// only after the done report of the one before (the inflate lanes: Zstandard far history, the
// end of decoding at a write error, the checksum of the bytes before it).
// Handshakes are AXI-style (valid held until ready, payload stable while stalled).
interface amp_wr_if #(
    parameter int unsigned DataW = 256,
    parameter int unsigned AddrW = 48,
    parameter int unsigned LenW  = 32
) (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned BytesW = $clog2(DataBytes + 1);

  // Command.
  logic                           cmd_valid;
  logic                           cmd_ready;
  logic              [ AddrW-1:0] cmd_addr;
  logic              [  LenW-1:0] cmd_cap;  // bytes that may be written from cmd_addr

  // Data.
  logic                           dat_valid;
  logic                           dat_ready;
  logic              [ DataW-1:0] dat_data;
  logic              [BytesW-1:0] dat_bytes;
  logic                           dat_last;

  // Completion of one command.
  logic                           done_valid;
  logic                           done_ready;
  amp_pkg::amp_err_e              done_err;  // ErrNone, ErrOutOverflow, ErrWrSlverr, ErrWrDecerr
  logic              [  LenW-1:0] done_bytes;  // bytes written to memory
  // Beats of the open command answered OKAY before its first error response; that error
  logic              [  LenW-1:0] ack_beats;
  logic                           ack_err;

  modport requester(
      output cmd_valid,
      input cmd_ready,
      output cmd_addr,
      output cmd_cap,
      output dat_valid,
      input dat_ready,
      output dat_data,
      output dat_bytes,
      output dat_last,
      input done_valid,
      output done_ready,
      input done_err,
      input done_bytes,
      input ack_beats,
      input ack_err
  );

  modport dma(
      input cmd_valid,
      output cmd_ready,
      input cmd_addr,
      input cmd_cap,
      input dat_valid,
      output dat_ready,
      input dat_data,
      input dat_bytes,
      input dat_last,
      output done_valid,
      input done_ready,
      output done_err,
      output done_bytes,
      output ack_beats,
      output ack_err
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input cmd_valid,
      input cmd_ready,
      input cmd_addr,
      input cmd_cap,
      input dat_valid,
      input dat_ready,
      input dat_data,
      input dat_bytes,
      input dat_last,
      input done_valid,
      input done_ready,
      input done_err,
      input done_bytes,
      input ack_beats,
      input ack_err
  );
endinterface
