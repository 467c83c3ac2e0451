// amp_zstd_exec: execution of a Zstandard block's sequences on the copy engine ("Zstandard
//   Compression Format", sections "Sequence Execution", "Repeat offsets");
//   doc/units/zstd_decoder.rst, "Compressed blocks".
// Function: takes the tokens of amp_zstd_seq through a four-entry FIFO. A sequence is checked
//   (literals past the section, the offset after the repeat-offset rules: 0, past the frame's
//   bytes or the window, the block maximum, past 32 KiB without far reads, the room) and
//   executed: its literals as LIT commands from the block RAM (raw), the literal RAM (Huffman)
//   or the RLE byte, then its match as COPY commands of up to 256 bytes, or, past the lane's
//   32 KiB history, from far reads of the destination. A resolve stage (checks, repeat offsets,
//   far reads of up to 256 bytes once acked_i covers them) runs up to 16 tokens ahead of the
//   execute stage (commands; far data as LIT commands). The end token writes the last literals.
// Latency: one cycle of checks a token, then one command a cycle (a literal chunk stays inside
//   one 16-byte RAM word); a command leaves one cycle after its RAM read. A far piece: 4 cycles
//   from the token to its request, then the read; its data 16 bytes a cycle.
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
  // A far read: at most 256 bytes, so at most 3 AXI bursts (doc/units/inflate_lane.rst)
  localparam logic [16:0] FarPiece = 17'd256;
  // Resolved tokens ahead of the execute stage: enough to keep the requester's far reads in
  // flight when far matches are a few tokens apart
  localparam int unsigned RsDepth = 16;

  if (FarDataW != 128 && FarDataW != 256) begin : gen_check_far_w
    $fatal(1, "amp_zstd_exec: FarDataW must be 128 or 256");
  end

  // A resolved token: its checks, offset and far flag, from the resolve stage to the execute
  // stage (the end token carries the block's last literals in lit_len)
  typedef enum logic [1:0] {
    RsSeq,
    RsEnd,
    RsFail
  } rs_kind_e;

  typedef struct packed {
    rs_kind_e          kind;
    logic              is_far;
    logic [23:0]       offset;
    logic [16:0]       match_len;
    logic [16:0]       lit_len;
    amp_pkg::amp_err_e code;
  } rs_ent_t;

  // Resolve stage: checks and offsets one token at a time, then a far match's reads
  typedef enum logic [2:0] {
    RsIdle,
    RsTok,
    RsFarSrc,
    RsFarEnd,
    RsFarWait,
    RsFarReq,
    RsHold
  } rs_state_e;

  // Execute stage: the commands of each resolved token
  typedef enum logic [2:0] {
    ExIdle,
    ExTok,
    ExLit,
    ExMatch,
    ExFarData,
    ExDone,
    ExFail
  } ex_state_e;

  rs_state_e                                 rs_q;
  rs_state_e                                 rs_d;
  ex_state_e                                 state_q;
  ex_state_e                                 state_d;
  // Token FIFO
  logic                                      fifo_valid;
  logic                                      fifo_pop;
  seq_tok_t                                  tok;
  logic              [                  2:0] fifo_level;
  // Resolved FIFO
  logic                                      rs_push;
  rs_ent_t                                   rs_ent;
  logic                                      rs_room;
  logic                                      rq_valid;
  logic                                      rq_pop;
  rs_ent_t                                   rq;
  logic              [$clog2(RsDepth+1)-1:0] rq_level;
  // Block state
  lit_src_e                                  src_q;
  logic                                      four_q;
  logic              [         BlkByteW-1:0] total_q;
  logic              [         BlkByteW-1:0] each_q;
  logic              [                  7:0] rle_q;
  logic              [         BlkByteW-1:0] bmax_q;
  logic              [                 23:0] window_q;
  logic              [                 31:0] fbytes_q;
  logic              [                 31:0] room_q;
  logic                                      fok_q;
  // Resolve stage: literals and output so far, the job position after them, repeat offsets
  logic              [         BlkByteW-1:0] lit_pos_q;
  logic              [         BlkByteW-1:0] lit_pos_d;
  logic              [         BlkByteW-1:0] out_q;
  logic              [         BlkByteW-1:0] out_d;
  logic              [                 31:0] pos_q;
  logic              [                 31:0] pos_d;
  logic              [                 31:0] rep_q       [3];
  logic              [                 31:0] rep_d       [3];
  logic                                      rep_en;
  // Resolve stage, far reads: next piece's source, its end and length, bytes left, offset
  logic              [                 31:0] fs_q;
  logic              [                 31:0] fs_d;
  logic              [                 31:0] fend_q;
  logic              [                 31:0] fend_d;
  logic              [                  8:0] flen_q;
  logic              [                  8:0] flen_d;
  logic              [                 16:0] fleft_q;
  logic              [                 16:0] fleft_d;
  logic              [                 23:0] foff_q;
  logic              [                 23:0] foff_d;
  logic                                      fack_q;
  logic                                      far_mode_q;
  logic                                      far_mode_d;
  // Checks of the token at the FIFO's head
  logic              [                 31:0] offset;
  logic                                      bad_lit;
  logic                                      bad_off;
  logic                                      bad_max;
  logic                                      bad_far;
  logic                                      bad_room;
  logic              [                 31:0] room_left;
  logic              [         BlkByteW-1:0] rest;
  // Execute stage: the literal cursor (byte address in its RAM, bytes left in its stream,
  // stream index), the current token's work
  logic                                      final_q;
  logic                                      final_d;
  logic              [         BlkByteW-1:0] addr_q;
  logic              [         BlkByteW-1:0] addr_d;
  logic              [         BlkByteW-1:0] seg_rem_q;
  logic              [         BlkByteW-1:0] seg_rem_d;
  logic              [                  1:0] seg_q;
  logic              [                  1:0] seg_d;
  logic              [                 16:0] lit_rem_q;
  logic              [                 16:0] lit_rem_d;
  logic              [                 16:0] mat_rem_q;
  logic              [                 16:0] mat_rem_d;
  logic              [                 15:0] dist_q;
  logic              [                 15:0] dist_d;
  logic                                      far_q;
  logic                                      far_d;
  amp_pkg::amp_err_e                         fail_code_q;
  amp_pkg::amp_err_e                         fail_code_d;
  // Execute stage, far data: bytes still to take from the stream, the beat register
  logic              [                 16:0] ftake_q;
  logic              [                 16:0] ftake_d;
  logic                                      fv_q;
  logic                                      fv_d;
  logic              [         FarDataW-1:0] fdat_q;
  logic              [         FarDataW-1:0] fdat_d;
  logic              [        FarBytesW-1:0] fcnt_q;
  logic              [        FarBytesW-1:0] fcnt_d;
  logic              [                  4:0] fn;
  logic                                      far_take;
  // Literal chunk of this cycle
  logic              [                  4:0] n;
  // Output stage
  logic                                      b_valid_q;
  logic                                      b_valid_d;
  logic                                      b_copy_q;
  logic                                      b_copy_d;
  lit_src_e                                  b_src_q;
  logic              [                  3:0] b_off_q;
  logic              [                  4:0] b_n_q;
  logic              [                  4:0] b_n_d;
  logic              [                 16:0] b_len_q;
  logic              [                 16:0] b_len_d;
  logic              [                 15:0] b_dist_q;
  logic              [         BlkDataW-1:0] b_word;
  logic              [         BlkDataW-1:0] b_hold_q;
  logic                                      b_fresh_q;
  logic                                      b_far_q;
  logic                                      b_far_d;
  logic              [         BlkDataW-1:0] b_fdat_q;
  logic                                      b_free;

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

  // Resolved tokens: the resolve stage runs up to RsDepth tokens (and a far match's reads)
  // ahead of the execute stage, so far reads are in flight while earlier tokens execute
  amp_fifo_sync #(
      .Width($bits(rs_ent_t)),
      .Depth(RsDepth)
  ) u_rs_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni && !start_i),
      .wr_valid_i(rs_push),
      .wr_ready_o(rs_room),
      .wr_data_i (rs_ent),
      .rd_valid_o(rq_valid),
      .rd_ready_i(rq_pop),
      .rd_data_o (rq),
      .level_o   (rq_level)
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

  // Resolve stage: a token a cycle into the resolved FIFO; a far match then requests its
  // source in pieces, each once the acknowledged bytes cover it (fack_q, registered)
  always_comb begin
    rs_d        = rs_q;
    fifo_pop    = 1'b0;
    rs_push     = 1'b0;
    rs_ent      = '0;
    rs_ent.kind = RsSeq;
    rs_ent.code = amp_pkg::ErrZstdSeqStream;
    lit_pos_d   = lit_pos_q;
    out_d       = out_q;
    pos_d       = pos_q;
    rep_en      = 1'b0;
    fs_d        = fs_q;
    fend_d      = fend_q;
    flen_d      = flen_q;
    fleft_d     = fleft_q;
    foff_d      = foff_q;
    far_mode_d  = far_mode_q;
    far_valid_o = 1'b0;
    unique case (rs_q)
      RsIdle:    ;
      RsTok: begin
        if (fifo_valid && rs_room) begin
          fifo_pop    = 1'b1;
          rs_push     = 1'b1;
          rs_d        = RsHold;
          rs_ent.kind = RsFail;
          unique case (tok.kind)
            TokSeq: begin
              if (bad_lit) begin
                rs_ent.code = amp_pkg::ErrZstdLitOverrun;
              end else if (bad_off) begin
                rs_ent.code = amp_pkg::ErrZstdOffset;
              end else if (bad_max) begin
                rs_ent.code = amp_pkg::ErrZstdBlockOutput;
              end else if (bad_far) begin
                rs_ent.code = amp_pkg::ErrZstdHistory;
              end else if (bad_room) begin
                rs_ent.code = amp_pkg::ErrOutOverflow;
              end else begin
                rs_ent.kind      = RsSeq;
                rs_ent.is_far    = (offset > HistBytes);
                rs_ent.offset    = 24'(offset);
                rs_ent.lit_len   = tok.lit_len;
                rs_ent.match_len = tok.match_len;
                rep_en           = 1'b1;
                lit_pos_d        = lit_pos_q + BlkByteW'(tok.lit_len);
                out_d            = out_q + BlkByteW'(tok.lit_len) + BlkByteW'(tok.match_len);
                pos_d            = pos_q + 32'(tok.lit_len) + 32'(tok.match_len);
                rs_d             = RsTok;
                if (offset > HistBytes) begin
                  // Q, the destination offset of the match's first byte, then S = Q - offset
                  far_mode_d = 1'b1;
                  fs_d       = pos_q + 32'(tok.lit_len);
                  foff_d     = 24'(offset);
                  fleft_d    = tok.match_len;
                  rs_d       = RsFarSrc;
                end
              end
            end
            TokEnd: begin
              if (19'(out_q) + 19'(rest) > 19'(bmax_q)) begin
                rs_ent.code = amp_pkg::ErrZstdBlockOutput;
              end else if (32'(rest) > room_left) begin
                rs_ent.code = amp_pkg::ErrOutOverflow;
              end else begin
                rs_ent.kind    = RsEnd;
                rs_ent.lit_len = 17'(rest);
                lit_pos_d      = total_q;
                out_d          = out_q + rest;
              end
            end
            default: ;
          endcase
        end
      end
      RsFarSrc: begin
        fs_d = fs_q - 32'(foff_q);
        rs_d = RsFarEnd;
      end
      // The piece: at most FarPiece bytes; its end must be acknowledged before it is read
      RsFarEnd: begin
        flen_d = 9'((fleft_q > FarPiece) ? FarPiece : fleft_q);
        fend_d = fs_q + ((fleft_q > FarPiece) ? 32'(FarPiece) : 32'(fleft_q));
        rs_d   = RsFarWait;
      end
      RsFarWait: rs_d = RsFarReq;
      // fack_q stays high once set (acked_i only grows), so the request is held until taken
      RsFarReq: begin
        far_valid_o = fack_q;
        if (fack_q && far_ready_i) begin
          fs_d    = fend_q;
          fleft_d = fleft_q - 17'(flen_q);
          rs_d    = (fleft_q == 17'(flen_q)) ? RsTok : RsFarEnd;
        end
      end
      RsHold:    ;
      default:   rs_d = RsIdle;
    endcase
    if (start_i) begin
      rs_d      = RsTok;
      lit_pos_d = '0;
      out_d     = '0;
      pos_d     = produced_i;
    end
    // Both stages end with the block; far mode with them
    if (done_o || fail_o) begin
      rs_d       = RsIdle;
      far_mode_d = 1'b0;
    end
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

  // Execute stage
  always_comb begin
    state_d          = state_q;
    rq_pop           = 1'b0;
    final_d          = final_q;
    addr_d           = addr_q;
    seg_rem_d        = seg_rem_q;
    seg_d            = seg_q;
    lit_rem_d        = lit_rem_q;
    mat_rem_d        = mat_rem_q;
    dist_d           = dist_q;
    far_d            = far_q;
    fail_code_d      = fail_code_q;
    ftake_d          = ftake_q;
    fv_d             = fv_q;
    fdat_d           = fdat_q;
    fcnt_d           = fcnt_q;
    far_dready_o     = 1'b0;
    far_take         = 1'b0;
    blk_req_o        = 1'b0;
    lit_req_o        = 1'b0;
    b_valid_d        = 1'b0;
    b_copy_d         = 1'b0;
    b_far_d          = 1'b0;
    b_n_d            = n;
    b_len_d          = (mat_rem_q > CopyPiece) ? CopyPiece : mat_rem_q;
    done_o           = 1'b0;
    fail_o           = 1'b0;
    fail_code_o      = amp_pkg::ErrZstdSeqStream;
    fail_at_stream_o = 1'b1;
    unique case (state_q)
      ExIdle:  ;
      // The next resolved token
      ExTok: begin
        if (rq_valid) begin
          rq_pop    = 1'b1;
          lit_rem_d = rq.lit_len;
          mat_rem_d = rq.match_len;
          dist_d    = 16'(rq.offset);
          far_d     = rq.is_far;
          unique case (rq.kind)
            RsSeq: state_d = (rq.lit_len == '0) ? ExMatch : ExLit;
            RsEnd: begin
              mat_rem_d = '0;
              final_d   = 1'b1;
              state_d   = (rq.lit_len == '0) ? ExDone : ExLit;
            end
            default: begin
              fail_code_d = rq.code;
              state_d     = ExFail;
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
      // The match: COPY pieces from the history, or the far data in the response stream
      ExMatch: begin
        if (mat_rem_q == '0) begin
          state_d = final_q ? ExDone : ExTok;
        end else if (far_q) begin
          ftake_d = mat_rem_q;
          fv_d    = 1'b0;
          state_d = ExFarData;
        end else if (b_free) begin
          b_valid_d = 1'b1;
          b_copy_d  = 1'b1;
          mat_rem_d = mat_rem_q - b_len_d;
          if (mat_rem_q == b_len_d) state_d = final_q ? ExDone : ExTok;
        end
      end
      // The far reads' beats (the match's pieces back to back), 16 bytes a cycle as LIT
      // commands; the next beat is taken in the cycle the register's last chunk leaves
      ExFarData: begin
        if (fv_q && b_free) begin
          b_valid_d = 1'b1;
          b_far_d   = 1'b1;
          b_n_d     = fn;
          // The register's next 16 bytes (none left in a 16-byte beat)
          fdat_d    = FarDataW'({128'd0, fdat_q} >> 128);
          fcnt_d    = fcnt_q - FarBytesW'(fn);
          mat_rem_d = mat_rem_q - 17'(fn);
          if (fcnt_q == FarBytesW'(fn)) fv_d = 1'b0;
          if (mat_rem_q == 17'(fn)) state_d = final_q ? ExDone : ExTok;
        end
        far_dready_o = (ftake_q != '0) && (!fv_q || (b_free && (fcnt_q == FarBytesW'(fn))));
        far_take = far_dvalid_i && far_dready_o;
        if (far_take) begin
          fv_d    = 1'b1;
          fdat_d  = far_data_i;
          fcnt_d  = far_bytes_i;
          ftake_d = ftake_q - 17'(far_bytes_i);
          if (far_err_i != 2'b00) begin
            fv_d = 1'b0;
            fail_code_d = (far_err_i == amp_pkg::RespSlverr) ? amp_pkg::ErrRdSlverr :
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
      default: state_d = ExIdle;
    endcase
    if (start_i) begin
      state_d   = ExTok;
      final_d   = 1'b0;
      addr_d    = (lit_src_i == LitSrcBlk) ? lit_base_i : '0;
      seg_rem_d = lit_four_i ? lit_each_i : lit_total_i;
      seg_d     = '0;
    end
  end

  assign far_mode_o = far_mode_q;
  assign far_off_o  = fs_q;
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

  // Not used: the FIFOs' levels (their ready is the room), the piece length's upper bits, the
  // far beats' last flag (the executor counts the bytes of each match)
  logic unused_exec;
  assign unused_exec = ^{fifo_level, rq_level, b_len_q[16:9], far_last_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rs_q       <= RsIdle;
      state_q    <= ExIdle;
      b_valid_q  <= 1'b0;
      b_fresh_q  <= 1'b0;
      far_mode_q <= 1'b0;
      fv_q       <= 1'b0;
    end else begin
      rs_q       <= rs_d;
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
      fok_q    <= far_ok_i;
    end
    // Resolve stage
    lit_pos_q   <= lit_pos_d;
    out_q       <= out_d;
    pos_q       <= pos_d;
    fs_q        <= fs_d;
    fend_q      <= fend_d;
    flen_q      <= flen_d;
    fleft_q     <= fleft_d;
    foff_q      <= foff_d;
    // The acknowledge compare from registers: acked_i only grows during a job
    fack_q      <= (acked_i >= fend_q);
    // Execute stage
    final_q     <= final_d;
    addr_q      <= addr_d;
    seg_rem_q   <= seg_rem_d;
    seg_q       <= seg_d;
    lit_rem_q   <= lit_rem_d;
    mat_rem_q   <= mat_rem_d;
    dist_q      <= dist_d;
    far_q       <= far_d;
    fail_code_q <= fail_code_d;
    ftake_q     <= ftake_d;
    fdat_q      <= fdat_d;
    fcnt_q      <= fcnt_d;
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
