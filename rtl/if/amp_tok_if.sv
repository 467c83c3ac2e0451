// Token stream: up to N LZ77 tokens a beat (amp_pkg::amp_tok_t), in stream order from index 0,
// with a count. `last` marks the final beat of a segment (it may carry zero tokens). A beat
// carries the input bytes it covers in `in_bytes` so that consumers can count consumed bytes
// without decoding tokens. Handshake is AXI-style.
interface amp_tok_if #(
    parameter int unsigned N = 8
) (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned CountW = $clog2(N + 1);
  localparam int unsigned InBytesW = $clog2(N * amp_pkg::MatchLenMax + 1);

  logic                             valid;
  logic                             ready;
  amp_pkg::amp_tok_t [       N-1:0] tok;
  logic              [  CountW-1:0] count;
  logic              [InBytesW-1:0] in_bytes;
  logic                             last;

  modport src(output valid, input ready, output tok, output count, output in_bytes, output last);

  modport dst(input valid, output ready, input tok, input count, input in_bytes, input last);

  modport monitor(
      input clk_i,
      input rst_ni,
      input valid,
      input ready,
      input tok,
      input count,
      input in_bytes,
      input last
  );
endinterface
