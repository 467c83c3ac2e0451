// Amphora-CDE shared definitions: descriptor and completion record layouts, field encodings,
// error codes, the token format, job tags and results, register-bus payloads and the register
// map's region bases.
//
// Memory layouts are little-endian: byte 0 of a record is bits [7:0] of its packed struct, so
// the first field of a record in memory is the last member of the struct. doc/descriptors.rst
// gives the same layouts by byte offset.
package amp_pkg;

  // ---------------------------------------------------------------------------------------------
  // Descriptor (64 bytes) and its field encodings
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescW = DescBytes * 8;
  localparam int unsigned CmplBytes = 32;
  localparam int unsigned CmplW = CmplBytes * 8;
  localparam int unsigned GatherEntryBytes = 16;

  localparam int unsigned MaxPrimeBytes = 32768;
  localparam int unsigned MatchLenMin = 3;
  localparam int unsigned MatchLenMax = 258;
  localparam int unsigned DeflateWindowBytes = 32768;
  // Longest segment a compression lane takes (doc/compressed_output.rst, "Segments") and
  // the width of the lane's byte positions, which count a segment's priming and segment bytes
  // (checked at elaboration in amp_match_lane).
  localparam int unsigned SegBytesMax = 524288;
  localparam int unsigned LanePosW = 20;
  // Largest array kept in flops; a larger one goes behind the RAM wrappers (the physical flow
  // takes no larger flop memory; amp_ram_1p and amp_ram_2p map by the same limit).
  localparam int unsigned FlopArrayMaxBits = 4096;
  // Write commands of one write-DMA requester accepted and not yet reported done (the write
  // DMA's response side holds one record each; doc/units/write_dma.rst, "Responses").
  localparam int unsigned WrCmdsInFlight = 4;

  typedef enum logic [7:0] {
    OpNop        = 8'd0,
    OpCompress   = 8'd1,
    OpDecompress = 8'd2
  } amp_opcode_e;

  typedef enum logic [7:0] {
    FmtRaw  = 8'd0,
    FmtZlib = 8'd1,
    FmtGzip = 8'd2,
    FmtZstd = 8'd3,  // Zstandard frames, decompress only
    FmtLz4  = 8'd4   // one LZ4 block, decompress only
  } amp_format_e;

  typedef enum logic [7:0] {
    LevelFast    = 8'd0,
    LevelDefault = 8'd1
  } amp_level_e;

  typedef enum logic [7:0] {
    HuffStored  = 8'd0,
    HuffFixed   = 8'd1,
    HuffDynamic = 8'd2,
    HuffAuto    = 8'd3
  } amp_huff_e;

  // Descriptor flag bits (byte 5).
  localparam int unsigned FlagFirstBit = 0;  // first job of a stateful stream
  localparam int unsigned FlagLastBit = 1;  // last job of a stateful stream
  localparam int unsigned FlagGatherBit = 2;  // src_addr points to a gather list
  localparam int unsigned FlagIrqBit = 3;  // send the queue's MSI after the completion record
  localparam int unsigned FlagMiddleBit = 4;  // middle job of a stateful stream
  localparam logic [7:0] FlagsDefinedMask = 8'h1f;

  typedef struct packed {
    logic [31:0] reserved2;     // bytes 60..63, must be zero
    logic [31:0] reserved1;     // bytes 56..59, must be zero
    logic [15:0] reserved0;     // bytes 54..55, must be zero
    logic [15:0] gather_count;  // bytes 52..53, gather-list entries when FlagGather is set
    logic [31:0] job_id;        // bytes 48..51, software tag returned in the completion
    logic [63:0] ctx_addr;      // bytes 40..47, context record of a stateful job
    logic [63:0] cmpl_addr;     // bytes 32..39, completion record address (32-byte aligned)
    logic [63:0] dst_addr;      // bytes 24..31, destination buffer
    logic [31:0] dst_cap;       // bytes 20..23, destination capacity in bytes
    logic [31:0] src_len;       // bytes 16..19, source length in bytes
    logic [63:0] src_addr;      // bytes  8..15, source buffer or gather list
    logic [15:0] prime_len;     // bytes  6..7, dictionary priming bytes (0 to 32768)
    logic [7:0]  flags;         // byte   5
    logic [7:0]  lanes;         // byte   4, compression lanes (0: all lanes)
    amp_huff_e   huff;          // byte   3
    amp_level_e  level;         // byte   2
    amp_format_e format;        // byte   1
    amp_opcode_e opcode;        // byte   0
  } amp_desc_t;

  // ---------------------------------------------------------------------------------------------
  // Error codes (completion record byte 1). doc/descriptors.rst lists the condition of each and
  // the bit offset that the completion reports with it.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [7:0] {
    ErrNone            = 8'h00,
    // Descriptor field errors.
    ErrBadOpcode       = 8'h01,
    ErrBadFormat       = 8'h02,
    ErrBadLevel        = 8'h03,
    ErrBadHuff         = 8'h04,
    ErrBadLanes        = 8'h05,
    ErrBadPrime        = 8'h06,
    ErrBadLength       = 8'h07,
    ErrBadAddr         = 8'h08,
    ErrBadFlags        = 8'h09,
    ErrUnsupported     = 8'h0a,
    // Memory errors.
    ErrRdSlverr        = 8'h10,
    ErrRdDecerr        = 8'h11,
    ErrWrSlverr        = 8'h12,
    ErrWrDecerr        = 8'h13,
    ErrGatherList      = 8'h14,  // gather job: read past the list's elements, or a bad entry
    // Job control.
    ErrAborted         = 8'h18,
    ErrOutOverflow     = 8'h19,
    // Inflate: zlib and gzip wrappers.
    ErrHdrCheck        = 8'h20,
    ErrHdrMethod       = 8'h21,
    ErrHdrWindow       = 8'h22,
    ErrHdrFlags        = 8'h23,
    ErrHdrCrc          = 8'h24,
    ErrHdrDict         = 8'h25,
    // Inflate: block layer.
    ErrBlockType       = 8'h26,
    ErrStoredLen       = 8'h27,
    ErrTooManySyms     = 8'h28,
    ErrClSet           = 8'h29,
    ErrBlRepeat        = 8'h2a,
    ErrMissingEob      = 8'h2b,
    ErrLitLenSet       = 8'h2c,
    ErrDistSet         = 8'h2d,
    ErrLitLenCode      = 8'h2e,
    ErrDistCode        = 8'h2f,
    ErrDistTooFar      = 8'h30,
    // Inflate: trailer and input.
    ErrDataCheck       = 8'h31,
    ErrLengthCheck     = 8'h32,
    ErrInputEnd        = 8'h33,
    // Inflate: stateful jobs.
    ErrCtxInvalid      = 8'h34,
    // Zstandard frames: frame and block layer.
    ErrZstdMagic       = 8'h40,
    ErrZstdReserved    = 8'h41,
    ErrZstdWindow      = 8'h42,
    ErrZstdDict        = 8'h43,
    ErrZstdBlockType   = 8'h44,
    ErrZstdBlockSize   = 8'h45,
    // Zstandard frames: literals and sequences sections.
    ErrZstdLiterals    = 8'h46,
    ErrZstdHufTree     = 8'h47,
    ErrZstdHufStream   = 8'h48,
    ErrZstdTreeless    = 8'h49,
    ErrZstdFseTable    = 8'h4a,
    ErrZstdSeqHeader   = 8'h4b,
    ErrZstdSeqStream   = 8'h4c,
    ErrZstdLitOverrun  = 8'h4d,
    ErrZstdOffset      = 8'h4e,
    ErrZstdBlockOutput = 8'h4f,
    // Zstandard frames: frame end.
    ErrZstdChecksum    = 8'h50,
    ErrZstdContentSize = 8'h51,
    // Zstandard compressed blocks: a match offset past the lane's 32 KiB history (this build).
    ErrZstdHistory     = 8'h52,
    // LZ4 blocks: a match offset of 0 or past the bytes written; past the lane's 32 KiB
    // history in a gather job (this build).
    ErrLz4Offset       = 8'h60,
    ErrLz4History      = 8'h61
  } amp_err_e;

  typedef enum logic [7:0] {
    CmplOk    = 8'd0,
    CmplError = 8'd1
  } amp_cmpl_status_e;

  localparam int unsigned CmplFlagValidBit = 7;

  typedef struct packed {
    logic [31:0]      end_stamp;       // bytes 28..31, cycle of the completion write
    logic [31:0]      start_stamp;     // bytes 24..27, cycle the doorbell was seen
    logic [31:0]      err_bit_offset;  // bytes 20..23, first bad bit of the source
    logic [31:0]      checksum;        // bytes 16..19, CRC-32 (gzip, raw) or Adler-32 (zlib)
    logic [31:0]      produced;        // bytes 12..15, bytes written to the destination
    logic [31:0]      consumed;        // bytes  8..11, source bytes consumed
    logic [31:0]      job_id;          // bytes  4..7
    logic [7:0]       flags;           // byte   3, bit 7 set in every record written
    logic [7:0]       queue;           // byte   2
    amp_err_e         err_code;        // byte   1
    amp_cmpl_status_e status;          // byte   0
  } amp_cmpl_t;

  // ---------------------------------------------------------------------------------------------
  // Jobs between the queue manager and the engines
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned QueueIdxW = 6;
  localparam int unsigned CacheSlotW = $clog2(amp_cfg_pkg::DescCacheEntries);

  // A job is named by its queue and its slot in the shared descriptor cache; the slot also
  // holds the job's place in its queue's completion order.
  typedef struct packed {
    logic [QueueIdxW-1:0]  queue;
    logic [CacheSlotW-1:0] slot;
  } amp_job_tag_t;

  typedef struct packed {
    amp_err_e    err_code;
    logic [31:0] consumed;
    logic [31:0] produced;
    logic [31:0] checksum;
    logic [31:0] err_bit_offset;
  } amp_job_result_t;

  // Job classes of a path's intake, each with its own readiness (req_class_ready of
  // amp_job_if): a compress job of one segment goes whole to a free lane, a job of more than
  // one segment to a free entry of the segment scheduler's job table. Every decompress job is
  // of class JobWhole.
  typedef enum logic {
    JobWhole = 1'b0,
    JobMulti = 1'b1
  } amp_job_class_e;
  localparam int unsigned NumJobClasses = 2;

  // Segment count above 1 (doc/compressed_output.rst): n = min(L, max(1, ceil(N / 65536)))
  // exceeds 1 when L >= 2 and N > 65536; with n = 1, ceil(N / n) > 524288 raises it. L is the
  // descriptor's lanes, 0 meaning all num_lanes lanes of the configuration.
  localparam logic [31:0] SegSplitBytes = 32'd65536;
  localparam logic [31:0] SegMaxBytes = 32'd524288;

  function automatic amp_job_class_e cmp_job_class(
      input logic [7:0] lanes, input logic [31:0] src_len, input logic [7:0] num_lanes);
    logic [7:0] lanes_eff;
    lanes_eff = (lanes == '0) ? num_lanes : lanes;
    return (((lanes_eff >= 8'd2) && (src_len > SegSplitBytes)) || (src_len > SegMaxBytes)) ?
        JobMulti : JobWhole;
  endfunction


  // Segment command: one contiguous piece of a compress job given to one lane. The lane's
  // feeder, match search, token buffer and encoder each take a copy.
  typedef struct packed {
    amp_job_tag_t tag;
    amp_format_e  format;
    amp_level_e   level;
    amp_huff_e    huff;
    logic         first;      // segment opens the stream: zlib or gzip header
    logic         last;       // segment closes the stream: final block and trailer
    logic [15:0]  prime_len;  // bytes before the segment that prime the dictionary
    logic [31:0]  seg_len;    // bytes of the segment itself
    logic [63:0]  src_addr;   // address of the first priming byte (segment start - prime_len)
    logic [63:0]  dst_addr;   // where the segment's compressed bytes go
    logic [31:0]  dst_cap;    // bytes available at dst_addr
  } amp_seg_t;

  // ---------------------------------------------------------------------------------------------
  // LZ77 token: a literal byte, or a match of length 3..258 at distance 1..32768.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TokLenW = 9;
  localparam int unsigned TokDistW = 16;

  typedef struct packed {
    logic                is_match;
    logic [TokLenW-1:0]  len_lit;   // match length, or the literal in bits [7:0]
    logic [TokDistW-1:0] distance;  // match distance; zero for a literal
  } amp_tok_t;

  localparam int unsigned TokW = $bits(amp_tok_t);

  // ---------------------------------------------------------------------------------------------
  // Block histograms and dynamic code tables (doc/compressed_output.rst, "Dynamic codes").
  // Bin b of a histogram read-out is literal/length symbol b for b < 286 and distance symbol
  // b - 286 for 286 <= b < 316; code-table entries are numbered the same way.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LitLenSyms = 286;
  localparam int unsigned DistSyms = 30;
  localparam int unsigned HistBins = LitLenSyms + DistSyms;
  localparam int unsigned HistBinW = $clog2(HistBins);
  localparam int unsigned HistFreqW = 15;  // up to 16,384 tokens and the end-of-block code
  localparam int unsigned HuffCodeW = 15;  // longest literal/length or distance code
  localparam int unsigned HuffLenW = 4;
  localparam int unsigned BlockCostW = 32;  // block cost in bits
  localparam int unsigned BlockBytesW = 32;  // source bytes covered by a token block

  // Beat kinds of a code-table result (amp_htab_if).
  typedef enum logic [1:0] {
    HtabInfo = 2'd0,  // the block's coding and cost; the result's first beat
    HtabCode = 2'd1,  // code-table entries, dynamic coding only
    HtabHdr  = 2'd2   // dynamic header bits after BTYPE, dynamic coding only
  } amp_htab_kind_e;

  // ---------------------------------------------------------------------------------------------
  // AXI response codes
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } amp_axi_resp_e;

  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // ---------------------------------------------------------------------------------------------
  // Register bus (core domain): one access at a time from the register block to a unit.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CsrAddrW = amp_cfg_pkg::AxilAddrW;
  localparam int unsigned CsrDataW = 32;

  typedef struct packed {
    logic                write;
    logic [CsrAddrW-1:0] addr;   // byte address, 4-byte aligned
    logic [CsrDataW-1:0] wdata;
    logic [3:0]          wstrb;
  } amp_csr_req_t;

  typedef struct packed {
    logic [CsrDataW-1:0] rdata;
    logic                error;  // unmapped address: AXI4-Lite SLVERR
  } amp_csr_rsp_t;

  // Register map regions (byte addresses on the AXI4-Lite port). doc/registers.rst has the map.
  localparam logic [CsrAddrW-1:0] RegGlobalBase = 16'h0000;  // register block
  localparam logic [CsrAddrW-1:0] RegCmpBase = 16'h0100;  // compression path status
  localparam logic [CsrAddrW-1:0] RegInfBase = 16'h0200;  // inflate path status
  localparam logic [CsrAddrW-1:0] RegQueueBase = 16'h1000;  // queue manager, 64 B per queue
  localparam logic [CsrAddrW-1:0] RegPerfBase = 16'h2000;  // counters
  localparam logic [CsrAddrW-1:0] RegTraceBase = 16'h2800;  // trace
  localparam logic [CsrAddrW-1:0] RegDebugBase = 16'h3000;  // halt, step, debug window
  localparam int unsigned RegQueueStride = 64;

  localparam logic [31:0] BlockId = 32'h414d_5043;  // "AMPC"
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

  // ---------------------------------------------------------------------------------------------
  // Debug and performance unit: events that the units register next to their source, one
  // structure per unit, sized for the largest configuration (doc/units/debug_perf.rst).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EvtCmpLanes = 4;  // compression lanes of the largest configuration
  localparam int unsigned EvtInfLanes = 2;  // inflate lanes of the largest configuration
  localparam int unsigned EvtLenBins = 8;  // match-length bins of MATCH_LEN_BIN
  localparam int unsigned EvtTokW = 4;  // tokens a beat, up to 8
  localparam int unsigned EvtBytesW = 6;  // bytes a beat, up to 32
  localparam int unsigned EvtCmpStalls = 6;  // STALL stages 0 to 5 of a compression lane
  localparam int unsigned EvtInfSymW = 2;  // literal/length symbols a cycle, up to 2
  localparam int unsigned DbgWinAddrW = 24;  // debug window word address (DBG_WIN_ADDR.ADDR)

  typedef struct packed {
    logic [EvtLenBins-1:0][EvtTokW-1:0] len_bin;      // match tokens per length bin
    logic [EvtBytesW-1:0]               bytes_in;     // segment bytes into the match search
    logic [EvtBytesW-1:0]               bytes_out;    // bytes on the write requester
    logic [EvtTokW-1:0]                 tok_lit;      // literal tokens
    logic [EvtTokW-1:0]                 tok_match;    // match tokens
    logic [EvtTokW-1:0]                 bank_drops;   // candidates lost to bank conflicts
    logic                               blk_stored;   // code-table answer: stored block
    logic                               blk_fixed;    // code-table answer: fixed block
    logic                               blk_dynamic;  // code-table answer: dynamic block
    logic [EvtCmpStalls-1:0]            stall;        // stage valid and not ready, by SUB
  } amp_cmp_lane_evt_t;

  typedef amp_cmp_lane_evt_t [EvtCmpLanes-1:0] amp_cmp_evt_t;

  typedef struct packed {
    logic [EvtBytesW-1:0]  bytes_in;      // bytes on the read requester's data handshake
    logic [EvtBytesW-1:0]  bytes_out;     // bytes on the write requester's data handshake
    logic                  stall_copy;    // write data valid and not ready (STALL SUB 7)
    logic [EvtInfSymW-1:0] symbols;       // literal/length symbols decoded (INF_SYMBOLS)
    logic                  block_end;     // end-of-block code or stored block end (INF_BLOCKS)
    logic                  stall_decode;  // decoder has a symbol and the copy engine no room
  } amp_inf_lane_evt_t;

  typedef amp_inf_lane_evt_t [EvtInfLanes-1:0] amp_inf_evt_t;

  // A job taken by an engine (request handshake of one path).
  typedef struct packed {
    logic         valid;
    amp_job_tag_t tag;
    amp_opcode_e  opcode;
    logic [31:0]  job_id;
  } amp_disp_evt_t;

  typedef struct packed {
    logic                  db_valid;       // doorbell accepted
    logic [QueueIdxW-1:0]  db_queue;
    logic [23:0]           db_tail;        // new tail index, bits 23:0
    amp_disp_evt_t         disp_cmp;       // job taken by the compression path
    amp_disp_evt_t         disp_inf;       // job taken by the inflate path
    logic                  cmpl_valid;     // completion taken for its record (fields below)
    logic [QueueIdxW-1:0]  cmpl_queue;
    logic [CacheSlotW-1:0] cmpl_slot;
    logic                  cmpl_nop;       // the job is a nop
    logic                  cmpl_local;     // ended in the queue manager, never dispatched
    amp_err_e              cmpl_err;
    logic [31:0]           cmpl_job_id;
    logic [31:0]           cmpl_start;     // doorbell stamp
    logic [31:0]           cmpl_consumed;
    logic [31:0]           cmpl_produced;
    logic                  cache_full;     // every descriptor-cache slot in use
    logic                  disp_idle;      // no job between the cache and the engines
  } amp_qm_evt_t;

endpackage
