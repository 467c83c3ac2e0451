// Block histogram read-out: one lane's token buffer sends the histograms of a closed token
// block to the Huffman table builder, K bins a beat in bin order (amp_pkg: bins 0..285 are
// literal/length symbols, 286..315 distance symbols; bins past 315 in the last beat are zero).
// The request fields (mode, blk_first, blk_bytes) are held constant over all beats of one
// histogram. `last` marks its final beat. Handshake is AXI-style; the builder may hold ready
// low until the lane wins its arbiter.
interface amp_hist_if #(
    parameter int unsigned K = 8
) (
    input logic clk_i,
    input logic rst_ni
);
  logic valid;
  logic ready;
  logic [K-1:0][amp_pkg::HistFreqW-1:0] freq;  // bin frequencies of the beat
  logic last;  // final beat of the histogram
  amp_pkg::amp_huff_e mode;  // HuffDynamic or HuffAuto
  logic blk_first;  // first block of its segment
  logic [amp_pkg::BlockBytesW-1:0] blk_bytes;  // source bytes of the block

  modport src(
      output valid,
      input ready,
      output freq,
      output last,
      output mode,
      output blk_first,
      output blk_bytes
  );

  modport dst(
      input valid,
      output ready,
      input freq,
      input last,
      input mode,
      input blk_first,
      input blk_bytes
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input valid,
      input ready,
      input freq,
      input last,
      input mode,
      input blk_first,
      input blk_bytes
  );
endinterface
