// Segment command from the segment scheduler to the units of one compression lane
// (amp_pkg::amp_seg_t). Handshake is AXI-style; each unit of the lane keeps its own copy.
interface amp_seg_if (
    input logic clk_i,
    input logic rst_ni
);
  logic              valid;
  logic              ready;
  amp_pkg::amp_seg_t seg;

  modport src(output valid, input ready, output seg);

  modport dst(input valid, output ready, input seg);

  modport monitor(input clk_i, input rst_ni, input valid, input ready, input seg);
endinterface
