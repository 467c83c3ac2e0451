// Inflate path definitions: lookup-table entry format, fixed-code tables
// (DEFLATE Compressed Data Format Specification, section 3.2.5 and 3.2.6) and the command
// format from an inflate lane to its copy engine. doc/units/inflate_lane.rst describes them.
package amp_inf_pkg;

  // Lookup-table geometry.
  localparam int unsigned LitRootBits = 9;
  localparam int unsigned LitTableWords = 1024;
  localparam int unsigned DistRootBits = 6;
  localparam int unsigned DistRootWords = 64;
  localparam int unsigned LitAddrW = $clog2(LitTableWords);
  // The litlen table is four banks of 256 words: table address a is word {a[9], a[6:0]} of
  // bank a[8:7], so a root code's replicas (stride 2**len) fall in all banks with one word
  // address, and the root (a < 512) and the second-level region (a >= 512) share the banks.
  localparam int unsigned LitBanks = 4;
  localparam int unsigned LitBankWords = LitTableWords / LitBanks;
  localparam int unsigned LitBankAddrW = $clog2(LitBankWords);
  // Second-level distance tables: one RAM, tables aligned below the top.
  localparam int unsigned DistSubWords = 1024;
  localparam int unsigned DistAddrW = $clog2(DistSubWords);

  // Code lengths (DEFLATE Compressed Data Format Specification, section 3.2.7).
  localparam int unsigned MaxCodeBits = 15;
  localparam int unsigned ClSyms = 19;
  localparam int unsigned ClMaxBits = 7;
  localparam int unsigned MaxLitSyms = 286;
  localparam int unsigned MaxDistSyms = 30;
  localparam int unsigned MaxLens = MaxLitSyms + MaxDistSyms;
  localparam int unsigned LenIdxW = 9;
  // Table fill: symbols in groups of 16 for the zero-length skip
  localparam int unsigned LenGrpBits = 4;
  localparam int unsigned LenGrpSyms = 1 << LenGrpBits;
  localparam int unsigned LenGrpW = LenIdxW - LenGrpBits;
  // Fixed code: 288 literal/length and 32 distance symbols
  localparam int unsigned FixedLitSyms = 288;
  localparam int unsigned FixedDistSyms = 32;
  // Next code of each length (index 1 to 15) of a canonical code; bit 15 set at the end
  localparam int unsigned NextCodeW = MaxCodeBits + 1;
  typedef logic [MaxCodeBits:1][NextCodeW-1:0] amp_inf_next_t;

  // Largest bits of one litlen symbol with its distance: 15 + 5 + 15 + 13.
  localparam int unsigned MaxTokenBits = 48;
  // Valid bits the loop needs ahead of the pointer to decode and prefetch the next index.
  localparam int unsigned LoopMinAvail = MaxTokenBits + LitRootBits;
  localparam int unsigned WinW = 64;

  // Owner of the bit buffer's advance (one-hot, registered by the lane controller from its next
  // state): the controller (block headers, stored data, trailer, restore), the zlib/gzip header
  // parser, the dynamic header parser, the decode loop, the Zstandard frame walk
  localparam int unsigned AdvByCtrl = 0;
  localparam int unsigned AdvByHdr = 1;
  localparam int unsigned AdvByDyn = 2;
  localparam int unsigned AdvByDec = 3;
  localparam int unsigned AdvByZstd = 4;
  localparam int unsigned AdvOwners = 5;

  typedef enum logic [2:0] {
    KindLit  = 3'd0,
    KindLen  = 3'd1,
    KindDist = 3'd2,
    KindEob  = 3'd3,
    KindSub  = 3'd4,
    KindBad  = 3'd5
  } amp_inf_kind_e;

  // One lookup-table entry. total = code_len + extra, so the decode loop needs no add.
  typedef struct packed {
    amp_inf_kind_e kind;
    logic [3:0]    code_len;
    logic [3:0]    extra;     // extra bits; for KindSub the index width of the table
    logic [4:0]    total;
    logic [15:0]   value;     // literal, length base, distance base or table offset
  } amp_inf_entry_t;

  localparam int unsigned EntryW = $bits(amp_inf_entry_t);

  // Commands from the lane to the copy engine.
  typedef enum logic [1:0] {
    CmdLit  = 2'd0,
    CmdCopy = 2'd1,
    CmdEnd  = 2'd2
  } amp_copy_op_e;

  localparam int unsigned CopyBytes = amp_cfg_pkg::CopyBytesPerCycle;
  localparam int unsigned CopyCntW = $clog2(CopyBytes + 1);

  // Context record of stateful jobs (doc/descriptors.rst, "Context record"): its size, and the
  // byte offset of the end of the history field (the replay field's start)
  localparam int unsigned CtxRecordBytes = 34880;
  localparam int unsigned CtxHistEnd = 32832;

  // Resume point codes of the context record (doc/descriptors.rst, "Context record")
  localparam logic [2:0] ResumeHeader = 3'd0;
  localparam logic [2:0] ResumeBlock = 3'd1;
  localparam logic [2:0] ResumeStored = 3'd2;
  localparam logic [2:0] ResumeFixed = 3'd3;
  localparam logic [2:0] ResumeDynamic = 3'd4;
  localparam logic [2:0] ResumeTrailer = 3'd5;

  // Where a restore goes on (amp_inf_restore to the lane controller): the state of the
  // resume point, or first the tables of its block (a replayed dynamic header, the fixed code)
  typedef enum logic [2:0] {
    RsNextHeader,
    RsNextBlock,
    RsNextStored,
    RsNextDecode,
    RsNextTrailer,
    RsNextReplay,
    RsNextFixedFill
  } amp_inf_rs_next_e;

  // Command modes (doc/units/copy_engine.rst, "Context record"): OUT writes the history and
  // the output (the normal mode), HIST only the history (a restore), RAW only the output and
  // leaves the history and the output position unchanged (the writes of a save).
  typedef enum logic [1:0] {
    ModeOut  = 2'd0,
    ModeHist = 2'd1,
    ModeRaw  = 2'd2
  } amp_copy_mode_e;

  // CmdLit: bytes 1..16 in data. CmdCopy: length in data[8:0], distance in data[31:16].
  typedef struct packed {
    amp_copy_mode_e         mode;
    amp_copy_op_e           op;
    logic [CopyCntW-1:0]    bytes;
    logic [CopyBytes*8-1:0] data;
  } amp_copy_cmd_t;

  localparam int unsigned CopyCmdW = $bits(amp_copy_cmd_t);

  // Length symbols 257..285: base and extra bits (DEFLATE Compressed Data Format
  // Specification, section 3.2.5).
  function automatic logic [8:0] len_base(input logic [4:0] idx);
    logic [8:0] b;
    unique case (idx)
      5'd0: b = 9'd3;
      5'd1: b = 9'd4;
      5'd2: b = 9'd5;
      5'd3: b = 9'd6;
      5'd4: b = 9'd7;
      5'd5: b = 9'd8;
      5'd6: b = 9'd9;
      5'd7: b = 9'd10;
      5'd8: b = 9'd11;
      5'd9: b = 9'd13;
      5'd10: b = 9'd15;
      5'd11: b = 9'd17;
      5'd12: b = 9'd19;
      5'd13: b = 9'd23;
      5'd14: b = 9'd27;
      5'd15: b = 9'd31;
      5'd16: b = 9'd35;
      5'd17: b = 9'd43;
      5'd18: b = 9'd51;
      5'd19: b = 9'd59;
      5'd20: b = 9'd67;
      5'd21: b = 9'd83;
      5'd22: b = 9'd99;
      5'd23: b = 9'd115;
      5'd24: b = 9'd131;
      5'd25: b = 9'd163;
      5'd26: b = 9'd195;
      5'd27: b = 9'd227;
      5'd28: b = 9'd258;
      default: b = 9'd0;
    endcase
    return b;
  endfunction

  function automatic logic [3:0] len_extra(input logic [4:0] idx);
    logic [3:0] e;
    if (idx < 5'd8 || idx == 5'd28) begin
      e = 4'd0;
    end else begin
      e = 4'((idx - 5'd4) >> 2);
    end
    return e;
  endfunction

  // Distance symbols 0..29: base and extra bits.
  function automatic logic [15:0] dist_base(input logic [4:0] sym);
    logic [15:0] b;
    logic [ 3:0] e;
    if (sym < 5'd4) begin
      b = 16'(sym) + 16'd1;
    end else begin
      e = 4'((sym >> 1) - 5'd1);
      b = (16'd1 << (e + 4'd1)) + 16'd1 + (16'(sym[0]) << e);
    end
    return b;
  endfunction

  function automatic logic [3:0] dist_extra(input logic [4:0] sym);
    return (sym < 5'd4) ? 4'd0 : 4'((sym >> 1) - 5'd1);
  endfunction

  // Order of the code-length code lengths in the block header
  function automatic logic [4:0] cl_order(input int unsigned i);
    logic [4:0] s;
    unique case (i)
      0: s = 5'd16;
      1: s = 5'd17;
      2: s = 5'd18;
      3: s = 5'd0;
      4: s = 5'd8;
      5: s = 5'd7;
      6: s = 5'd9;
      7: s = 5'd6;
      8: s = 5'd10;
      9: s = 5'd5;
      10: s = 5'd11;
      11: s = 5'd4;
      12: s = 5'd12;
      13: s = 5'd3;
      14: s = 5'd13;
      15: s = 5'd2;
      16: s = 5'd14;
      17: s = 5'd1;
      default: s = 5'd15;
    endcase
    return s;
  endfunction

  // Fixed code lengths (section 3.2.6)
  function automatic logic [3:0] fixed_lit_len(input logic [LenIdxW-1:0] sym);
    logic [3:0] l;
    if (sym < 9'd144) begin
      l = 4'd8;
    end else if (sym < 9'd256) begin
      l = 4'd9;
    end else if (sym < 9'd280) begin
      l = 4'd7;
    end else begin
      l = 4'd8;
    end
    return l;
  endfunction

  // Next codes of the fixed code: litlen 7 bits from 0, 8 bits from 48, 9 bits from 400;
  // distances 5 bits from 0; 2**len above the longest length
  function automatic amp_inf_next_t fixed_lit_next();
    amp_inf_next_t n;
    for (int unsigned l = 1; l <= MaxCodeBits; l++) n[l] = (l > 9) ? NextCodeW'(1 << l) : '0;
    n[8] = NextCodeW'(48);
    n[9] = NextCodeW'(400);
    return n;
  endfunction

  function automatic amp_inf_next_t fixed_dist_next();
    amp_inf_next_t n;
    for (int unsigned l = 1; l <= MaxCodeBits; l++) n[l] = (l > 5) ? NextCodeW'(1 << l) : '0;
    return n;
  endfunction

  // Entry of a litlen symbol 0..287 with a code of code_len bits.
  function automatic amp_inf_entry_t lit_entry(input logic [8:0] sym, input logic [3:0] code_len);
    amp_inf_entry_t       ent;
    logic           [4:0] idx;
    idx          = 5'(sym - 9'd257);
    ent.code_len = code_len;
    ent.extra    = 4'd0;
    ent.value    = 16'(sym[7:0]);
    ent.kind     = KindLit;
    if (sym == 9'd256) begin
      ent.kind = KindEob;
    end else if (sym > 9'd285) begin
      ent.kind = KindBad;
    end else if (sym > 9'd256) begin
      ent.kind  = KindLen;
      ent.extra = len_extra(idx);
      ent.value = 16'(len_base(idx));
    end
    ent.total = 5'(code_len) + 5'(ent.extra);
    return ent;
  endfunction

  // Entry of a distance symbol 0..31 with a code of code_len bits.
  function automatic amp_inf_entry_t dist_entry(input logic [4:0] sym, input logic [3:0] code_len);
    amp_inf_entry_t ent;
    ent.code_len = code_len;
    if (sym > 5'd29) begin
      ent.kind  = KindBad;
      ent.extra = 4'd0;
      ent.value = 16'd0;
    end else begin
      ent.kind  = KindDist;
      ent.extra = dist_extra(sym);
      ent.value = dist_base(sym);
    end
    ent.total = 5'(code_len) + 5'(ent.extra);
    return ent;
  endfunction

endpackage
