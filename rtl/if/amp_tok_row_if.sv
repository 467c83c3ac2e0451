// Token rows and block records, token buffer to encoder of one compression lane.
//
// Two AXI-style handshakes. blk_* carries one record per block: blk_seg_end says that the
// block is the segment's last, blk_bytes gives the source bytes it covers. row_* carries the
// block's tokens as rows of up to N tokens (amp_pkg::amp_tok_t, in stream order from index 0)
// with a count; row_blk_end marks the block's last row and row_seg_end the segment's last.
// The two handshakes are independent; records and rows follow the same block order.
interface amp_tok_row_if #(
    parameter int unsigned N = 8
) (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned CountW = $clog2(N + 1);

  // Block records.
  logic                                         blk_valid;
  logic                                         blk_ready;
  logic                                         blk_seg_end;
  logic              [amp_pkg::BlockBytesW-1:0] blk_bytes;

  // Token rows.
  logic                                         row_valid;
  logic                                         row_ready;
  amp_pkg::amp_tok_t [                   N-1:0] row_tok;
  logic              [              CountW-1:0] row_count;
  logic                                         row_blk_end;
  logic                                         row_seg_end;

  modport src(
      output blk_valid,
      input blk_ready,
      output blk_seg_end,
      output blk_bytes,
      output row_valid,
      input row_ready,
      output row_tok,
      output row_count,
      output row_blk_end,
      output row_seg_end
  );

  modport dst(
      input blk_valid,
      output blk_ready,
      input blk_seg_end,
      input blk_bytes,
      input row_valid,
      output row_ready,
      input row_tok,
      input row_count,
      input row_blk_end,
      input row_seg_end
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input blk_valid,
      input blk_ready,
      input blk_seg_end,
      input blk_bytes,
      input row_valid,
      input row_ready,
      input row_tok,
      input row_count,
      input row_blk_end,
      input row_seg_end
  );
endinterface
