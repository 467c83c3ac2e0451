// Byte stream: up to Bytes bytes a beat, packed from bit 0, with a byte count and an end marker.
// Every beat but the last of a stream carries Bytes bytes. `user` carries a per-beat sideband
// whose meaning the connection defines (for the compression feeder: the beat is priming
// history, not segment data). Handshake is AXI-style.
interface amp_strm_if #(
    parameter int unsigned Bytes = 8,
    parameter int unsigned UserW = 1
) (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned BytesW = $clog2(Bytes + 1);

  logic               valid;
  logic               ready;
  logic [Bytes*8-1:0] data;
  logic [ BytesW-1:0] bytes;
  logic               last;
  logic [  UserW-1:0] user;

  modport src(output valid, input ready, output data, output bytes, output last, output user);

  modport dst(input valid, output ready, input data, input bytes, input last, input user);

  modport monitor(
      input clk_i,
      input rst_ni,
      input valid,
      input ready,
      input data,
      input bytes,
      input last,
      input user
  );
endinterface
