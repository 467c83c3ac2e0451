// amp_zstd_exec: execution of a Zstandard block's sequences on the copy engine ("Zstandard
//   Compression Format", sections "Sequence Execution", "Repeat offsets");
//   doc/units/zstd_decoder.rst, "Compressed blocks".
// Function: takes the tokens of amp_zstd_seq through a four-entry FIFO. A sequence is checked
//   (literals past the section, the offset after the repeat-offset rules: 0, past the frame's
//   bytes or the window, the block maximum, past 32 KiB without far reads, the room) and
//   executed: its literals as LIT commands from the block RAM (raw), the literal RAM (Huffman)
//   or the RLE byte, then its match as COPY commands of up to 256 bytes, or, past the lane's
//   32 KiB history, as far reads of up to 1 KiB from the destination (once acked_i covers
//   them) whose bytes leave as LIT commands. The end token writes the block's last literals.
//   Keeps the frame's three repeat offsets.
// Latency: one cycle of checks a token, then one command a cycle (a literal chunk stays inside
//   one 16-byte RAM word); a command leaves one cycle after its RAM read. A far piece: 4 cycles
//   of address, the wait for acked_i, the read, then 16 bytes a cycle.
// Handshakes: start_i (one cycle, idle unit) with the block's literal source, sizes and
//   limits; frame_start_i resets the repeat offsets. Commands are pushed only while
//   cmd_room_i (cmd_valid_o has no ready). far_valid_o/far_ready_i and far_dvalid_i/
//   far_dready_o AXI-style; far_mode_o is high from a block's first far piece to its end.
//   done_o (with out_bytes_o) or fail_o is one cycle.
module amp_zstd_exec
  import amp_inf_pkg::*;
  import amp_zstd_blk_pkg::*;
#(
    parameter  int unsigned FarDataW  = 256,
    localparam int unsigned FarBytesW = $clog2(FarDataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Frame start (repeat offsets 1, 4, 8), block start and its limits
    input  logic                                frame_start_i,
    input  logic                                start_i,
    input  lit_src_e                            lit_src_i,
    input  logic                                lit_four_i,
    input  logic              [   BlkByteW-1:0] lit_total_i,
    input  logic              [   BlkByteW-1:0] lit_each_i,
    input  logic              [   BlkByteW-1:0] lit_base_i,
    input  logic              [            7:0] rle_byte_i,
    input  logic              [   BlkByteW-1:0] block_max_i,
    input  logic              [           23:0] window_i,
    input  logic              [           31:0] frame_bytes_i,
    input  logic              [           31:0] room_i,
    // Far history: allowed for the job, bytes pushed before the block, bytes acknowledged
    input  logic                                far_ok_i,
    input  logic              [           31:0] produced_i,
    input  logic              [           31:0] acked_i,
    // Tokens from amp_zstd_seq
    input  logic                                tok_valid_i,
    output logic                                tok_ready_o,
    input  seq_tok_t                            tok_i,
    // Block RAM reads (raw literals)
    output logic                                blk_req_o,
    output logic              [   BlkWordW-1:0] blk_addr_o,
    input  logic                                blk_gnt_i,
    input  logic              [   BlkDataW-1:0] blk_rdata_i,
    // Literal RAM reads (read data in the next cycle)
    output logic                                lit_req_o,
    output logic              [   BlkWordW-1:0] lit_addr_o,
    input  logic              [   BlkDataW-1:0] lit_rdata_i,
    // Commands to the copy engine
    output logic                                cmd_valid_o,
    output amp_copy_op_e                        cmd_op_o,
    output logic              [   CopyCntW-1:0] cmd_bytes_o,
    output logic              [CopyBytes*8-1:0] cmd_data_o,
    input  logic                                cmd_room_i,
    // Far reads: destination offset and length; the read's beats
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
    // Result
    output logic                                done_o,
    output logic              [   BlkByteW-1:0] out_bytes_o,
    output logic                                fail_o,
    output amp_pkg::amp_err_e                   fail_code_o,
    output logic                                fail_at_stream_o
);

  localparam logic [31:0] HistBytes = 32'd32768;
  localparam logic [16:0] CopyPiece = 17'd256;
  // A far read: at most 1 KiB, within both configurations' read caps (doc/units/inflate_lane.rst)
  localparam logic [16:0] FarPiece = 17'd1024;

  if (FarDataW != 128 && FarDataW != 256) begin : gen_check_far_w
    $fatal(1, "amp_zstd_exec: FarDataW must be 128 or 256");
  end

  typedef enum logic [3:0] {
    ExIdle,
    ExTok,
    ExLit,
    ExMatch,
    ExFarPos,
    ExFarSrc,
    ExFarEnd,
    ExFarWait,
    ExFarReq,
    ExFarData,
    ExDone,
    ExFail
  } ex_state_e;

  ex_state_e                         state_q;
  ex_state_e                         state_d;
  // Token FIFO
  logic                              fifo_valid;
  logic                              fifo_pop;
  seq_tok_t                          tok;
  // Block state
  lit_src_e                          src_q;
  logic                              four_q;
  logic              [ BlkByteW-1:0] total_q;
  logic              [ BlkByteW-1:0] each_q;
  logic              [          7:0] rle_q;
  logic              [ BlkByteW-1:0] bmax_q;
  logic              [         23:0] window_q;
  logic              [         31:0] fbytes_q;
  logic              [         31:0] room_q;
  logic              [ BlkByteW-1:0] lit_pos_q;
  logic              [ BlkByteW-1:0] lit_pos_d;
  logic              [ BlkByteW-1:0] out_q;
  logic              [ BlkByteW-1:0] out_d;
  logic                              final_q;
  logic                              final_d;
  // The literal cursor: byte address in its RAM, bytes left in its stream, stream index
  logic              [ BlkByteW-1:0] addr_q;
  logic              [ BlkByteW-1:0] addr_d;
  logic              [ BlkByteW-1:0] seg_rem_q;
  logic              [ BlkByteW-1:0] seg_rem_d;
  logic              [          1:0] seg_q;
  logic              [          1:0] seg_d;
  // The current sequence's work
  logic              [         16:0] lit_rem_q;
  logic              [         16:0] lit_rem_d;
  logic              [         16:0] mat_rem_q;
  logic              [         16:0] mat_rem_d;
  logic              [         15:0] dist_q;
  logic              [         15:0] dist_d;
  logic                              far_q;
  logic                              far_d;
  logic              [         23:0] foff_q;
  logic              [         23:0] foff_d;
  // Far piece: positions (destination offsets), length, bytes left, the beat register
  logic                              far_mode_q;
  logic                              far_mode_d;
  logic              [         31:0] fa_q;
  logic              [         31:0] fa_d;
  logic              [         31:0] fb_q;
  logic              [         31:0] fb_d;
  logic              [         10:0] flen_q;
  logic              [         10:0] flen_d;
  logic              [         10:0] frem_q;
  logic              [         10:0] frem_d;
  logic                              fack_q;
  logic              [         31:0] prod_q;
  logic                              fv_q;
  logic                              fv_d;
  logic              [ FarDataW-1:0] fdat_q;
  logic              [ FarDataW-1:0] fdat_d;
  logic              [FarBytesW-1:0] fcnt_q;
  logic              [FarBytesW-1:0] fcnt_d;
  logic              [          4:0] fn;
  logic                              far_take;
  logic                              fok_q;
  // Repeat offsets
  logic              [         31:0] rep_q       [3];
  logic              [         31:0] rep_d       [3];
  logic                              rep_en;
  // Checks of the token at the FIFO's head
  logic              [         31:0] offset;
  logic                              bad_lit;
  logic                              bad_off;
  logic                              bad_max;
  logic                              bad_far;
  logic                              bad_room;
  logic              [         31:0] room_left;
  logic              [ BlkByteW-1:0] rest;
  // Literal chunk of this cycle
  logic              [          4:0] n;
  // Output stage
  logic                              b_valid_q;
  logic                              b_valid_d;
  logic                              b_copy_q;
  logic                              b_copy_d;
  lit_src_e                          b_src_q;
  logic              [          3:0] b_off_q;
  logic              [          4:0] b_n_q;
  logic              [          4:0] b_n_d;
  logic              [         16:0] b_len_q;
  logic              [         16:0] b_len_d;
  logic              [         15:0] b_dist_q;
  logic              [ BlkDataW-1:0] b_word;
  logic              [ BlkDataW-1:0] b_hold_q;
  logic                              b_fresh_q;
  logic                              b_far_q;
  logic                              b_far_d;
  logic              [ BlkDataW-1:0] b_fdat_q;
  logic                              b_free;
  amp_pkg::amp_err_e                 fail_code_q;
  logic              [          2:0] fifo_level;

  amp_fifo_sync #(
      .Width($bits(seq_tok_t)),
      .Depth(4)
  ) u_tok_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(tok_valid_i),
      .wr_ready_o(tok_ready_o),
      .wr_data_i (tok_i),
      .rd_valid_o(fifo_valid),
      .rd_ready_i(fifo_pop),
      .rd_data_o (tok),
      .level_o   (fifo_level)
  );

  // Offset of the head token (section "Repeat offsets") and the new repeat offsets
  always_comb begin
    logic [1:0] which;
    rep_d = rep_q;
    which = 2'(tok.offset_value[1:0] - 2'd1) + ((tok.lit_len == '0) ? 2'd1 : 2'd0);
    if (tok.offset_value > 32'd3) begin
      offset   = tok.offset_value - 32'd3;
      rep_d[0] = offset;
      rep_d[1] = rep_q[0];
      rep_d[2] = rep_q[1];
    end else begin
      unique case (which)
        2'd0: offset = rep_q[0];
        2'd1: begin
          offset   = rep_q[1];
          rep_d[0] = rep_q[1];
          rep_d[1] = rep_q[0];
        end
        2'd2: begin
          offset   = rep_q[2];
          rep_d[0] = rep_q[2];
          rep_d[1] = rep_q[0];
          rep_d[2] = rep_q[1];
        end
        default: begin
          offset   = rep_q[0] - 32'd1;
          rep_d[0] = rep_q[0] - 32'd1;
          rep_d[1] = rep_q[0];
          rep_d[2] = rep_q[1];
        end
      endcase
    end
  end

  // Checks, in the order of doc/units/zstd_decoder.rst
  always_comb begin
    room_left = room_q - 32'(out_q);
    rest = total_q - lit_pos_q;
    bad_lit = (19'(lit_pos_q) + 19'(tok.lit_len)) > 19'(total_q);
    bad_off   = (offset == '0) || (offset > fbytes_q + 32'(out_q) + 32'(tok.lit_len)) ||
                (offset > 32'(window_q));
    bad_max = (19'(out_q) + 19'(tok.lit_len) + 19'(tok.match_len)) > 19'(bmax_q);
    bad_far = (offset > HistBytes) && !fok_q;
    bad_room = (32'(tok.lit_len) + 32'(tok.match_len)) > room_left;
  end

  // The output stage takes a command when it is empty or pushes its own this cycle
  assign b_free = !b_valid_q || cmd_room_i;

  // The literal chunk: up to the end of its RAM word, its stream and the sequence's literals
  always_comb begin
    logic [4:0] to_word;
    to_word = 5'd16 - 5'(addr_q[3:0]);
    n = to_word;
    if (src_q == LitSrcRle) n = 5'd16;
    if (src_q != LitSrcRle && BlkByteW'(n) > seg_rem_q) n = 5'(seg_rem_q);
    if (17'(n) > lit_rem_q) n = 5'(lit_rem_q);
  end

  // The far beat's next chunk: 16 bytes or the beat's rest
  assign fn = (32'(fcnt_q) > 32'd16) ? 5'd16 : 5'(fcnt_q);

  always_comb begin
    state_d          = state_q;
    fifo_pop         = 1'b0;
    lit_pos_d        = lit_pos_q;
    out_d            = out_q;
    final_d          = final_q;
    addr_d           = addr_q;
    seg_rem_d        = seg_rem_q;
    seg_d            = seg_q;
    lit_rem_d        = lit_rem_q;
    mat_rem_d        = mat_rem_q;
    dist_d           = dist_q;
    far_d            = far_q;
    foff_d           = foff_q;
    far_mode_d       = far_mode_q;
    fa_d             = fa_q;
    fb_d             = fb_q;
    flen_d           = flen_q;
    frem_d           = frem_q;
    fv_d             = fv_q;
    fdat_d           = fdat_q;
    fcnt_d           = fcnt_q;
    far_valid_o      = 1'b0;
    far_dready_o     = 1'b0;
    far_take         = 1'b0;
    b_far_d          = 1'b0;
    rep_en           = 1'b0;
    blk_req_o        = 1'b0;
    lit_req_o        = 1'b0;
    b_valid_d        = 1'b0;
    b_copy_d         = 1'b0;
    b_n_d            = n;
    b_len_d          = (mat_rem_q > CopyPiece) ? CopyPiece : mat_rem_q;
    done_o           = 1'b0;
    fail_o           = 1'b0;
    fail_code_o      = amp_pkg::ErrZstdSeqStream;
    fail_at_stream_o = 1'b1;
    unique case (state_q)
      ExIdle:   ;
      // The next token: checks, then its work
      ExTok: begin
        if (fifo_valid) begin
          unique case (tok.kind)
            TokSeq: begin
              fifo_pop = 1'b1;
              if (bad_lit) begin
                fail_code_o = amp_pkg::ErrZstdLitOverrun;
                state_d     = ExFail;
              end else if (bad_off) begin
                fail_code_o = amp_pkg::ErrZstdOffset;
                state_d     = ExFail;
              end else if (bad_max) begin
                fail_code_o = amp_pkg::ErrZstdBlockOutput;
                state_d     = ExFail;
              end else if (bad_far) begin
                fail_code_o = amp_pkg::ErrZstdHistory;
                state_d     = ExFail;
              end else if (bad_room) begin
                fail_code_o = amp_pkg::ErrOutOverflow;
                state_d     = ExFail;
              end else begin
                rep_en    = 1'b1;
                lit_rem_d = tok.lit_len;
                mat_rem_d = tok.match_len;
                dist_d    = 16'(offset);
                far_d     = (offset > HistBytes);
                foff_d    = 24'(offset);
                lit_pos_d = lit_pos_q + BlkByteW'(tok.lit_len);
                out_d     = out_q + BlkByteW'(tok.lit_len) + BlkByteW'(tok.match_len);
                state_d   = (tok.lit_len == '0) ? ExMatch : ExLit;
              end
            end
            TokEnd: begin
              fifo_pop = 1'b1;
              if (19'(out_q) + 19'(rest) > 19'(bmax_q)) begin
                fail_code_o = amp_pkg::ErrZstdBlockOutput;
                state_d     = ExFail;
              end else if (32'(rest) > room_left) begin
                fail_code_o = amp_pkg::ErrOutOverflow;
                state_d     = ExFail;
              end else begin
                lit_rem_d = 17'(rest);
                mat_rem_d = '0;
                lit_pos_d = total_q;
                out_d     = out_q + rest;
                final_d   = 1'b1;
                state_d   = (rest == '0) ? ExDone : ExLit;
              end
            end
            default: begin
              fifo_pop = 1'b1;
              state_d  = ExFail;
            end
          endcase
        end
      end
      // Literal chunks, one a cycle
      ExLit: begin
        blk_req_o = b_free && (src_q == LitSrcBlk) && (lit_rem_q != '0);
        if (lit_rem_q == '0) begin
          state_d = ExMatch;
        end else if (b_free && (src_q != LitSrcBlk || blk_gnt_i)) begin
          lit_req_o = (src_q == LitSrcRam);
          b_valid_d = 1'b1;
          lit_rem_d = lit_rem_q - 17'(n);
          if (lit_rem_q == 17'(n))
            state_d = (mat_rem_q != '0) ? ExMatch : (final_q ? ExDone : ExTok);
          addr_d    = addr_q + BlkByteW'(n);
          seg_rem_d = seg_rem_q - BlkByteW'(n);
          if (four_q && seg_rem_q == BlkByteW'(n) && seg_q != 2'd3) begin
            seg_d     = seg_q + 2'd1;
            addr_d    = BlkByteW'({seg_q + 2'd1, 15'b0});
            seg_rem_d = (seg_q == 2'd2) ? total_q - each_q - each_q - each_q : each_q;
          end
        end
      end
      // The match, in pieces
      ExMatch: begin
        if (mat_rem_q == '0) begin
          state_d = final_q ? ExDone : ExTok;
        end else if (far_q) begin
          // A far piece: Q = produced + out - mat_rem is the destination offset of its first
          // output byte, S = Q - offset of its source
          far_mode_d = 1'b1;
          fa_d       = prod_q + 32'(out_q);
          fb_d       = 32'(mat_rem_q) + 32'(foff_q);
          flen_d     = 11'((mat_rem_q > FarPiece) ? FarPiece : mat_rem_q);
          state_d    = ExFarPos;
        end else if (b_free) begin
          b_valid_d = 1'b1;
          b_copy_d  = 1'b1;
          mat_rem_d = mat_rem_q - b_len_d;
          if (mat_rem_q == b_len_d) state_d = final_q ? ExDone : ExTok;
        end
      end
      ExFarPos: begin
        fa_d    = fa_q - fb_q;
        state_d = ExFarSrc;
      end
      // fb: the end of the source bytes, which must be acknowledged before they are read
      ExFarSrc: begin
        fb_d    = fa_q + 32'(flen_q);
        state_d = ExFarEnd;
      end
      ExFarEnd: state_d = ExFarWait;
      ExFarWait: begin
        if (fack_q) state_d = ExFarReq;
      end
      ExFarReq: begin
        far_valid_o = 1'b1;
        frem_d      = flen_q;
        fv_d        = 1'b0;
        if (far_ready_i) state_d = ExFarData;
      end
      // The read's beats, 16 bytes a cycle as LIT commands; the next beat is taken in the cycle
      // the register's last chunk leaves
      ExFarData: begin
        if (fv_q && b_free) begin
          b_valid_d = 1'b1;
          b_far_d   = 1'b1;
          b_n_d     = fn;
          // The register's next 16 bytes (none left in a 16-byte beat)
          fdat_d    = FarDataW'({128'd0, fdat_q} >> 128);
          fcnt_d    = fcnt_q - FarBytesW'(fn);
          frem_d    = frem_q - 11'(fn);
          if (fcnt_q == FarBytesW'(fn)) fv_d = 1'b0;
          if (frem_q == 11'(fn)) begin
            mat_rem_d = mat_rem_q - 17'(flen_q);
            if (mat_rem_q == 17'(flen_q)) state_d = final_q ? ExDone : ExTok;
            else state_d = ExMatch;
          end
        end
        far_dready_o = !fv_q || (b_free && (fcnt_q == FarBytesW'(fn)) && (frem_q != 11'(fn)));
        far_take     = far_dvalid_i && far_dready_o;
        if (far_take) begin
          fv_d   = 1'b1;
          fdat_d = far_data_i;
          fcnt_d = far_bytes_i;
          if (far_err_i != 2'b00) begin
            fv_d = 1'b0;
            fail_code_o = (far_err_i == amp_pkg::RespSlverr) ? amp_pkg::ErrRdSlverr :
                                                               amp_pkg::ErrRdDecerr;
            state_d = ExFail;
          end
        end
      end
      // The block's output is all pushed
      ExDone: begin
        if (!b_valid_q) begin
          done_o  = 1'b1;
          state_d = ExIdle;
        end
      end
      // The first failure, once the commands before it are pushed
      ExFail: begin
        if (!b_valid_q) begin
          fail_o = 1'b1;
          fail_code_o = fail_code_q;
          fail_at_stream_o = (fail_code_q != amp_pkg::ErrZstdBlockOutput) &&
                             (fail_code_q != amp_pkg::ErrOutOverflow) &&
                             (fail_code_q != amp_pkg::ErrRdSlverr) &&
                             (fail_code_q != amp_pkg::ErrRdDecerr);
          state_d = ExIdle;
        end
      end
      default:  state_d = ExIdle;
    endcase
    // Far mode ends with the block
    if (state_d == ExIdle) far_mode_d = 1'b0;
    if (start_i) begin
      state_d   = ExTok;
      lit_pos_d = '0;
      out_d     = '0;
      final_d   = 1'b0;
      addr_d    = (lit_src_i == LitSrcBlk) ? lit_base_i : '0;
      seg_rem_d = lit_four_i ? lit_each_i : lit_total_i;
      seg_d     = '0;
    end
  end

  // The failing check is registered in ExTok (or a far read's error in ExFarData); the failure
  // leaves once the output stage is empty
  always_ff @(posedge clk_i) begin
    if (state_q == ExTok || state_q == ExFarData) fail_code_q <= fail_code_o;
  end

  assign far_mode_o = far_mode_q;
  assign far_off_o  = fa_q;
  assign far_len_o  = 32'(flen_q);

  assign blk_addr_o = BlkWordW'(addr_q >> 4);
  assign lit_addr_o = BlkWordW'(addr_q >> 4);

  // Output stage: the command, with the RAM word read in the cycle before
  always_comb begin
    unique case (b_src_q)
      LitSrcBlk: b_word = blk_rdata_i >> {b_off_q, 3'b000};
      LitSrcRam: b_word = lit_rdata_i >> {b_off_q, 3'b000};
      default:   b_word = {BlkWordBytes{rle_q}};
    endcase
    // A command held for room keeps the word read for it (the block RAM serves others)
    if (!b_fresh_q) b_word = b_hold_q;
    cmd_valid_o = b_valid_q && cmd_room_i;
    cmd_op_o    = b_copy_q ? CmdCopy : CmdLit;
    cmd_bytes_o = CopyCntW'(b_n_q);
    cmd_data_o  = b_word;
    if (b_far_q) cmd_data_o = b_fdat_q;
    if (b_copy_q) begin
      cmd_data_o        = '0;
      cmd_data_o[8:0]   = 9'(b_len_q);
      cmd_data_o[31:16] = b_dist_q;
    end
  end

  assign out_bytes_o = out_q;

  // Not used: the FIFO's level (tok_ready_o is its room), the piece length's upper bits
  logic unused_exec;
  assign unused_exec = ^{fifo_level, b_len_q[16:9], far_last_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= ExIdle;
      b_valid_q  <= 1'b0;
      b_fresh_q  <= 1'b0;
      far_mode_q <= 1'b0;
      fv_q       <= 1'b0;
    end else begin
      state_q    <= state_d;
      far_mode_q <= far_mode_d;
      fv_q       <= fv_d;
      if (b_free) begin
        b_valid_q <= b_valid_d;
        b_fresh_q <= b_valid_d;
      end else begin
        b_fresh_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || frame_start_i) begin
      rep_q[0] <= 32'd1;
      rep_q[1] <= 32'd4;
      rep_q[2] <= 32'd8;
    end else if (rep_en) begin
      rep_q <= rep_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      src_q    <= lit_src_i;
      four_q   <= lit_four_i;
      total_q  <= lit_total_i;
      each_q   <= lit_each_i;
      rle_q    <= rle_byte_i;
      bmax_q   <= block_max_i;
      window_q <= window_i;
      fbytes_q <= frame_bytes_i;
      room_q   <= room_i;
      prod_q   <= produced_i;
      fok_q    <= far_ok_i;
    end
    lit_pos_q <= lit_pos_d;
    out_q     <= out_d;
    final_q   <= final_d;
    addr_q    <= addr_d;
    seg_rem_q <= seg_rem_d;
    seg_q     <= seg_d;
    lit_rem_q <= lit_rem_d;
    mat_rem_q <= mat_rem_d;
    dist_q    <= dist_d;
    far_q     <= far_d;
    foff_q    <= foff_d;
    fa_q      <= fa_d;
    fb_q      <= fb_d;
    flen_q    <= flen_d;
    frem_q    <= frem_d;
    fdat_q    <= fdat_d;
    fcnt_q    <= fcnt_d;
    // The wait's compare from registers: acked_i only grows during a job
    fack_q    <= (acked_i >= fb_q);
    if (b_valid_q && b_fresh_q) b_hold_q <= b_word;
    if (b_valid_d) begin
      b_copy_q <= b_copy_d;
      b_src_q  <= src_q;
      b_off_q  <= addr_q[3:0];
      b_n_q    <= b_n_d;
      b_len_q  <= b_len_d;
      b_dist_q <= dist_q;
      b_far_q  <= b_far_d;
      b_fdat_q <= fdat_q[BlkDataW-1:0];
    end
  end

endmodule
