// Encoder-internal definitions: the kinds of slot group that the segment sequencer issues into
// the code look-up and packing pipeline, slot widths, and the form in which the code tables
// hold a dynamic Huffman code.
package amp_enc_pkg;

  typedef enum logic [1:0] {
    GrpRaw    = 2'd0,  // raw bit fields (headers, trailers, stored bytes), transmission order
    GrpFixed  = 2'd1,  // tokens, fixed Huffman codes
    GrpStored = 2'd2,  // literal tokens of a stored block: their bytes as 8-bit fields
    GrpDyn    = 2'd3   // tokens, dynamic Huffman codes from the code tables
  } amp_grp_kind_e;

  // A slot holds one token or one raw field. The widest token is a dynamic match: length code
  // (up to 15 bits), length extra bits (5), distance code (15) and distance extra bits (13).
  localparam int unsigned SlotW = 48;
  localparam int unsigned SlotLenW = 6;  // 0 .. 48
  localparam int unsigned GrpLenW = 9;  // bits of a merged group, at most 8 * 48

  // Table entry of a dynamic code: the bit-reversed code with a marker bit just above it,
  // entry = 1 << len | code_rev. Sixteen bits hold any code of up to 15 bits, so that four
  // entries fill one 64-bit RAM row; the length is the position of the marker.
  localparam int unsigned EntryW = 16;
  localparam int unsigned CodeLenW = 4;

  // Code-table bins held in flops: 256 .. 285 (end-of-block and length symbols) and the
  // distance symbols; literals 0 .. 255 are in the RAM copies.
  localparam int unsigned HiSyms = 30;
  localparam int unsigned HiIdxW = 5;

  // Builds a table entry from a code (bit-reversed, ready to send least significant bit first)
  // and its length.
  function automatic logic [EntryW-1:0] entry_make(input logic [14:0] code_rev,
                                                   input logic [CodeLenW-1:0] len);
    logic [EntryW-1:0] mask;
    mask = (EntryW'(1) << len) - EntryW'(1);
    return (EntryW'(1) << len) | (EntryW'(code_rev) & mask);
  endfunction

  // Length of a table entry: the position of its highest set bit.
  function automatic logic [CodeLenW-1:0] entry_len(input logic [EntryW-1:0] e);
    logic [CodeLenW-1:0] len;
    len = '0;
    for (int unsigned i = 1; i < EntryW; i++) begin
      if (e[i]) len = CodeLenW'(i);
    end
    return len;
  endfunction

  // Code bits of a table entry (the marker cleared), with all bits above the length zero.
  function automatic logic [EntryW-2:0] entry_code(input logic [EntryW-1:0] e,
                                                   input logic [CodeLenW-1:0] len);
    logic [EntryW-1:0] mask;
    mask = (EntryW'(1) << len) - EntryW'(1);
    return (EntryW - 1)'(e & mask);
  endfunction

endpackage
