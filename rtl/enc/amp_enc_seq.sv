// amp_enc_seq: segment sequencer of the encoder.
// Function: for each segment command opens the write (dst_addr, dst_cap), then issues one slot
//   group a cycle into the code and packing pipeline, in the order doc/compressed_output.rst
//   defines: zlib or gzip header (first segment); per token block its coding (fixed: 3-bit
//   header, rows, end-of-block code; dynamic: 3-bit header, the builder's header rows, rows
//   and end-of-block code with table set use_sel; stored under huff=auto: the block's source
//   bytes re-read in pieces of up to 65535 bytes while its rows are dropped), or for a stored
//   segment stored blocks of up to 65535 bytes of the feeder's literal rows; then the empty
//   stored block (not the last segment) or the aligned zlib/gzip trailer (last segment), then
//   the flush group. It then waits for the write DMA's done and reports the segment result.
// Blocks of a dynamic or auto segment start when both the token buffer's block record and the
//   builder's coding of the block are there (both come in block order).
// A token row with row_seg_end_i ends the segment's data in every state, so an input that was
//   cut short (abort, read error) still ends the segment.
// Latency: a row taken in cycle n is in the group register in cycle n+1.
// Handshakes: seg, blk, row, info, hdr, rr_cmd, rr_rsp, cmd, wdone and done are AXI-style; a
//   group is issued only in a cycle with adv_i high. trl_valid_i is a level. blk_wait_o: idle,
//   or waiting for the next block's record or a stored segment's first row (a level).
module amp_enc_seq #(
    parameter  int unsigned Config  = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W       = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW  = $clog2(W + 1),
    localparam int unsigned DataW   = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned DBytesW = $clog2(DataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Pipeline enable
    input logic adv_i,
    // Segment command
    input logic seg_valid_i,
    output logic seg_ready_o,
    input amp_pkg::amp_seg_t seg_i,
    // Block records from the token buffer
    input logic blk_valid_i,
    output logic blk_ready_o,
    input logic blk_seg_end_i,
    input logic [31:0] blk_bytes_i,
    // Token rows from the token buffer
    input logic row_valid_i,
    output logic row_ready_o,
    input amp_pkg::amp_tok_t [W-1:0] row_tok_i,
    input logic [CountW-1:0] row_count_i,
    input logic row_blk_end_i,
    input logic row_seg_end_i,
    // Block codings, header rows and table sets (amp_enc_tab)
    input logic info_valid_i,
    output logic info_ready_o,
    input amp_pkg::amp_huff_e info_choice_i,
    input logic hdr_valid_i,
    output logic hdr_ready_o,
    input logic [W-1:0][31:0] hdr_bits_i,
    input logic [CountW-1:0] hdr_count_i,
    input logic hdr_end_i,
    input logic [5:0] hdr_last_nbits_i,
    input logic [1:0] set_full_i,
    // Source re-read of a block stored under huff=auto: range command and returned bytes
    output logic rr_cmd_valid_o,
    input logic rr_cmd_ready_i,
    output logic [amp_cfg_pkg::AxiAddrW-1:0] rr_cmd_addr_o,
    output logic [31:0] rr_cmd_len_o,
    input logic rr_rsp_valid_i,
    output logic rr_rsp_ready_o,
    input logic [DataW-1:0] rr_rsp_data_i,
    input logic [DBytesW-1:0] rr_rsp_bytes_i,
    input logic rr_rsp_last_i,
    input logic [1:0] rr_rsp_err_i,
    // Trailer values (level)
    input logic trl_valid_i,
    input logic [31:0] trl_checksum_i,
    input logic [31:0] trl_isize_i,
    // Write command and its completion
    output logic cmd_valid_o,
    input logic cmd_ready_i,
    output logic [amp_cfg_pkg::AxiAddrW-1:0] cmd_addr_o,
    output logic [31:0] cmd_cap_o,
    input logic wdone_valid_i,
    output logic wdone_ready_o,
    input amp_pkg::amp_err_e wdone_err_i,
    input logic [31:0] wdone_bytes_i,
    // Slot group to the pipeline (registered)
    output logic grp_valid_o,
    output amp_enc_pkg::amp_grp_kind_e grp_kind_o,
    output amp_pkg::amp_tok_t [W-1:0] grp_tok_o,
    output logic [W-1:0] grp_slot_en_o,
    output logic [W-1:0][31:0] grp_raw_val_o,
    output logic [W-1:0][amp_enc_pkg::SlotLenW-1:0] grp_raw_len_o,
    output logic grp_set_o,
    output logic grp_rel_o,
    output logic grp_align_o,
    output logic grp_flush_o,
    // Segment result
    output logic done_valid_o,
    input logic done_ready_i,
    output amp_pkg::amp_err_e done_err_o,
    output logic [31:0] done_bytes_o,
    // Status: a segment is taken; standing between blocks (for the debug unit's block hold)
    output logic busy_o,
    output logic blk_wait_o
);

  import amp_pkg::*;
  import amp_enc_pkg::*;

  localparam int unsigned StoredMax = 65535;
  localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW;
  localparam logic [7:0] ZlibCmf = 8'(((($clog2(amp_cfg_pkg::window_bytes(Config)) - 8) << 4) | 8));

  if (W < 4) begin : gen_check_w
    $fatal(1, "amp_enc_seq: a gzip header needs at least 4 slots per group");
  end
  if (W * 32 != DataW) begin : gen_check_rr
    $fatal(1, "amp_enc_seq: a re-read beat must fill one group of 32-bit fields");
  end

  // zlib FLG: FLEVEL in bits 7..6, FDICT 0, FCHECK making CMF * 256 + FLG a multiple of 31.
  function automatic logic [7:0] zlib_flg(input int unsigned flevel);
    int unsigned base;
    base = int'(ZlibCmf) * 256 + flevel * 64;
    return 8'(flevel * 64 + (31 - base % 31) % 31);
  endfunction

  localparam logic [7:0] ZlibFlgFast = zlib_flg(1);
  localparam logic [7:0] ZlibFlgDefault = zlib_flg(2);
  localparam amp_tok_t EobTok = '{is_match: 1'b0, len_lit: 9'd256, distance: '0};

  typedef enum logic [4:0] {
    StIdle,
    StCmd,
    StHdr,
    StBlk,
    StFixHdr,
    StDynSet,
    StDynHdr,
    StTok,
    StEob,
    StAutoCmd,
    StAStHdr,
    StAStLen,
    StAStData,
    StAStEnd,
    StStHdr,
    StStLen,
    StStData,
    StStDrain,
    StSegEnd,
    StEmptyHdr,
    StEmptyLen,
    StTrl,
    StFlush,
    StWait,
    StDone
  } amp_seq_state_e;

  amp_seq_state_e              state_q;
  amp_seq_state_e              state_d;
  amp_seg_t                    seg_q;
  logic                        tok_seg;  // fixed segment: block records only
  logic                        seg_fire;
  logic                        go;
  logic                        issue;

  // Segment and block state
  logic           [      31:0] seg_rem_q;
  logic           [      15:0] blk_rem_q;
  logic           [CountW-1:0] row_off_q;
  logic                        seg_end_q;
  logic                        blk_last_q;
  logic           [      31:0] blk_bytes_q;
  logic                        dyn_q;
  logic                        use_sel_q;
  logic                        drop_q;
  logic           [      31:0] src_off_q;
  logic           [ AddrW-1:0] src_base_q;
  amp_err_e                    err_q;
  amp_err_e                    rd_err_q;
  logic           [      31:0] bytes_q;

  // ---------------------------------------------------------------------------------------------
  // Stored-block arithmetic: pieces of min(65535, remaining) bytes. For a stored segment
  // seg_rem_q counts the segment's bytes; for a block stored under auto, the block's bytes.
  // ---------------------------------------------------------------------------------------------
  logic           [      15:0] st_len;
  logic                        st_more;
  logic           [CountW-1:0] st_avail;
  logic           [CountW-1:0] st_take;
  logic           [       W:0] st_take_mask;
  logic                        st_row_done;

  always_comb begin
    st_more      = (seg_rem_q > 32'(StoredMax));
    st_len       = st_more ? 16'(StoredMax) : seg_rem_q[15:0];
    st_avail     = row_count_i - row_off_q;
    st_take      = (blk_rem_q < 16'(st_avail)) ? CountW'(blk_rem_q) : st_avail;
    st_take_mask = ((W + 1)'(1) << st_take) - (W + 1)'(1);
    st_row_done  = (st_take == st_avail);
  end

  // ---------------------------------------------------------------------------------------------
  // Header, trailer and block-header fields
  // ---------------------------------------------------------------------------------------------
  logic [15:0] zlib_hdr;
  logic [ 7:0] gzip_xfl;
  logic [31:0] adler_be;
  logic        bfinal_blk;

  always_comb begin
    tok_seg = (seg_q.huff == HuffFixed);
    zlib_hdr = {(seg_q.level == LevelFast) ? ZlibFlgFast : ZlibFlgDefault, ZlibCmf};
    gzip_xfl = (seg_q.level == LevelFast) ? 8'h04 : 8'h00;
    bfinal_blk = seg_q.last && blk_last_q;
    adler_be = {
      trl_checksum_i[7:0], trl_checksum_i[15:8], trl_checksum_i[23:16], trl_checksum_i[31:24]
    };
  end

  // ---------------------------------------------------------------------------------------------
  // Progress: go is high when the current state's action completes this cycle
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    unique case (state_q)
      StIdle:    go = seg_valid_i;
      StCmd:     go = cmd_ready_i;
      StBlk:     go = tok_seg ? (adv_i && blk_valid_i) : (blk_valid_i && info_valid_i);
      StDynSet:  go = adv_i && set_full_i[use_sel_q];
      StDynHdr:  go = adv_i && hdr_valid_i;
      StTok:     go = adv_i && row_valid_i;
      StAutoCmd: go = (blk_bytes_q == '0) || rr_cmd_ready_i;
      StAStData: go = adv_i && rr_rsp_valid_i;
      StAStEnd:  go = !drop_q;
      StStData:  go = (blk_rem_q == '0) || (adv_i && row_valid_i);
      StStDrain: go = row_valid_i;
      StSegEnd:  go = 1'b1;
      StTrl:     go = adv_i && trl_valid_i;
      StWait:    go = wdone_valid_i;
      StDone:    go = done_ready_i;
      default:   go = adv_i;  // header, block-header, length and flush groups
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    if (go) begin
      unique case (state_q)
        StIdle:     state_d = StCmd;
        StCmd:      state_d = StHdr;
        StHdr:      state_d = (seg_q.huff == HuffStored) ? StStHdr : StBlk;
        StBlk: begin
          if (tok_seg || (info_choice_i == HuffFixed)) begin
            state_d = tok_seg ? StTok : StFixHdr;
          end else if (info_choice_i == HuffDynamic) begin
            state_d = StDynSet;
          end else begin
            state_d = StAutoCmd;
          end
        end
        StFixHdr:   state_d = StTok;
        StDynSet:   state_d = StDynHdr;
        StDynHdr:   if (hdr_end_i) state_d = StTok;
        StTok:      if (row_blk_end_i || row_seg_end_i) state_d = StEob;
        StEob:      state_d = seg_end_q ? StSegEnd : StBlk;
        StAutoCmd:  state_d = StAStHdr;
        StAStHdr:   state_d = StAStLen;
        StAStLen:   state_d = (blk_rem_q == '0) ? StAStEnd : StAStData;
        StAStData: begin
          if (rr_rsp_last_i) state_d = (seg_rem_q == 32'(blk_rem_q)) ? StAStEnd : StAStHdr;
        end
        StAStEnd:   state_d = seg_end_q ? StSegEnd : StBlk;
        StStHdr:    state_d = StStLen;
        StStLen:    state_d = StStData;
        StStData: begin
          if (blk_rem_q == '0) begin
            state_d = (seg_rem_q == '0) ? StStDrain : StStHdr;
          end else if (st_row_done && row_seg_end_i) begin
            state_d = StSegEnd;
          end
        end
        StStDrain:  if (row_seg_end_i) state_d = StSegEnd;
        StSegEnd: begin
          if (!seg_q.last) begin
            state_d = StEmptyHdr;
          end else begin
            state_d = (seg_q.format == FmtRaw) ? StFlush : StTrl;
          end
        end
        StEmptyHdr: state_d = StEmptyLen;
        StEmptyLen: state_d = StFlush;
        StTrl:      state_d = StFlush;
        StFlush:    state_d = StWait;
        StWait:     state_d = StDone;
        StDone:     state_d = StIdle;
        default:    state_d = StIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Group contents of each issuing state
  // ---------------------------------------------------------------------------------------------
  amp_grp_kind_e                       kind_d;
  amp_tok_t      [W-1:0]               tok_d;
  logic          [W-1:0]               slot_en_d;
  logic          [W-1:0][        31:0] raw_val_d;
  logic          [W-1:0][SlotLenW-1:0] raw_len_d;
  logic                                align_d;
  logic                                flush_d;
  logic                                rel_d;
  logic                                issuing;

  always_comb begin
    kind_d    = GrpRaw;
    tok_d     = row_tok_i;
    slot_en_d = '0;
    raw_val_d = '0;
    raw_len_d = '0;
    align_d   = 1'b0;
    flush_d   = 1'b0;
    rel_d     = 1'b0;
    issuing   = 1'b1;
    unique case (state_q)
      // zlib or gzip header of the first segment.
      StHdr: begin
        if (seg_q.first && (seg_q.format == FmtZlib)) begin
          slot_en_d    = W'(1);
          raw_val_d[0] = 32'(zlib_hdr);
          raw_len_d[0] = SlotLenW'(16);
        end else if (seg_q.first && (seg_q.format == FmtGzip)) begin
          slot_en_d    = W'(7);
          raw_val_d[0] = 32'h0008_8B1F;
          raw_len_d[0] = SlotLenW'(32);
          raw_val_d[1] = 32'h0000_0000;
          raw_len_d[1] = SlotLenW'(32);
          raw_val_d[2] = {16'h0000, 8'hFF, gzip_xfl};
          raw_len_d[2] = SlotLenW'(16);
        end
        issuing = (slot_en_d != '0);
      end
      // Fixed block header, BTYPE = 01: in a fixed segment with the block record.
      StBlk: begin
        slot_en_d    = W'(1);
        raw_val_d[0] = {29'd0, 2'b01, seg_q.last && blk_seg_end_i};
        raw_len_d[0] = SlotLenW'(3);
        issuing      = tok_seg;
      end
      StFixHdr: begin
        slot_en_d    = W'(1);
        raw_val_d[0] = {29'd0, 2'b01, bfinal_blk};
        raw_len_d[0] = SlotLenW'(3);
      end
      // Dynamic block header, BTYPE = 10, then the builder's header bits.
      StDynSet: begin
        slot_en_d    = W'(1);
        raw_val_d[0] = {29'd0, 2'b10, bfinal_blk};
        raw_len_d[0] = SlotLenW'(3);
      end
      StDynHdr: begin
        slot_en_d = W'(((W + 1)'(1) << hdr_count_i) - (W + 1)'(1));
        raw_val_d = hdr_bits_i;
        for (int unsigned s = 0; s < W; s++) begin
          raw_len_d[s] = SlotLenW'(32);
          if (hdr_end_i && (hdr_count_i == CountW'(s + 1))) raw_len_d[s] = hdr_last_nbits_i;
        end
      end
      // Token rows of a fixed or dynamic block.
      StTok: begin
        kind_d    = dyn_q ? GrpDyn : GrpFixed;
        slot_en_d = W'(((W + 1)'(1) << row_count_i) - (W + 1)'(1));
      end
      // End-of-block code: 7 zero bits (fixed) or symbol 256 from the tables (dynamic); the
      // dynamic one releases the block's table set as it passes the table read.
      StEob: begin
        slot_en_d = W'(1);
        if (dyn_q) begin
          kind_d   = GrpDyn;
          tok_d[0] = EobTok;
          rel_d    = 1'b1;
        end else begin
          raw_len_d[0] = SlotLenW'(7);
        end
      end
      // Stored header: BFINAL, BTYPE = 00; then LEN and NLEN after alignment to a byte.
      StAStHdr, StStHdr: begin
        slot_en_d    = W'(1);
        raw_val_d[0] = {31'd0, seg_q.last && !st_more && ((state_q == StStHdr) || blk_last_q)};
        raw_len_d[0] = SlotLenW'(3);
      end
      StAStLen, StStLen: begin
        slot_en_d    = W'(1);
        raw_val_d[0] = {~blk_rem_q, blk_rem_q};
        raw_len_d[0] = SlotLenW'(32);
        align_d      = 1'b1;
      end
      // Re-read bytes of a block stored under auto: one beat is W 32-bit fields.
      StAStData: begin
        raw_val_d = rr_rsp_data_i;
        for (int unsigned s = 0; s < W; s++) begin
          if (32'(rr_rsp_bytes_i) >= 4 * (s + 1)) begin
            raw_len_d[s] = SlotLenW'(32);
          end else if (32'(rr_rsp_bytes_i) > 4 * s) begin
            raw_len_d[s] = SlotLenW'({rr_rsp_bytes_i[1:0], 3'b000});
          end
          slot_en_d[s] = (raw_len_d[s] != '0);
        end
      end
      // Bytes of a stored segment; a row may be split at the 65535-byte boundary.
      StStData: begin
        kind_d    = GrpStored;
        slot_en_d = W'(st_take_mask << row_off_q);
        issuing   = (blk_rem_q != '0);
      end
      // Empty stored block: header 000, then LEN = 0x0000, NLEN = 0xFFFF after alignment.
      StEmptyHdr: begin
        slot_en_d    = W'(1);
        raw_len_d[0] = SlotLenW'(3);
      end
      StEmptyLen: begin
        slot_en_d    = W'(1);
        raw_val_d[0] = 32'hFFFF_0000;
        raw_len_d[0] = SlotLenW'(32);
        align_d      = 1'b1;
      end
      // zlib trailer (Adler-32, most significant byte first) or gzip (CRC-32, ISIZE).
      StTrl: begin
        align_d      = 1'b1;
        slot_en_d    = (seg_q.format == FmtGzip) ? W'(3) : W'(1);
        raw_val_d[0] = (seg_q.format == FmtGzip) ? trl_checksum_i : adler_be;
        raw_len_d[0] = SlotLenW'(32);
        raw_val_d[1] = trl_isize_i;
        raw_len_d[1] = SlotLenW'(32);
      end
      // Flush: align and send the rest as the last beat.
      StFlush: begin
        align_d = 1'b1;
        flush_d = 1'b1;
      end
      default: issuing = 1'b0;
    endcase
    issue = go && issuing;
  end

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  logic row_fire;
  logic drop_fire;

  always_comb begin
    seg_ready_o    = (state_q == StIdle);
    cmd_valid_o    = (state_q == StCmd);
    blk_ready_o    = (state_q == StBlk) && go;
    info_ready_o   = (state_q == StBlk) && go && !tok_seg;
    hdr_ready_o    = (state_q == StDynHdr) && go;
    rr_cmd_valid_o = (state_q == StAutoCmd) && (blk_bytes_q != '0);
    rr_rsp_ready_o = (state_q == StAStData) && adv_i;
    wdone_ready_o  = (state_q == StWait);
    done_valid_o   = (state_q == StDone);
    unique case (state_q)
      StTok:     row_ready_o = go;
      StStData:  row_ready_o = go && (blk_rem_q != '0) && st_row_done;
      StStDrain: row_ready_o = go;
      default:   row_ready_o = drop_q && row_valid_i;
    endcase
    row_fire  = row_valid_i && row_ready_o;
    drop_fire = drop_q && row_fire;
    seg_fire  = seg_valid_i && seg_ready_o;
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_fire) seg_q <= seg_i;
  end

  // Stored byte counts: segment (or auto block) remainder, piece remainder, row offset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_rem_q <= '0;
      blk_rem_q <= '0;
      row_off_q <= '0;
    end else if (go) begin
      unique case (state_q)
        StCmd: begin
          seg_rem_q <= seg_q.seg_len;
          row_off_q <= '0;
        end
        StAutoCmd: seg_rem_q <= blk_bytes_q;
        StAStHdr, StStHdr: blk_rem_q <= st_len;
        StAStData: if (rr_rsp_last_i) seg_rem_q <= seg_rem_q - 32'(blk_rem_q);
        StStData: begin
          if (blk_rem_q != '0) begin
            blk_rem_q <= blk_rem_q - 16'(st_take);
            seg_rem_q <= seg_rem_q - 32'(st_take);
            row_off_q <= st_row_done ? '0 : row_off_q + st_take;
          end
        end
        default: ;
      endcase
    end
  end

  // Block record, coding and table set.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dyn_q     <= 1'b0;
      use_sel_q <= 1'b0;
    end else if (go) begin
      if (state_q == StBlk) dyn_q <= !tok_seg && (info_choice_i == HuffDynamic);
      if (state_q == StEob && dyn_q) use_sel_q <= !use_sel_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go && (state_q == StBlk)) begin
      blk_last_q  <= blk_seg_end_i;
      blk_bytes_q <= blk_bytes_i;
    end
  end

  // Segment end seen on a row; rows of a block stored under auto are dropped.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_end_q <= 1'b0;
      drop_q    <= 1'b0;
    end else begin
      if (state_q == StCmd) begin
        seg_end_q <= 1'b0;
      end else if (row_fire && (state_q == StTok || drop_q)) begin
        seg_end_q <= row_seg_end_i;
      end
      if (go && (state_q == StBlk) && !tok_seg && (info_choice_i == HuffStored)) begin
        drop_q <= 1'b1;
      end else if (drop_fire && (row_blk_end_i || row_seg_end_i)) begin
        drop_q <= 1'b0;
      end
    end
  end

  // Source offset of the current block within the segment, and the re-read base address.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      src_off_q <= '0;
    end else if (state_q == StCmd) begin
      src_off_q <= '0;
    end else if (go && (state_q == StEob || state_q == StAStEnd)) begin
      src_off_q <= src_off_q + blk_bytes_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StCmd) src_base_q <= seg_q.src_addr[AddrW-1:0] + AddrW'(seg_q.prime_len);
  end

  assign rr_cmd_addr_o = src_base_q + AddrW'(src_off_q);
  assign rr_cmd_len_o  = blk_bytes_q;

  // Results: the write DMA's, and the first read error of a re-read.
  always_ff @(posedge clk_i) begin
    if (wdone_valid_i && wdone_ready_o) begin
      err_q   <= wdone_err_i;
      bytes_q <= wdone_bytes_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_err_q <= ErrNone;
    end else if (state_q == StCmd) begin
      rd_err_q <= ErrNone;
    end else if (rr_rsp_valid_i && rr_rsp_ready_o && (rd_err_q == ErrNone)) begin
      if (rr_rsp_err_i == RespSlverr) rd_err_q <= ErrRdSlverr;
      if (rr_rsp_err_i == RespDecerr) rd_err_q <= ErrRdDecerr;
    end
  end

  // Group register: valid moves with adv_i; contents load when a group is issued.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grp_valid_o <= 1'b0;
    end else if (adv_i) begin
      grp_valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      grp_kind_o    <= kind_d;
      grp_tok_o     <= tok_d;
      grp_slot_en_o <= slot_en_d;
      grp_raw_val_o <= raw_val_d;
      grp_raw_len_o <= raw_len_d;
      grp_set_o     <= use_sel_q;
      grp_rel_o     <= rel_d;
      grp_align_o   <= align_d;
      grp_flush_o   <= flush_d;
    end
  end

  // Fields of the command that the encoder does not use (the feeder and scheduler do), and
  // address bits above the AXI address width (zero by the descriptor checks).
  logic unused_seg_fields;
  assign unused_seg_fields = ^{seg_q.tag, seg_q.src_addr[63:AddrW], seg_q.dst_addr[63:AddrW]};

  always_comb begin
    cmd_addr_o   = seg_q.dst_addr[AddrW-1:0];
    cmd_cap_o    = seg_q.dst_cap;
    done_err_o   = (rd_err_q != ErrNone) ? rd_err_q : err_q;
    done_bytes_o = bytes_q;
    busy_o       = (state_q != StIdle);
  end

  // Standing between blocks: idle with no segment command, waiting for the next block's record,
  // or a stored segment waiting for its first row (nothing of the segment taken yet). Every
  // block taken before has been issued; its last groups may still be in the code and packing
  // pipeline (fixed latency while the write port takes beats).
  always_comb begin
    unique case (state_q)
      StIdle:   blk_wait_o = !seg_valid_i;
      StBlk:    blk_wait_o = !blk_valid_i;
      StStData: blk_wait_o = (seg_rem_q == seg_q.seg_len) && (blk_rem_q != '0) && !row_valid_i;
      default:  blk_wait_o = 1'b0;
    endcase
  end

endmodule
