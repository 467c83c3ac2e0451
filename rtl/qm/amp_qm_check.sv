// amp_qm_check: descriptor checks of the queue manager (combinational).
// Function: evaluates every descriptor check of the specification in parallel and reports
//   one flag per error code, in the order of their precedence, plus whether the completion
//   address is unusable (no record can be written: the queue takes a fault instead). A nop is
//   checked only for its flags, reserved bytes and completion address. Stateful jobs (exactly
//   one of first, middle and last) need a usable ctx_addr; the middle flag is defined for
//   decompress only, and alone. A gather job needs a non-empty list (BAD_LENGTH otherwise).
//   Formats 3 (Zstandard frames) and 4 (an LZ4 block) are decompress-only and stateless. This
//   build reports UNSUPPORTED for first or last alone on a compress job, format 3 or 4 on a
//   compress job, and format 3 or 4 on a stateful decompress job.
// Latency: combinational; the fetch registers the flags (stage A1) and picks the first (A2).
// Handshakes: none.
module amp_qm_check #(
    parameter int unsigned NumCmpLanes = 4,
    parameter int unsigned MaxPrime    = 32768
) (
    // Descriptor under check
    input  amp_pkg::amp_desc_t       desc_i,
    // Error flags in order of precedence
    output logic               [9:0] err_flags_o,
    // Completion address unusable (bits 63..48 set, or not 32-byte aligned)
    output logic                     cmpl_bad_o,
    // Opcode is a nop (completes without an engine)
    output logic                     is_nop_o
);

  // Flag positions, in the precedence order of the error codes.
  localparam int unsigned ChkOpcode = 0;
  localparam int unsigned ChkFormat = 1;
  localparam int unsigned ChkLevel = 2;
  localparam int unsigned ChkHuff = 3;
  localparam int unsigned ChkLanes = 4;
  localparam int unsigned ChkPrime = 5;
  localparam int unsigned ChkLength = 6;
  localparam int unsigned ChkAddr = 7;
  localparam int unsigned ChkFlags = 8;
  localparam int unsigned ChkUnsupported = 9;
  localparam logic [31:0] MaxSrcLen = 32'h2000_0000;

  logic [7:0] opcode;
  logic [7:0] format;
  logic [7:0] level;
  logic [7:0] huff;
  logic       is_cmp;
  logic       is_dec;
  logic       is_job;
  logic       is_zstd;
  logic       is_lz4;
  logic       first;
  logic       last;
  logic       middle;
  logic       stateful;
  logic       bad_middle;
  logic       gather;
  logic       cmpl_bad;

  always_comb begin
    opcode     = desc_i.opcode;
    format     = desc_i.format;
    level      = desc_i.level;
    huff       = desc_i.huff;
    is_cmp     = (opcode == 8'(amp_pkg::OpCompress));
    is_dec     = (opcode == 8'(amp_pkg::OpDecompress));
    is_job     = is_cmp || is_dec;
    is_nop_o   = (opcode == 8'(amp_pkg::OpNop));
    is_zstd    = (format == 8'(amp_pkg::FmtZstd));
    is_lz4     = (format == 8'(amp_pkg::FmtLz4));
    first      = desc_i.flags[amp_pkg::FlagFirstBit];
    last       = desc_i.flags[amp_pkg::FlagLastBit];
    middle     = desc_i.flags[amp_pkg::FlagMiddleBit];
    // Exactly one of first, last and middle marks a job of a stateful stream; middle with
    // first or last is BAD_FLAGS, so it must not reach the ctx_addr check (BAD_ADDR is first)
    stateful   = (first ^ last ^ middle) && !(first && last && middle);
    // The middle flag alone, and only on a decompress job
    bad_middle = middle && (first || last || !is_dec);
    gather     = desc_i.flags[amp_pkg::FlagGatherBit];
    cmpl_bad   = (desc_i.cmpl_addr[63:48] != '0) || (desc_i.cmpl_addr[4:0] != '0);
  end

  always_comb begin
    err_flags_o = '0;
    err_flags_o[ChkOpcode] = (opcode > 8'd2);
    err_flags_o[ChkFormat] = is_job && (format > 8'(amp_pkg::FmtLz4));
    err_flags_o[ChkLevel] = is_cmp && (level > 8'd1);
    err_flags_o[ChkHuff] = is_cmp && (huff > 8'd3);
    err_flags_o[ChkLanes] = is_cmp && (32'(desc_i.lanes) > NumCmpLanes);
    err_flags_o[ChkPrime] = is_cmp && (32'(desc_i.prime_len) > MaxPrime);
    err_flags_o[ChkLength] = is_job && ((is_dec && (desc_i.src_len == '0)) ||
                                        (desc_i.src_len >= MaxSrcLen) ||
                                        (gather && (desc_i.gather_count == '0)));
    err_flags_o[ChkAddr]   = cmpl_bad ||
                             (is_job && ((desc_i.src_addr[63:48] != '0) ||
                                         (desc_i.dst_addr[63:48] != '0))) ||
                             (is_job && stateful && ((desc_i.ctx_addr[63:48] != '0) ||
                                                     (desc_i.ctx_addr[5:0] != '0)));
    err_flags_o[ChkFlags]  = ((desc_i.flags & ~amp_pkg::FlagsDefinedMask) != '0) || bad_middle ||
                             (desc_i.reserved0 != '0) || (desc_i.reserved1 != '0) ||
                             (desc_i.reserved2 != '0);
    err_flags_o[ChkUnsupported] = (is_cmp && (stateful || is_zstd || is_lz4)) ||
                                  (is_dec && (is_zstd || is_lz4) && stateful);
    cmpl_bad_o = cmpl_bad;
  end

  // Fields a check does not look at: the engines use them.
  logic unused_fields;
  assign unused_fields = ^{desc_i.job_id, desc_i.dst_cap,
                           desc_i.src_addr[47:0], desc_i.dst_addr[47:0],
                           desc_i.cmpl_addr[47:5], desc_i.ctx_addr[47:6]};

endmodule
