// Zstandard decoding-table definitions shared by the table units (amp_zstd_fse_tab,
// amp_zstd_huf_tab) and the block decoder: table kinds and modes, the FSE and Huffman decoding
// table entry formats ("Zstandard Compression Format", sections "FSE decoding table" and
// "Huffman decoding table"). doc/units/zstd_tables.rst describes them.
package amp_zstd_pkg;

  // The constants serve the table units and the block decoder; a top that does not instance
  // every one of them leaves some unused, which is no error.
  /* verilator lint_off UNUSEDPARAM */

  // FSE table kinds: literal lengths, match lengths, offsets, Huffman weights.
  typedef enum logic [1:0] {
    FSE_LL,
    FSE_ML,
    FSE_OF,
    FSE_HUF
  } fse_kind_e;

  // FSE table modes built by amp_zstd_fse_tab (the repeat mode keeps the previous table and
  // is the block decoder's).
  typedef enum logic [1:0] {
    FSE_PREDEF,
    FSE_RLE,
    FSE_COMPRESSED
  } fse_mode_e;

  // FSE table geometry: the largest accuracy log of any kind, the state index width.
  localparam int unsigned FseMaxLog = 9;
  localparam int unsigned FseAddrW = 9;
  localparam int unsigned FseSymW = 6;
  localparam int unsigned FseNbW = 4;
  localparam int unsigned FseLogW = 4;

  // Maximum accuracy log and symbol count of each kind (section "FSE Table Description" and
  // "Huffman Tree Description": weights 0 to 11 for Huffman weights).
  localparam int unsigned FseLlMaxLog = 9;
  localparam int unsigned FseMlMaxLog = 9;
  localparam int unsigned FseOfMaxLog = 8;
  localparam int unsigned FseHufMaxLog = 6;
  localparam int unsigned FseLlMaxSym = 35;
  localparam int unsigned FseMlMaxSym = 52;
  localparam int unsigned FseOfMaxSym = 31;
  localparam int unsigned FseHufMaxSym = 11;

  // One FSE decoding table cell: the symbol, the bits to read and the baseline of the next
  // state (next state = base + the next nb_bits bits of the backward stream).
  typedef struct packed {
    logic [FseSymW-1:0]  sym;
    logic [FseNbW-1:0]   nb_bits;
    logic [FseAddrW-1:0] base;
  } fse_entry_t;

  // Huffman decoding table geometry: the format's largest prefix code length.
  localparam int unsigned HufMaxBits = 11;
  localparam int unsigned HufAddrW = 11;
  localparam int unsigned HufWeightW = 4;
  localparam int unsigned HufMaxWeight = 11;
  localparam int unsigned HufMaxSyms = 256;

  // One Huffman decoding table entry: the symbol and its code length.
  typedef struct packed {
    logic [7:0] sym;
    logic [3:0] nb_bits;
  } huf_entry_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
