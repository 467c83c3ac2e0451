// amp_zstd_exec: execution of a Zstandard block's sequences on the copy engine ("Zstandard
//   Compression Format", section "Sequence Execution"); doc/units/zstd_decoder.rst,
//   "Compressed blocks" and "History past 32 KiB".
// Function: the resolve stage (amp_zstd_resolve: the checks, the repeat offsets, far reads of
//   history past 32 KiB from the destination) runs up to 16 tokens ahead of the execute stage
//   here, which takes the resolved tokens in order: a sequence's literals as LIT commands from
//   the block RAM (raw), the literal RAM (Huffman) or the RLE byte, then its match as COPY
//   commands of up to 256 bytes, or, past the lane's 32 KiB history, the far reads' data as
//   LIT commands. The end token writes the last literals; a failure token ends the block once
//   the commands before it are pushed.
// Latency: one cycle of checks a token (resolve stage), then one command a cycle (a literal
//   chunk stays inside one 16-byte RAM word); a command leaves one cycle after its RAM read. A
//   far piece: 4 cycles from the token to its request, then the read; its data 16 bytes a cycle.
// Handshakes: start_i (one cycle, idle unit) with the block's literal source, sizes and
//   limits; frame_start_i resets the repeat offsets. Commands are pushed only while
//   cmd_room_i (cmd_valid_o has no ready). far_valid_o/far_ready_i and far_dvalid_i/
//   far_dready_o AXI-style, except that the block's end (done_o or fail_o) withdraws a far
//   request not yet taken; far_mode_o is high from a block's first far piece to its end.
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

  localparam logic [16:0] CopyPiece = 17'd256;

  if (FarDataW != 128 && FarDataW != 256) begin : gen_check_far_w
    $fatal(1, "amp_zstd_exec: FarDataW must be 128 or 256");
  end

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

  ex_state_e                         state_q;
  ex_state_e                         state_d;
  // Resolved tokens from the resolve stage
  logic                              rs_valid;
  logic                              rs_ready;
  rs_ent_t                           rs_ent;
  // Literal source of the block
  lit_src_e                          src_q;
  logic                              four_q;
  logic              [ BlkByteW-1:0] total_q;
  logic              [ BlkByteW-1:0] each_q;
  logic              [          7:0] rle_q;
  // Execute stage: the literal cursor (byte address in its RAM, bytes left in its stream,
  // stream index), the current token's work
  logic                              final_q;
  logic                              final_d;
  logic              [ BlkByteW-1:0] addr_q;
  logic              [ BlkByteW-1:0] addr_d;
  logic              [ BlkByteW-1:0] seg_rem_q;
  logic              [ BlkByteW-1:0] seg_rem_d;
  logic              [          1:0] seg_q;
  logic              [          1:0] seg_d;
  logic              [         16:0] lit_rem_q;
  logic              [         16:0] lit_rem_d;
  logic              [         16:0] mat_rem_q;
  logic              [         16:0] mat_rem_d;
  logic              [         15:0] dist_q;
  logic              [         15:0] dist_d;
  logic                              far_q;
  logic                              far_d;
  amp_pkg::amp_err_e                 fail_code_q;
  amp_pkg::amp_err_e                 fail_code_d;
  // Execute stage, far data: bytes still to take from the stream, the beat register
  logic              [         16:0] ftake_q;
  logic              [         16:0] ftake_d;
  logic                              fv_q;
  logic                              fv_d;
  logic              [ FarDataW-1:0] fdat_q;
  logic              [ FarDataW-1:0] fdat_d;
  logic              [FarBytesW-1:0] fcnt_q;
  logic              [FarBytesW-1:0] fcnt_d;
  logic              [          4:0] fn;
  logic                              far_take;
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

  // Resolve stage: the token FIFO, the checks, the repeat offsets, the far requests and the
  // resolved FIFO; the block's end (done or fail, below) idles it
  amp_zstd_resolve u_resolve (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_start_i(frame_start_i),
      .start_i      (start_i),
      .lit_total_i  (lit_total_i),
      .block_max_i  (block_max_i),
      .window_i     (window_i),
      .frame_bytes_i(frame_bytes_i),
      .room_i       (room_i),
      .far_ok_i     (far_ok_i),
      .produced_i   (produced_i),
      .acked_i      (acked_i),
      .tok_valid_i  (tok_valid_i),
      .tok_ready_o  (tok_ready_o),
      .tok_i        (tok_i),
      .far_mode_o   (far_mode_o),
      .far_valid_o  (far_valid_o),
      .far_ready_i  (far_ready_i),
      .far_off_o    (far_off_o),
      .far_len_o    (far_len_o),
      .rs_valid_o   (rs_valid),
      .rs_ready_i   (rs_ready),
      .rs_ent_o     (rs_ent),
      .end_i        (done_o || fail_o),
      .out_bytes_o  (out_bytes_o)
  );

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
    rs_ready         = 1'b0;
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
        if (rs_valid) begin
          rs_ready  = 1'b1;
          lit_rem_d = rs_ent.lit_len;
          mat_rem_d = rs_ent.match_len;
          dist_d    = 16'(rs_ent.offset);
          far_d     = rs_ent.is_far;
          unique case (rs_ent.kind)
            RsSeq: state_d = (rs_ent.lit_len == '0) ? ExMatch : ExLit;
            RsEnd: begin
              mat_rem_d = '0;
              final_d   = 1'b1;
              state_d   = (rs_ent.lit_len == '0) ? ExDone : ExLit;
            end
            default: begin
              fail_code_d = rs_ent.code;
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

  // Not used: the piece length's upper bits, the far beats' last flag (the executor counts the
  // bytes of each match)
  logic unused_exec;
  assign unused_exec = ^{b_len_q[16:9], far_last_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= ExIdle;
      b_valid_q <= 1'b0;
      b_fresh_q <= 1'b0;
      fv_q      <= 1'b0;
    end else begin
      state_q <= state_d;
      fv_q    <= fv_d;
      if (b_free) begin
        b_valid_q <= b_valid_d;
        b_fresh_q <= b_valid_d;
      end else begin
        b_fresh_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      src_q   <= lit_src_i;
      four_q  <= lit_four_i;
      total_q <= lit_total_i;
      each_q  <= lit_each_i;
      rle_q   <= rle_byte_i;
    end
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
