// amp_enc_seq: segment sequencer of the encoder.
// Function: for each segment command opens the write (dst_addr, dst_cap), then issues one slot
//   group a cycle into the code and packing pipeline, in the order doc/compressed_output.rst
//   defines: zlib or gzip header (first segment), fixed blocks (3-bit header with BFINAL, the
//   block's token rows, end-of-block code) or stored blocks of up to 65535 bytes (3-bit
//   header, aligned LEN/NLEN, the bytes), then the empty stored block (not the last segment)
//   or the aligned zlib/gzip trailer (last segment), then the flush group. It then waits for
//   the write DMA's done and reports the segment result.
// A token row with row_seg_end_i ends the segment's data in every state, so an input that was
//   cut short (abort, read error) still ends the segment.
// Latency: a row taken in cycle n is in the group register in cycle n+1.
// Handshakes: seg, blk, row, cmd, wdone and done are AXI-style; a group is issued, and a row or
//   block record taken, only in a cycle with adv_i high. trl_valid_i is a level.
module amp_enc_seq #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W      = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW = $clog2(W + 1)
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
    // Token rows from the token buffer
    input logic row_valid_i,
    output logic row_ready_o,
    input amp_pkg::amp_tok_t [W-1:0] row_tok_i,
    input logic [CountW-1:0] row_count_i,
    input logic row_blk_end_i,
    input logic row_seg_end_i,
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
    output logic grp_align_o,
    output logic grp_flush_o,
    // Segment result
    output logic done_valid_o,
    input logic done_ready_i,
    output amp_pkg::amp_err_e done_err_o,
    output logic [31:0] done_bytes_o,
    // Status
    output logic busy_o
);

  import amp_pkg::*;
  import amp_enc_pkg::*;

  localparam int unsigned StoredMax = 65535;
  localparam logic [7:0] ZlibCmf = 8'(((($clog2(amp_cfg_pkg::window_bytes(Config)) - 8) << 4) | 8));

  if (W < 4) begin : gen_check_w
    $fatal(1, "amp_enc_seq: a gzip header needs at least 4 slots per group");
  end

  // zlib FLG: FLEVEL in bits 7..6, FDICT 0, FCHECK making CMF * 256 + FLG a multiple of 31.
  function automatic logic [7:0] zlib_flg(input int unsigned flevel);
    int unsigned base;
    base = int'(ZlibCmf) * 256 + flevel * 64;
    return 8'(flevel * 64 + (31 - base % 31) % 31);
  endfunction

  localparam logic [7:0] ZlibFlgFast = zlib_flg(1);
  localparam logic [7:0] ZlibFlgDefault = zlib_flg(2);

  typedef enum logic [4:0] {
    StIdle,
    StCmd,
    StHdr,
    StBlkHdr,
    StTok,
    StEob,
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

  amp_seq_state_e                                         state_q;
  amp_seq_state_e                                         state_d;
  amp_seg_t                                               seg_q;
  logic           [      31:0]                            seg_rem_q;
  logic           [      31:0]                            seg_rem_d;
  logic           [      15:0]                            blk_rem_q;
  logic           [      15:0]                            blk_rem_d;
  logic           [CountW-1:0]                            row_off_q;
  logic           [CountW-1:0]                            row_off_d;
  logic                                                   seg_end_q;
  logic                                                   seg_end_d;
  amp_err_e                                               err_q;
  logic           [      31:0]                            bytes_q;
  logic                                                   seg_fire;
  logic                                                   wdone_fire;

  // Group being issued this cycle
  logic                                                   issue;
  amp_grp_kind_e                                          kind_d;
  logic           [     W-1:0]                            slot_en_d;
  logic           [     W-1:0][                     31:0] raw_val_d;
  logic           [     W-1:0][amp_enc_pkg::SlotLenW-1:0] raw_len_d;
  logic                                                   align_d;
  logic                                                   flush_d;

  // Stored-block arithmetic
  logic           [      15:0]                            st_len;
  logic                                                   st_final;
  logic           [CountW-1:0]                            st_avail;
  logic           [CountW-1:0]                            st_take;
  logic           [       W:0]                            st_take_mask;
  logic                                                   st_row_done;

  always_comb begin
    st_len       = (seg_rem_q > 32'(StoredMax)) ? 16'(StoredMax) : seg_rem_q[15:0];
    st_final     = seg_q.last && (seg_rem_q <= 32'(StoredMax));
    st_avail     = row_count_i - row_off_q;
    st_take      = (blk_rem_q < 16'(st_avail)) ? CountW'(blk_rem_q) : st_avail;
    st_take_mask = ((W + 1)'(1) << st_take) - (W + 1)'(1);
    st_row_done  = (st_take == st_avail);
  end

  // Header, trailer and block-header fields.
  logic [15:0] zlib_hdr;
  logic [ 7:0] gzip_xfl;
  logic [31:0] adler_be;

  always_comb begin
    zlib_hdr = {(seg_q.level == LevelFast) ? ZlibFlgFast : ZlibFlgDefault, ZlibCmf};
    gzip_xfl = (seg_q.level == LevelFast) ? 8'h04 : 8'h00;
    adler_be = {
      trl_checksum_i[7:0], trl_checksum_i[15:8], trl_checksum_i[23:16], trl_checksum_i[31:24]
    };
  end

  // Next state, group contents and handshakes.
  always_comb begin
    state_d       = state_q;
    seg_rem_d     = seg_rem_q;
    blk_rem_d     = blk_rem_q;
    row_off_d     = row_off_q;
    seg_end_d     = seg_end_q;
    issue         = 1'b0;
    kind_d        = GrpRaw;
    slot_en_d     = '0;
    raw_val_d     = '0;
    raw_len_d     = '0;
    align_d       = 1'b0;
    flush_d       = 1'b0;
    seg_ready_o   = 1'b0;
    blk_ready_o   = 1'b0;
    row_ready_o   = 1'b0;
    cmd_valid_o   = 1'b0;
    wdone_ready_o = 1'b0;
    done_valid_o  = 1'b0;
    unique case (state_q)
      // Wait for a segment command.
      StIdle: begin
        seg_ready_o = 1'b1;
        if (seg_valid_i) state_d = StCmd;
      end
      // Open the write.
      StCmd: begin
        cmd_valid_o = 1'b1;
        seg_rem_d   = seg_q.seg_len;
        row_off_d   = '0;
        seg_end_d   = 1'b0;
        if (cmd_ready_i) state_d = StHdr;
      end
      // zlib or gzip header of the first segment.
      StHdr: begin
        kind_d = GrpRaw;
        if (seg_q.first && (seg_q.format == FmtZlib)) begin
          slot_en_d    = W'(1);
          raw_val_d[0] = 32'(zlib_hdr);
          raw_len_d[0] = 6'd16;
        end else if (seg_q.first && (seg_q.format == FmtGzip)) begin
          slot_en_d    = W'(7);
          raw_val_d[0] = 32'h0008_8B1F;
          raw_len_d[0] = 6'd32;
          raw_val_d[1] = 32'h0000_0000;
          raw_len_d[1] = 6'd32;
          raw_val_d[2] = {16'h0000, 8'hFF, gzip_xfl};
          raw_len_d[2] = 6'd16;
        end
        if (adv_i) begin
          issue   = (slot_en_d != '0);
          state_d = (seg_q.huff == HuffStored) ? StStHdr : StBlkHdr;
        end
      end
      // Fixed block header: BFINAL, BTYPE = 01.
      StBlkHdr: begin
        kind_d       = GrpRaw;
        slot_en_d    = W'(1);
        raw_val_d[0] = {29'd0, 2'b01, seg_q.last && blk_seg_end_i};
        raw_len_d[0] = 6'd3;
        if (adv_i && blk_valid_i) begin
          issue       = 1'b1;
          blk_ready_o = 1'b1;
          state_d     = StTok;
        end
      end
      // Token rows of a fixed block.
      StTok: begin
        kind_d    = GrpFixed;
        slot_en_d = W'(((W + 1)'(1) << row_count_i) - (W + 1)'(1));
        if (adv_i && row_valid_i) begin
          issue       = 1'b1;
          row_ready_o = 1'b1;
          seg_end_d   = row_seg_end_i;
          if (row_blk_end_i || row_seg_end_i) state_d = StEob;
        end
      end
      // End-of-block code (7 zero bits).
      StEob: begin
        kind_d       = GrpRaw;
        slot_en_d    = W'(1);
        raw_len_d[0] = 6'd7;
        if (adv_i) begin
          issue   = 1'b1;
          state_d = seg_end_q ? StSegEnd : StBlkHdr;
        end
      end
      // Stored block header: BFINAL, BTYPE = 00.
      StStHdr: begin
        kind_d       = GrpRaw;
        slot_en_d    = W'(1);
        raw_val_d[0] = {31'd0, st_final};
        raw_len_d[0] = 6'd3;
        if (adv_i) begin
          issue     = 1'b1;
          blk_rem_d = st_len;
          state_d   = StStLen;
        end
      end
      // LEN and NLEN after alignment to a byte.
      StStLen: begin
        kind_d       = GrpRaw;
        slot_en_d    = W'(1);
        raw_val_d[0] = {~blk_rem_q, blk_rem_q};
        raw_len_d[0] = 6'd32;
        align_d      = 1'b1;
        if (adv_i) begin
          issue   = 1'b1;
          state_d = StStData;
        end
      end
      // Bytes of a stored block; a row may be split at the 65535-byte boundary.
      StStData: begin
        kind_d    = GrpStored;
        slot_en_d = W'(st_take_mask << row_off_q);
        if (blk_rem_q == '0) begin
          state_d = (seg_rem_q == '0) ? StStDrain : StStHdr;
        end else if (adv_i && row_valid_i) begin
          issue     = 1'b1;
          blk_rem_d = blk_rem_q - 16'(st_take);
          seg_rem_d = seg_rem_q - 32'(st_take);
          row_off_d = row_off_q + st_take;
          if (st_row_done) begin
            row_ready_o = 1'b1;
            row_off_d   = '0;
            if (row_seg_end_i) state_d = StSegEnd;
          end
        end
      end
      // Take the rows left up to the segment end (the empty row of an empty segment).
      StStDrain: begin
        if (row_valid_i) begin
          row_ready_o = 1'b1;
          if (row_seg_end_i) state_d = StSegEnd;
        end
      end
      // Segment end: empty stored block, trailer or flush.
      StSegEnd: begin
        if (!seg_q.last) begin
          state_d = StEmptyHdr;
        end else if (seg_q.format == FmtRaw) begin
          state_d = StFlush;
        end else begin
          state_d = StTrl;
        end
      end
      // Empty stored block header: BFINAL = 0, BTYPE = 00.
      StEmptyHdr: begin
        kind_d       = GrpRaw;
        slot_en_d    = W'(1);
        raw_len_d[0] = 6'd3;
        if (adv_i) begin
          issue   = 1'b1;
          state_d = StEmptyLen;
        end
      end
      // LEN = 0x0000, NLEN = 0xFFFF after alignment.
      StEmptyLen: begin
        kind_d       = GrpRaw;
        slot_en_d    = W'(1);
        raw_val_d[0] = 32'hFFFF_0000;
        raw_len_d[0] = 6'd32;
        align_d      = 1'b1;
        if (adv_i) begin
          issue   = 1'b1;
          state_d = StFlush;
        end
      end
      // zlib trailer (Adler-32, most significant byte first) or gzip trailer (CRC-32, ISIZE).
      StTrl: begin
        kind_d       = GrpRaw;
        align_d      = 1'b1;
        slot_en_d    = (seg_q.format == FmtGzip) ? W'(3) : W'(1);
        raw_val_d[0] = (seg_q.format == FmtGzip) ? trl_checksum_i : adler_be;
        raw_len_d[0] = 6'd32;
        raw_val_d[1] = trl_isize_i;
        raw_len_d[1] = 6'd32;
        if (adv_i && trl_valid_i) begin
          issue   = 1'b1;
          state_d = StFlush;
        end
      end
      // Flush: align and send the rest as the last beat.
      StFlush: begin
        kind_d  = GrpRaw;
        align_d = 1'b1;
        flush_d = 1'b1;
        if (adv_i) begin
          issue   = 1'b1;
          state_d = StWait;
        end
      end
      // Wait for the write DMA's done.
      StWait: begin
        wdone_ready_o = 1'b1;
        if (wdone_valid_i) state_d = StDone;
      end
      // Report the segment result.
      StDone: begin
        done_valid_o = 1'b1;
        if (done_ready_i) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  always_comb begin
    seg_fire   = seg_valid_i && seg_ready_o;
    wdone_fire = wdone_valid_i && wdone_ready_o;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      seg_rem_q <= '0;
      blk_rem_q <= '0;
      row_off_q <= '0;
      seg_end_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      seg_rem_q <= seg_rem_d;
      blk_rem_q <= blk_rem_d;
      row_off_q <= row_off_d;
      seg_end_q <= seg_end_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_fire) seg_q <= seg_i;
  end

  always_ff @(posedge clk_i) begin
    if (wdone_fire) begin
      err_q   <= wdone_err_i;
      bytes_q <= wdone_bytes_i;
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
      grp_tok_o     <= row_tok_i;
      grp_slot_en_o <= slot_en_d;
      grp_raw_val_o <= raw_val_d;
      grp_raw_len_o <= raw_len_d;
      grp_align_o   <= align_d;
      grp_flush_o   <= flush_d;
    end
  end

  // Fields of the command that the encoder does not use (the feeder and scheduler do), and
  // address bits above the AXI address width (zero by the descriptor checks).
  logic unused_seg_fields;
  assign unused_seg_fields = ^{seg_q.tag, seg_q.prime_len, seg_q.src_addr,
                               seg_q.dst_addr[63:amp_cfg_pkg::AxiAddrW]};

  always_comb begin
    cmd_addr_o   = seg_q.dst_addr[amp_cfg_pkg::AxiAddrW-1:0];
    cmd_cap_o    = seg_q.dst_cap;
    done_err_o   = err_q;
    done_bytes_o = bytes_q;
    busy_o       = (state_q != StIdle);
  end

endmodule
