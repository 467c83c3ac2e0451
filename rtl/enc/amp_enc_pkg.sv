// Encoder-internal definitions: the kinds of slot group that the segment sequencer issues into
// the code look-up and packing pipeline.
package amp_enc_pkg;

  typedef enum logic [1:0] {
    GrpRaw    = 2'd0,  // raw bit fields (headers, trailers), already in transmission order
    GrpFixed  = 2'd1,  // tokens, fixed Huffman codes
    GrpStored = 2'd2   // literal tokens of a stored block: their bytes as 8-bit fields
  } amp_grp_kind_e;

  localparam int unsigned SlotW = 32;  // widest field of one slot
  localparam int unsigned SlotLenW = 6;  // 0 .. 32
  localparam int unsigned GrpLenW = 9;  // bits of a merged group, at most 8 * 32

endpackage
