// Amphora-CDE debug and performance unit definitions: the counter source map (the index of
// each per-cycle increment in amp_dbg_events' source vector), the PERF_SEL event encodings
// of the register map, and the conversion of a PERF_SEL value into a source index
// (doc/units/debug_perf.rst).
package amp_dbg_pkg;

  localparam int unsigned NumSrc = 128;
  localparam int unsigned SrcIdxW = $clog2(NumSrc);

  // Source map: global sources, then 24 per compression lane, then 6 per inflate lane.
  localparam int unsigned SrcNone = 0;
  localparam int unsigned SrcCycles = 1;
  localparam int unsigned SrcDoorbells = 2;
  localparam int unsigned SrcJobsDone = 3;
  localparam int unsigned SrcJobErrors = 4;
  localparam int unsigned SrcCacheFull = 5;
  localparam int unsigned SrcRdBeats = 6;
  localparam int unsigned SrcWrBeats = 7;
  localparam int unsigned SrcRdLatBin = 8;  // 8 bins
  localparam int unsigned SrcRdErrors = 16;
  localparam int unsigned SrcWrErrors = 17;
  localparam int unsigned SrcCmpBase = 20;
  localparam int unsigned SrcCmpStride = 24;
  localparam int unsigned SrcInfBase = SrcCmpBase + SrcCmpStride * amp_pkg::EvtCmpLanes;
  localparam int unsigned SrcInfStride = 6;
  // Offsets inside a compression lane's sources
  localparam int unsigned CmpBytesIn = 0;
  localparam int unsigned CmpBytesOut = 1;
  localparam int unsigned CmpTokLit = 2;
  localparam int unsigned CmpTokMatch = 3;
  localparam int unsigned CmpLenBin = 4;  // 8 bins
  localparam int unsigned CmpBankDrop = 12;
  localparam int unsigned CmpBlkStored = 13;
  localparam int unsigned CmpBlkFixed = 14;
  localparam int unsigned CmpBlkDynamic = 15;
  localparam int unsigned CmpStall = 16;  // stages 0 to 5
  // Offsets inside an inflate lane's sources
  localparam int unsigned InfBytesIn = 0;
  localparam int unsigned InfBytesOut = 1;
  localparam int unsigned InfSymbols = 2;
  localparam int unsigned InfBlocks = 3;
  localparam int unsigned InfStallDecode = 4;
  localparam int unsigned InfStallCopy = 5;

  // Increment bits each source can carry, by the map above (a byte count EvtBytesW bits, a
  // token count EvtTokW, a symbol count EvtInfSymW, every other event 1; an unused index and
  // a lane that configuration cfg lacks, none). The counters' source selects are built only
  // over these bits: a bit no source at that place carries is a constant 0 there, which
  // synthesis removes from every counter's select.
  localparam int unsigned MaskW = amp_pkg::EvtBytesW;

  typedef logic [NumSrc-1:0][MaskW-1:0] src_mask_t;

  function automatic logic [MaskW-1:0] bits_mask(input int unsigned bits);
    return MaskW'((1 << bits) - 1);
  endfunction

  function automatic src_mask_t src_mask(input int unsigned cfg);
    src_mask_t   mask;
    int unsigned lane;
    int unsigned off;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      mask[s] = '0;
      if (s >= SrcCycles && s <= SrcWrErrors) begin
        mask[s] = bits_mask(1);
      end else if (s >= SrcCmpBase && s < SrcInfBase) begin
        lane = (s - SrcCmpBase) / SrcCmpStride;
        off  = s - SrcCmpBase - lane * SrcCmpStride;
        if (lane < amp_cfg_pkg::num_cmp_lanes(cfg)) begin
          if (off == CmpBytesIn || off == CmpBytesOut) begin
            mask[s] = bits_mask(amp_pkg::EvtBytesW);
          end else if (off < CmpBlkStored) begin
            mask[s] = bits_mask(amp_pkg::EvtTokW);
          end else if (off < CmpStall + amp_pkg::EvtCmpStalls) begin
            mask[s] = bits_mask(1);
          end
        end
      end else if (s >= SrcInfBase) begin
        lane = (s - SrcInfBase) / SrcInfStride;
        off  = s - SrcInfBase - lane * SrcInfStride;
        if (lane < amp_cfg_pkg::num_inf_lanes(cfg)) begin
          if (off == InfBytesIn || off == InfBytesOut) begin
            mask[s] = bits_mask(amp_pkg::EvtBytesW);
          end else if (off == InfSymbols) begin
            mask[s] = bits_mask(amp_pkg::EvtInfSymW);
          end else begin
            mask[s] = bits_mask(1);
          end
        end
      end
    end
    return mask;
  endfunction

  // PERF_SEL.EVENT encodings (register map, amp_perf_event_e)
  typedef enum logic [7:0] {
    EvNone          = 8'h00,
    EvCycles        = 8'h01,
    EvDoorbells     = 8'h02,
    EvJobsDone      = 8'h03,
    EvJobErrors     = 8'h04,
    EvDescCacheFull = 8'h05,
    EvCmpBytesIn    = 8'h10,
    EvCmpBytesOut   = 8'h11,
    EvTokensLit     = 8'h12,
    EvTokensMatch   = 8'h13,
    EvMatchLenBin   = 8'h14,
    EvHashBankDrop  = 8'h15,
    EvBlocksStored  = 8'h16,
    EvBlocksFixed   = 8'h17,
    EvBlocksDynamic = 8'h18,
    EvInfBytesIn    = 8'h20,
    EvInfBytesOut   = 8'h21,
    EvInfSymbols    = 8'h22,
    EvInfBlocks     = 8'h23,
    EvStall         = 8'h30,
    EvAxiRdBeats    = 8'h40,
    EvAxiWrBeats    = 8'h41,
    EvAxiRdLatBin   = 8'h42,
    EvAxiRdErrors   = 8'h43,
    EvAxiWrErrors   = 8'h44
  } perf_event_e;

  // Stall stages of the inflate lanes (PERF_SEL.SUB of EvStall)
  localparam int unsigned StallDecodeSub = 6;
  localparam int unsigned StallCopySub = 7;

  // Source index of a PERF_SEL value; a lane, stage or bin that the configuration lacks, and
  // an undefined event, give SrcNone.
  function automatic logic [SrcIdxW-1:0] src_index(
      input logic [7:0] event_code, input logic [3:0] lane, input logic [3:0] sub,
      input int unsigned num_cmp_lanes, input int unsigned num_inf_lanes);
    int unsigned               cmp_base;
    int unsigned               inf_base;
    logic        [SrcIdxW-1:0] idx;
    logic                      cmp_ok;
    logic                      inf_ok;
    cmp_base = SrcCmpBase + SrcCmpStride * 32'(lane);
    inf_base = SrcInfBase + SrcInfStride * 32'(lane);
    cmp_ok   = 32'(lane) < num_cmp_lanes;
    inf_ok   = 32'(lane) < num_inf_lanes;
    idx      = SrcIdxW'(SrcNone);
    unique case (event_code)
      EvCycles:        idx = SrcIdxW'(SrcCycles);
      EvDoorbells:     idx = SrcIdxW'(SrcDoorbells);
      EvJobsDone:      idx = SrcIdxW'(SrcJobsDone);
      EvJobErrors:     idx = SrcIdxW'(SrcJobErrors);
      EvDescCacheFull: idx = SrcIdxW'(SrcCacheFull);
      EvCmpBytesIn:    if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpBytesIn);
      EvCmpBytesOut:   if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpBytesOut);
      EvTokensLit:     if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpTokLit);
      EvTokensMatch:   if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpTokMatch);
      EvMatchLenBin:   if (cmp_ok && sub < 4'd8) idx = SrcIdxW'(cmp_base + CmpLenBin + 32'(sub));
      EvHashBankDrop:  if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpBankDrop);
      EvBlocksStored:  if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpBlkStored);
      EvBlocksFixed:   if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpBlkFixed);
      EvBlocksDynamic: if (cmp_ok) idx = SrcIdxW'(cmp_base + CmpBlkDynamic);
      EvInfBytesIn:    if (inf_ok) idx = SrcIdxW'(inf_base + InfBytesIn);
      EvInfBytesOut:   if (inf_ok) idx = SrcIdxW'(inf_base + InfBytesOut);
      EvInfSymbols:    if (inf_ok) idx = SrcIdxW'(inf_base + InfSymbols);
      EvInfBlocks:     if (inf_ok) idx = SrcIdxW'(inf_base + InfBlocks);
      EvStall: begin
        if (cmp_ok && 32'(sub) < amp_pkg::EvtCmpStalls)
          idx = SrcIdxW'(cmp_base + CmpStall + 32'(sub));
        if (inf_ok && 32'(sub) == StallDecodeSub) idx = SrcIdxW'(inf_base + InfStallDecode);
        if (inf_ok && 32'(sub) == StallCopySub) idx = SrcIdxW'(inf_base + InfStallCopy);
      end
      EvAxiRdBeats:    idx = SrcIdxW'(SrcRdBeats);
      EvAxiWrBeats:    idx = SrcIdxW'(SrcWrBeats);
      EvAxiRdLatBin:   if (sub < 4'd8) idx = SrcIdxW'(SrcRdLatBin + 32'(sub));
      EvAxiRdErrors:   idx = SrcIdxW'(SrcRdErrors);
      EvAxiWrErrors:   idx = SrcIdxW'(SrcWrErrors);
      default:         idx = SrcIdxW'(SrcNone);
    endcase
    return idx;
  endfunction

endpackage
