// amp_huff_pkg: definitions shared by the stages of the Huffman table builder: alphabet sizes,
// field widths, the request record that travels down the pipeline, and the constant functions
// of a bin (fixed-code length, extra bits) and of the code-length alphabet (transmission order).
// doc/compressed_output.rst ("Dynamic codes", "Block cost and the auto choice") defines what
// the builder computes; doc/units/huffman_builder.rst describes how.
package amp_huff_pkg;

  localparam int unsigned NumBins = amp_pkg::HistBins;  // 316
  localparam int unsigned LitBins = amp_pkg::LitLenSyms;  // 286
  localparam int unsigned BinW = amp_pkg::HistBinW;  // 9
  localparam int unsigned FreqW = amp_pkg::HistFreqW;  // 15
  localparam int unsigned CostW = amp_pkg::BlockCostW;  // 32
  localparam int unsigned BytesW = amp_pkg::BlockBytesW;  // 32
  localparam int unsigned CodeW = amp_pkg::HuffCodeW;  // 15
  localparam int unsigned LenW = amp_pkg::HuffLenW;  // 4
  localparam int unsigned MaxLen = 15;  // Lmax of the literal/length and distance codes
  localparam int unsigned ClMaxLen = 7;  // Lmax of the code-length code
  localparam int unsigned ClSyms = 19;  // code-length alphabet
  localparam int unsigned ClSymW = 5;
  localparam int unsigned ClFreqW = 9;  // at most 316 run-length symbols
  // Tree depths 0 .. NumDepths - 1. In a Huffman tree whose leaves weigh at least 1, the
  // ancestors of the deepest leaf, from the leaf up, weigh at least 1, 2, 3, 5, 8, ...
  // (each at least the sum of the two below it), so a leaf at depth d needs a root weight of
  // at least Fibonacci(d + 2); node weights below 2**16 (WeightW) keep d at most 22. Leaves of
  // weight 0 (pads) occur only in codes of two leaves.
  localparam int unsigned NumDepths = 24;
  localparam int unsigned CountW = 9;  // symbols of one code, up to 316
  localparam int unsigned RleExtraW = 7;  // extra bits of a run-length symbol (18: 7 bits)
  localparam int unsigned MaxRle = 320;  // run-length symbols of a block (at most 316)
  localparam int unsigned RleIdxW = 9;
  localparam int unsigned RleWordSyms = 4;  // run-length symbols a RAM word
  localparam int unsigned RleWords = MaxRle / RleWordSyms;
  localparam int unsigned RleWordW = $clog2(RleWords);
  localparam int unsigned RleEntryW = ClSymW + RleExtraW;
  localparam int unsigned HdrFixedBits = 17;  // BTYPE header 3 + HLIT 5 + HDIST 5 + HCLEN 4
  localparam int unsigned LaneW = 2;  // up to four compression lanes
  // Run sorter (amp_huff_runsort): keys are sorted in runs of RunKeys by a RunCells-cell
  // insertion sorter, the runs kept in a RAM and merged. RunCells leaves two cells past a full
  // run so that a run's insertion never waits for the previous run's drain.
  localparam int unsigned RunKeys = 32;
  localparam int unsigned RunCells = RunKeys + 2;

  // Level counts of one code: bits[d] is the number of leaves at depth d.
  typedef logic [NumDepths-1:0][CountW-1:0] amp_huff_bits_t;

  // Request record: what later stages need of a histogram, filled in S1 and carried along.
  typedef struct packed {
    logic [LaneW-1:0]  lane;        // lane that sent the histogram
    logic              lane_dyn;    // mode HuffDynamic: always the dynamic coding
    logic              blk_first;   // first block of its segment: p restarts at 0
    logic [BytesW-1:0] blk_bytes;   // source bytes of the block
    logic [CostW-1:0]  fixed_cost;  // 3 + sum f * (fixed length + extra bits)
    logic [CostW-1:0]  extra_bits;  // X: extra bits of the block's tokens
    logic [BinW-1:0]   nlit;        // 257..286
    logic [BinW-1:0]   ndist;       // 2..30
  } amp_huff_req_t;

  // Header bits after BTYPE, packed by the shared packer (amp_huff_pack) 64 bits a word: at
  // most HLIT, HDIST and HCLEN, 19 code-length code lengths, and MaxRle run-length symbols of
  // a 7-bit code and 7 extra bits each.
  localparam int unsigned HdrWordW = 64;
  localparam int unsigned HdrMaxBits = 14 + 3 * ClSyms + MaxRle * (ClMaxLen + RleExtraW);
  localparam int unsigned HdrWords = (HdrMaxBits + HdrWordW - 1) / HdrWordW;
  localparam int unsigned HdrWordIdxW = $clog2(HdrWords);
  localparam int unsigned HdrBitsW = $clog2(HdrWords * HdrWordW + 1);

  // Result of the code stage: coding, cost and what the output stage needs for the header.
  typedef struct packed {
    logic [LaneW-1:0]                lane;
    amp_pkg::amp_huff_e              choice;
    logic [CostW-1:0]                cost;
    logic [BinW-1:0]                 nlit;
    logic [BinW-1:0]                 ndist;
    logic [ClSymW-1:0]               ncl;
    logic [ClSyms-1:0][2:0]          cl_len;
    logic [ClSyms-1:0][ClMaxLen-1:0] cl_code_rev;
    logic [RleIdxW-1:0]              rle_count;
  } amp_huff_res_t;

  // Result of the packer, to a lane's output stage: coding, cost, header bits in the header RAM.
  typedef struct packed {
    logic [LaneW-1:0]    lane;
    amp_pkg::amp_huff_e  choice;
    logic [CostW-1:0]    cost;
    logic [HdrBitsW-1:0] hdr_bits;
  } amp_huff_rec_t;

  // Extra bits of a bin: length symbols 265..284, distance symbols 4..29 (Deflate
  // specification, section 3.2.5). Shifts only: the bin is a signal.
  function automatic logic [3:0] bin_extra(input logic [BinW-1:0] bin);
    logic [BinW-1:0] idx;
    logic [3:0] extra;
    extra = '0;
    if (bin >= BinW'(LitBins)) begin
      idx = bin - BinW'(LitBins);
      if (idx >= BinW'(4)) extra = 4'((idx - BinW'(2)) >> 1);
    end else if (bin >= BinW'(265) && bin <= BinW'(284)) begin
      idx   = bin - BinW'(257);
      extra = 4'((idx - BinW'(4)) >> 2);
    end
    return extra;
  endfunction

  // Fixed-code length of a bin (Deflate specification, section 3.2.6); distance codes are
  // 5 bits.
  function automatic logic [3:0] bin_fixed_len(input logic [BinW-1:0] bin);
    logic [3:0] len;
    if (bin >= BinW'(LitBins)) len = 4'd5;
    else if (bin < BinW'(144)) len = 4'd8;
    else if (bin < BinW'(256)) len = 4'd9;
    else if (bin < BinW'(280)) len = 4'd7;
    else len = 4'd8;
    return len;
  endfunction

  // Code-length alphabet in the order its lengths are sent (Deflate specification, 3.2.7).
  function automatic logic [ClSymW-1:0] cl_order(input int unsigned pos);
    logic [ClSymW-1:0] sym;
    case (pos)
      0: sym = 5'd16;
      1: sym = 5'd17;
      2: sym = 5'd18;
      3: sym = 5'd0;
      4: sym = 5'd8;
      5: sym = 5'd7;
      6: sym = 5'd9;
      7: sym = 5'd6;
      8: sym = 5'd10;
      9: sym = 5'd5;
      10: sym = 5'd11;
      11: sym = 5'd4;
      12: sym = 5'd12;
      13: sym = 5'd3;
      14: sym = 5'd13;
      15: sym = 5'd2;
      16: sym = 5'd14;
      17: sym = 5'd1;
      default: sym = 5'd15;
    endcase
    return sym;
  endfunction

  // A code of `len` bits, most significant bit first on the wire, bit-reversed over its length
  // so that it can be packed least significant bit first.
  function automatic logic [CodeW-1:0] code_reverse(input logic [CodeW-1:0] code,
                                                    input logic [LenW-1:0] len);
    logic [CodeW-1:0] rev;
    for (int unsigned b = 0; b < CodeW; b++) rev[b] = code[CodeW-1-b];
    return rev >> (CodeW - 32'(len));
  endfunction

endpackage
