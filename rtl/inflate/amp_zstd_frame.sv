// amp_zstd_frame: frame walk of a Zstandard job on an inflate lane.
// Function: from the lane's bit buffer (byte-aligned, the 16-byte view at the pointer): magic
//   numbers, skippable frames passed over, the frame header descriptor (reserved bit) and its
//   fields (window descriptor, dictionary id, frame content size, window limit, block
//   maximum), block headers (type, size, block maximum, room), raw blocks and RLE blocks as LIT
//   commands of up to 16 bytes to the copy engine, the content size and the content checksum
//   (XXH64 from amp_zstd_xxh64 after the frame's bytes are through the copy engine). Keeps
//   the record's checksum. A compressed block is decoded by amp_zstd_blk, which takes the
//   buffer's advance and the commands (LIT and COPY) until its end; its executor's far reads
//   (history past 32 KiB, from the destination) pass through to the lane's read requester.
// Latency: one field a cycle (the frame header two); raw and RLE data 16 bytes a cycle; a
//   frame's end waits for the copy engine's drain and the XXH64 value.
// Handshakes: start_i (one cycle, idle unit) begins the walk; it moves only while run_i is
//   high. chunk_valid_o pushes one command (only with cmd_room_i). done_o and fail_o are
//   one-cycle pulses that end the walk; clear_i (job start) returns the unit to idle.
//   xxh_clear_o and xxh_final_o are one-cycle requests to amp_zstd_xxh64, xxh_done_i its pulse.
module amp_zstd_frame
  import amp_inf_pkg::*;
#(
    parameter  int unsigned AvailW    = 10,
    parameter  int unsigned FarDataW  = 256,
    localparam int unsigned FarBytesW = $clog2(FarDataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Job start (clear), walk start, walk enable
    input  logic                                clear_i,
    input  logic                                start_i,
    input  logic                                run_i,
    // Bit buffer
    input  logic              [          127:0] bytes_i,
    input  logic              [     AvailW-1:0] avail_i,
    input  logic                                in_end_i,
    input  logic              [           31:0] abs_i,
    output logic              [            7:0] adv_o,
    // Commands to the copy engine (LIT, OUT mode)
    output logic                                chunk_valid_o,
    output amp_copy_op_e                        chunk_op_o,
    output logic              [   CopyCntW-1:0] chunk_bytes_o,
    output logic              [CopyBytes*8-1:0] chunk_data_o,
    input  logic                                cmd_room_i,
    input  logic              [           31:0] room_i,
    input  logic                                drained_i,
    // Far history read back from the destination (amp_zstd_exec)
    input  logic                                far_ok_i,
    input  logic              [           31:0] produced_i,
    input  logic              [           31:0] acked_i,
    output logic                                far_mode_o,
    output logic                                far_valid_o,
    input  logic                                far_ready_i,
    output logic              [           31:0] far_off_o,
    output logic              [           31:0] far_len_o,
    input  logic                                far_dvalid_i,
    output logic                                far_dready_o,
    input  logic              [   FarDataW-1:0] far_data_i,
    input  logic              [  FarBytesW-1:0] far_bytes_i,
    input  logic                                far_last_i,
    input  logic              [            1:0] far_err_i,
    // Content checksum unit
    output logic                                xxh_clear_o,
    output logic                                xxh_final_o,
    input  logic                                xxh_done_i,
    input  logic              [           31:0] xxh_value_i,
    // End of the walk, the first error, the record's checksum
    output logic                                done_o,
    output logic                                fail_o,
    output amp_pkg::amp_err_e                   fail_code_o,
    output logic              [           31:0] fail_off_o,
    output logic              [           31:0] checksum_o,
    output logic                                ck_upd_o
);

  // Format constants ("Zstandard Compression Format", sections "Zstandard frames",
  // "Skippable frames", "Blocks")
  localparam logic [31:0] MagicFrame = 32'hFD2F_B528;
  localparam logic [27:0] MagicSkipTop = 28'h184D_2A5;
  localparam logic [1:0] BlockRle = 2'd1;
  localparam logic [1:0] BlockCompressed = 2'd2;
  localparam logic [1:0] BlockReserved = 2'd3;
  localparam int unsigned BlockMaxW = 18;
  localparam logic [BlockMaxW-1:0] BlockCap = 18'd131072;
  localparam logic [63:0] WindowCap = 64'd8388608;
  localparam logic [4:0] WindowExpCap = 5'd13;
  localparam logic [4:0] WindowExpBlock = 5'd7;
  localparam logic [31:0] XxhEmpty = 32'h51D8_E999;
  localparam logic [63:0] FcsFlag1Base = 64'd256;

  typedef enum logic [3:0] {
    ZsIdle,
    ZsMagic,
    ZsSkipLen,
    ZsSkip,
    ZsFhd,
    ZsFields,
    ZsBhdr,
    ZsRaw,
    ZsRleByte,
    ZsRle,
    ZsBlk,
    ZsDrain,
    ZsFinal,
    ZsCsum
  } zs_state_e;

  zs_state_e                           state_q;
  zs_state_e                           state_d;
  logic              [            7:0] nb;
  logic                                miss;
  // Frame header: descriptor fields, field sizes and offsets after the descriptor byte
  logic                                ss_q;
  logic                                cks_q;
  logic              [            2:0] did_sz_q;
  logic              [            3:0] off_fcs_q;
  logic              [            3:0] hdr_len_q;
  logic              [            3:0] fcs_sz_q;
  logic                                fhd_en;
  logic              [            7:0] fhd;
  logic              [            2:0] did_sz_d;
  logic              [            3:0] fcs_sz_d;
  logic              [            3:0] off_fcs_d;
  logic              [            4:0] wd_exp;
  logic              [            2:0] wd_mant;
  logic                                wd_over;
  logic              [           31:0] did_val;
  logic              [           63:0] fcs_val;
  logic              [  BlockMaxW-1:0] bmax_d;
  // Frame state
  logic                                fields_en;
  logic                                fcs_has_q;
  logic                                fcs_over_q;
  logic              [           31:0] fcs_q;
  logic              [  BlockMaxW-1:0] bmax_q;
  logic              [           31:0] content_q;
  logic              [           31:0] content_d;
  logic                                content_en;
  // Block state
  logic                                bhdr_en;
  logic              [           20:0] bsz;
  logic                                size_pend_q;
  logic                                size_pend_d;
  logic                                last_q;
  logic              [  BlockMaxW-1:0] rem_q;
  logic              [  BlockMaxW-1:0] rem_d;
  logic                                rem_en;
  logic              [           31:0] bh_off_q;
  logic              [            7:0] rle_q;
  logic                                rle_en;
  logic              [           31:0] skip_q;
  logic              [           31:0] skip_d;
  logic                                skip_en;
  logic              [            4:0] n_raw;
  logic              [            4:0] n_rle;
  logic              [            4:0] n_skip;
  logic              [           31:0] cksum_q;
  // Window size (at most 8 MiB) and the compressed-block decoder
  logic              [           23:0] win_d;
  logic              [           23:0] win_q;
  logic                                blk_start;
  logic              [            7:0] blk_adv;
  logic                                blk_cmd_valid;
  amp_copy_op_e                        blk_cmd_op;
  logic              [   CopyCntW-1:0] blk_cmd_bytes;
  logic              [CopyBytes*8-1:0] blk_cmd_data;
  logic                                blk_done;
  logic              [  BlockMaxW-1:0] blk_out;
  logic                                blk_fail;
  amp_pkg::amp_err_e                   blk_fail_code;
  logic              [           31:0] blk_fail_off;
  logic                                blk_end;

  assign nb = 8'(avail_i >> 3);

  // Bytes this cycle: up to 16, the block's (or the skip's) rest, the bytes in the buffer
  always_comb begin
    n_raw = (rem_q > BlockMaxW'(16)) ? 5'd16 : 5'(rem_q);
    n_rle = n_raw;
    if (nb < 8'(n_raw)) n_raw = 5'(nb);
    n_skip = (skip_q > 32'd16) ? 5'd16 : 5'(skip_q);
    if (nb < 8'(n_skip)) n_skip = 5'(nb);
  end

  // Frame header descriptor: the sizes of the fields after it
  always_comb begin
    fhd = bytes_i[7:0];
    unique case (fhd[1:0])
      2'd0: did_sz_d = 3'd0;
      2'd1: did_sz_d = 3'd1;
      2'd2: did_sz_d = 3'd2;
      default: did_sz_d = 3'd4;
    endcase
    unique case (fhd[7:6])
      2'd0: fcs_sz_d = fhd[5] ? 4'd1 : 4'd0;
      2'd1: fcs_sz_d = 4'd2;
      2'd2: fcs_sz_d = 4'd4;
      default: fcs_sz_d = 4'd8;
    endcase
    off_fcs_d = (fhd[5] ? 4'd0 : 4'd1) + 4'(did_sz_d);
  end

  // Header fields from the byte after the descriptor: window descriptor at 0 (not single
  // segment), dictionary id at the window descriptor's size, content size at off_fcs_q
  always_comb begin
    logic [31:0] did_raw;
    logic [63:0] fcs_sh;
    wd_exp  = bytes_i[7:3];
    wd_mant = bytes_i[2:0];
    wd_over = (wd_exp > WindowExpCap) || (wd_exp == WindowExpCap && wd_mant != 3'd0);
    did_raw = ss_q ? bytes_i[31:0] : bytes_i[39:8];
    unique case (did_sz_q)
      3'd1:    did_val = 32'(did_raw[7:0]);
      3'd2:    did_val = 32'(did_raw[15:0]);
      3'd4:    did_val = did_raw[31:0];
      default: did_val = '0;
    endcase
    fcs_sh = 64'(bytes_i >> {off_fcs_q, 3'b000});
    unique case (fcs_sz_q)
      4'd1:    fcs_val = 64'(fcs_sh[7:0]);
      4'd2:    fcs_val = 64'(fcs_sh[15:0]) + FcsFlag1Base;
      4'd4:    fcs_val = 64'(fcs_sh[31:0]);
      default: fcs_val = fcs_sh[63:0];
    endcase
    // Block maximum: min(Window_Size, 128 KiB); Window_Size = (8 + mantissa) << (7 + exp)
    if (ss_q) begin
      bmax_d = (fcs_val > 64'(BlockCap)) ? BlockCap : BlockMaxW'(fcs_val);
    end else if (wd_exp >= WindowExpBlock) begin
      bmax_d = BlockCap;
    end else begin
      bmax_d = BlockMaxW'((17'd8 + 17'(wd_mant)) << (5'd7 + wd_exp));
    end
    // Window_Size = (8 + mantissa) << (7 + exponent), at most 8 MiB here (checked before use)
    if (ss_q) begin
      win_d = 24'(fcs_val);
    end else begin
      win_d = 24'((24'd8 + 24'(wd_mant)) << (5'd7 + wd_exp));
    end
  end

  assign bsz = bytes_i[23:3];

  // Next state, the first error, the buffer advance and the commands
  always_comb begin
    state_d       = state_q;
    adv_o         = 8'd0;
    chunk_valid_o = 1'b0;
    chunk_op_o    = CmdLit;
    blk_start     = 1'b0;
    blk_end       = 1'b0;
    chunk_bytes_o = CopyCntW'(n_raw);
    chunk_data_o  = bytes_i;
    xxh_clear_o   = 1'b0;
    xxh_final_o   = 1'b0;
    done_o        = 1'b0;
    fail_o        = 1'b0;
    fail_code_o   = amp_pkg::ErrNone;
    fail_off_o    = abs_i;
    miss          = 1'b0;
    fhd_en        = 1'b0;
    fields_en     = 1'b0;
    bhdr_en       = 1'b0;
    rem_en        = 1'b0;
    rem_d         = rem_q - BlockMaxW'(n_raw);
    rle_en        = 1'b0;
    skip_en       = 1'b0;
    skip_d        = skip_q - 32'(n_skip);
    unique case (state_q)
      // Waiting for the controller
      ZsIdle: begin
        if (start_i) state_d = ZsMagic;
      end
      // A frame boundary: the job's end, or a magic number
      ZsMagic: begin
        if (nb >= 8'd4) begin
          adv_o = 8'd32;
          if (bytes_i[31:0] == MagicFrame) begin
            state_d = ZsFhd;
          end else if (bytes_i[31:4] == MagicSkipTop) begin
            state_d = ZsSkipLen;
          end else begin
            adv_o       = 8'd0;
            fail_o      = 1'b1;
            fail_code_o = amp_pkg::ErrZstdMagic;
          end
        end else if (in_end_i && nb == 8'd0) begin
          done_o  = 1'b1;
          state_d = ZsIdle;
        end else begin
          miss = 1'b1;
        end
      end
      // Skippable frame: Frame_Size, then that many bytes passed over
      ZsSkipLen: begin
        if (nb >= 8'd4) begin
          adv_o   = 8'd32;
          skip_en = 1'b1;
          skip_d  = bytes_i[31:0];
          state_d = ZsSkip;
        end else begin
          miss = 1'b1;
        end
      end
      ZsSkip: begin
        if (skip_q == 32'd0) begin
          state_d = ZsMagic;
        end else if (n_skip != 5'd0) begin
          adv_o   = {n_skip, 3'b000};
          skip_en = 1'b1;
        end else begin
          miss = 1'b1;
        end
      end
      // Frame_Header_Descriptor
      ZsFhd: begin
        if (nb == 8'd0) begin
          miss = 1'b1;
        end else if (fhd[3]) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrZstdReserved;
        end else begin
          adv_o   = 8'd8;
          fhd_en  = 1'b1;
          state_d = ZsFields;
        end
      end
      // Window_Descriptor, Dictionary_ID, Frame_Content_Size: judged in stream order, each
      // once its bytes are in the buffer
      ZsFields: begin
        if (!ss_q && nb == 8'd0) begin
          miss = 1'b1;
        end else if (!ss_q && wd_over) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrZstdWindow;
        end else if (nb < 8'(off_fcs_q)) begin
          miss = 1'b1;
        end else if (did_val != '0) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrZstdDict;
          fail_off_o  = abs_i + (ss_q ? 32'd0 : 32'd8);
        end else if (nb < 8'(hdr_len_q)) begin
          miss = 1'b1;
        end else if (ss_q && fcs_val > WindowCap) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrZstdWindow;
          fail_off_o  = abs_i + {24'h0, off_fcs_q, 3'b000};
        end else begin
          adv_o       = {1'b0, hdr_len_q, 3'b000};
          fields_en   = 1'b1;
          xxh_clear_o = 1'b1;
          state_d     = ZsBhdr;
        end
      end
      // Block_Header: Last_Block, Block_Type, Block_Size
      ZsBhdr: begin
        if (nb < 8'd3) begin
          miss = 1'b1;
        end else if (bytes_i[2:1] == BlockReserved) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrZstdBlockType;
        end else if (bsz > 21'(bmax_q)) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrZstdBlockSize;
        end else if (bytes_i[2:1] == BlockCompressed) begin
          // Literals and sequences sections: amp_zstd_blk (the room is its per sequence)
          adv_o     = 8'd24;
          bhdr_en   = 1'b1;
          blk_start = 1'b1;
          state_d   = ZsBlk;
        end else if (32'(bsz) > room_i) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrOutOverflow;
        end else begin
          adv_o   = 8'd24;
          bhdr_en = 1'b1;
          rem_en  = 1'b1;
          rem_d   = BlockMaxW'(bsz);
          // Raw (type 0) or RLE (type 1)
          state_d = (bytes_i[2:1] == BlockRle) ? ZsRleByte : ZsRaw;
        end
      end
      // Raw block: its bytes from the buffer
      ZsRaw: begin
        if (rem_q == '0) begin
          state_d = last_q ? ZsDrain : ZsBhdr;
        end else if (n_raw != 5'd0) begin
          if (cmd_room_i) begin
            chunk_valid_o = 1'b1;
            adv_o         = {n_raw, 3'b000};
            rem_en        = 1'b1;
          end
        end else begin
          miss = 1'b1;
        end
      end
      // RLE block: its one byte
      ZsRleByte: begin
        if (nb != 8'd0) begin
          adv_o   = 8'd8;
          rle_en  = 1'b1;
          state_d = ZsRle;
        end else begin
          miss = 1'b1;
        end
      end
      // RLE block: the byte replicated
      ZsRle: begin
        chunk_bytes_o = CopyCntW'(n_rle);
        chunk_data_o  = {CopyBytes{rle_q}};
        rem_d         = rem_q - BlockMaxW'(n_rle);
        if (rem_q == '0) begin
          state_d = last_q ? ZsDrain : ZsBhdr;
        end else if (cmd_room_i) begin
          chunk_valid_o = 1'b1;
          rem_en        = 1'b1;
        end
      end
      // Compressed block: amp_zstd_blk has the buffer and the commands
      ZsBlk: begin
        adv_o         = blk_adv;
        chunk_valid_o = blk_cmd_valid;
        chunk_op_o    = blk_cmd_op;
        chunk_bytes_o = blk_cmd_bytes;
        chunk_data_o  = blk_cmd_data;
        if (blk_fail) begin
          fail_o      = 1'b1;
          fail_code_o = blk_fail_code;
          fail_off_o  = blk_fail_off;
        end else if (blk_done) begin
          blk_end = 1'b1;
          state_d = last_q ? ZsDrain : ZsBhdr;
        end
      end
      // Frame end: every byte through the copy engine, then the XXH64 value
      ZsDrain: begin
        if (drained_i) begin
          xxh_final_o = 1'b1;
          state_d     = ZsFinal;
        end
      end
      // Content size, then the checksum field or the next frame
      ZsFinal: begin
        if (xxh_done_i) begin
          if (fcs_has_q && (fcs_over_q || content_q != fcs_q)) begin
            fail_o      = 1'b1;
            fail_code_o = amp_pkg::ErrZstdContentSize;
            fail_off_o  = bh_off_q;
          end else begin
            state_d = cks_q ? ZsCsum : ZsMagic;
          end
        end
      end
      // Content_Checksum: the low 32 bits of XXH64, little-endian
      ZsCsum: begin
        if (nb >= 8'd4) begin
          if (bytes_i[31:0] != xxh_value_i) begin
            fail_o      = 1'b1;
            fail_code_o = amp_pkg::ErrZstdChecksum;
          end else begin
            adv_o   = 8'd32;
            state_d = ZsMagic;
          end
        end else begin
          miss = 1'b1;
        end
      end
      default: state_d = ZsIdle;
    endcase
    // A field that passes the source's end
    if (miss && in_end_i) begin
      fail_o      = 1'b1;
      fail_code_o = amp_pkg::ErrInputEnd;
    end
    if (fail_o) state_d = ZsIdle;
    // Nothing moves while the controller holds the walk (read error, abort, write error)
    if (!run_i && state_q != ZsIdle) begin
      state_d       = state_q;
      adv_o         = 8'd0;
      chunk_valid_o = 1'b0;
      xxh_clear_o   = 1'b0;
      xxh_final_o   = 1'b0;
      done_o        = 1'b0;
      fail_o        = 1'b0;
      fhd_en        = 1'b0;
      fields_en     = 1'b0;
      bhdr_en       = 1'b0;
      rem_en        = 1'b0;
      rle_en        = 1'b0;
      skip_en       = 1'b0;
      blk_start     = 1'b0;
      blk_end       = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state_q <= ZsIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // Frame header registers
  always_ff @(posedge clk_i) begin
    if (fhd_en) begin
      ss_q      <= fhd[5];
      cks_q     <= fhd[2];
      did_sz_q  <= did_sz_d;
      fcs_sz_q  <= fcs_sz_d;
      off_fcs_q <= off_fcs_d;
      hdr_len_q <= off_fcs_d + fcs_sz_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fields_en) begin
      fcs_has_q  <= (fcs_sz_q != 4'd0);
      fcs_over_q <= (fcs_val[63:32] != '0);
      fcs_q      <= fcs_val[31:0];
      bmax_q     <= bmax_d;
      win_q      <= win_d;
    end
  end

  // Frame content so far (the room check bounds it by dst_cap). A raw or RLE block's size is
  // added the cycle after its header, from rem_q, so that the add starts at registers: the
  // header loads rem_q with the size, and rem_q first moves at the end of that next cycle.
  // Hazard: content_q is read by a compressed block's start (frame_bytes_i, sampled at its
  // header) and by ZsFinal's content-size check. The cycle of the add is the first of ZsRaw
  // or ZsRleByte, each of which lasts at least one cycle, so even a block of size 0 (ZsRaw,
  // then ZsBhdr or ZsDrain) is counted before the next header or the frame's end reads it,
  // and back-to-back blocks lose no cycle. The add does not wait for run_i: it moves no data.
  assign size_pend_d = bhdr_en && !blk_start;

  always_comb begin
    content_en = fields_en || size_pend_q || blk_end;
    if (fields_en) begin
      content_d = '0;
    end else if (size_pend_q) begin
      content_d = content_q + 32'(rem_q);
    end else begin
      content_d = content_q + 32'(blk_out);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      size_pend_q <= 1'b0;
    end else begin
      size_pend_q <= size_pend_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (content_en) content_q <= content_d;
  end

  always_ff @(posedge clk_i) begin
    if (bhdr_en) begin
      last_q   <= bytes_i[0];
      bh_off_q <= abs_i;
    end
    if (rem_en) rem_q <= rem_d;
    if (rle_en) rle_q <= bytes_i[7:0];
    if (skip_en) skip_q <= skip_d;
  end

  // The record's checksum: that of the last frame whose content was complete
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      cksum_q <= XxhEmpty;
    end else if (state_q == ZsFinal && xxh_done_i && run_i) begin
      cksum_q <= xxh_value_i;
    end
  end

  assign checksum_o = cksum_q;
  assign ck_upd_o   = (state_q == ZsFinal) && xxh_done_i && run_i;

  amp_zstd_blk #(
      .FarDataW(FarDataW)
  ) u_blk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .frame_start_i(fields_en),
      .start_i      (blk_start),
      .bsz_i        (BlockMaxW'(bsz)),
      .hdr_abs_i    (abs_i),
      .bmax_i       (bmax_q),
      .window_i     (win_q),
      .frame_bytes_i(content_q),
      .room_i       (room_i),
      .bytes_i      (bytes_i),
      .nb_i         (nb),
      .in_end_i     (in_end_i),
      .abs_i        (abs_i),
      .adv_o        (blk_adv),
      .cmd_valid_o  (blk_cmd_valid),
      .cmd_op_o     (blk_cmd_op),
      .cmd_bytes_o  (blk_cmd_bytes),
      .cmd_data_o   (blk_cmd_data),
      .cmd_room_i   (cmd_room_i),
      .far_ok_i     (far_ok_i),
      .produced_i   (produced_i),
      .acked_i      (acked_i),
      .far_mode_o   (far_mode_o),
      .far_valid_o  (far_valid_o),
      .far_ready_i  (far_ready_i),
      .far_off_o    (far_off_o),
      .far_len_o    (far_len_o),
      .far_dvalid_i (far_dvalid_i),
      .far_dready_o (far_dready_o),
      .far_data_i   (far_data_i),
      .far_bytes_i  (far_bytes_i),
      .far_last_i   (far_last_i),
      .far_err_i    (far_err_i),
      .done_o       (blk_done),
      .out_bytes_o  (blk_out),
      .fail_o       (blk_fail),
      .fail_code_o  (blk_fail_code),
      .fail_off_o   (blk_fail_off)
  );

  // Unused_bit of the descriptor: not interpreted (the format's rule)
  logic unused_fhd;
  assign unused_fhd = fhd[4];

endmodule
