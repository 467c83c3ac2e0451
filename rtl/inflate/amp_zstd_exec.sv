// amp_zstd_exec: execution of a Zstandard block's sequences on the copy engine ("Zstandard
//   Compression Format", sections "Sequence Execution", "Repeat offsets");
//   doc/units/zstd_decoder.rst, "Compressed blocks".
// Function: takes the tokens of amp_zstd_seq through a four-entry FIFO. A sequence is checked
//   (literals past the section, the offset after the repeat-offset rules: 0, past the frame's
//   bytes or the window, the block maximum, the lane's history, the room) and executed: its
//   literals as LIT commands from the block RAM (raw), the literal RAM (Huffman, one or four
//   streams) or the RLE byte, then its match as COPY commands of up to 256 bytes. The end
//   token writes the block's last literals (checked against the block maximum and the room).
//   Keeps the frame's three repeat offsets.
// Latency: one cycle of checks a token, then one command a cycle (a literal chunk stays inside
//   one 16-byte RAM word); a command leaves one cycle after its RAM read.
// Handshakes: start_i (one cycle, idle unit) with the block's literal source, sizes and
//   limits; frame_start_i resets the repeat offsets. Commands are pushed only while
//   cmd_room_i (cmd_valid_o has no ready). done_o (with out_bytes_o) or fail_o is one cycle.
module amp_zstd_exec
  import amp_inf_pkg::*;
  import amp_zstd_blk_pkg::*;
(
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
    // Result
    output logic                                done_o,
    output logic              [   BlkByteW-1:0] out_bytes_o,
    output logic                                fail_o,
    output amp_pkg::amp_err_e                   fail_code_o,
    output logic                                fail_at_stream_o
);

  localparam logic [31:0] HistBytes = 32'd32768;
  localparam logic [16:0] CopyPiece = 17'd256;

  typedef enum logic [2:0] {
    ExIdle,
    ExTok,
    ExLit,
    ExMatch,
    ExDone,
    ExFail
  } ex_state_e;

  ex_state_e                        state_q;
  ex_state_e                        state_d;
  // Token FIFO
  logic                             fifo_valid;
  logic                             fifo_pop;
  seq_tok_t                         tok;
  // Block state
  lit_src_e                         src_q;
  logic                             four_q;
  logic              [BlkByteW-1:0] total_q;
  logic              [BlkByteW-1:0] each_q;
  logic              [         7:0] rle_q;
  logic              [BlkByteW-1:0] bmax_q;
  logic              [        23:0] window_q;
  logic              [        31:0] fbytes_q;
  logic              [        31:0] room_q;
  logic              [BlkByteW-1:0] lit_pos_q;
  logic              [BlkByteW-1:0] lit_pos_d;
  logic              [BlkByteW-1:0] out_q;
  logic              [BlkByteW-1:0] out_d;
  logic                             final_q;
  logic                             final_d;
  // The literal cursor: byte address in its RAM, bytes left in its stream, stream index
  logic              [BlkByteW-1:0] addr_q;
  logic              [BlkByteW-1:0] addr_d;
  logic              [BlkByteW-1:0] seg_rem_q;
  logic              [BlkByteW-1:0] seg_rem_d;
  logic              [         1:0] seg_q;
  logic              [         1:0] seg_d;
  // The current sequence's work
  logic              [        16:0] lit_rem_q;
  logic              [        16:0] lit_rem_d;
  logic              [        16:0] mat_rem_q;
  logic              [        16:0] mat_rem_d;
  logic              [        15:0] dist_q;
  logic              [        15:0] dist_d;
  // Repeat offsets
  logic              [        31:0] rep_q       [3];
  logic              [        31:0] rep_d       [3];
  logic                             rep_en;
  // Checks of the token at the FIFO's head
  logic              [        31:0] offset;
  logic                             bad_lit;
  logic                             bad_off;
  logic                             bad_max;
  logic                             bad_far;
  logic                             bad_room;
  logic              [        31:0] room_left;
  logic              [BlkByteW-1:0] rest;
  // Literal chunk of this cycle
  logic              [         4:0] n;
  // Output stage
  logic                             b_valid_q;
  logic                             b_valid_d;
  logic                             b_copy_q;
  logic                             b_copy_d;
  lit_src_e                         b_src_q;
  logic              [         3:0] b_off_q;
  logic              [         4:0] b_n_q;
  logic              [         4:0] b_n_d;
  logic              [        16:0] b_len_q;
  logic              [        16:0] b_len_d;
  logic              [        15:0] b_dist_q;
  logic              [BlkDataW-1:0] b_word;
  logic              [BlkDataW-1:0] b_hold_q;
  logic                             b_fresh_q;
  logic                             b_free;
  amp_pkg::amp_err_e                fail_code_q;
  logic              [         2:0] fifo_level;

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
    bad_far = (offset > HistBytes);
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
      ExIdle:  ;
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
        end else if (b_free) begin
          b_valid_d = 1'b1;
          b_copy_d  = 1'b1;
          mat_rem_d = mat_rem_q - b_len_d;
          if (mat_rem_q == b_len_d) state_d = final_q ? ExDone : ExTok;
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
                             (fail_code_q != amp_pkg::ErrOutOverflow);
          state_d = ExIdle;
        end
      end
      default: state_d = ExIdle;
    endcase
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

  // The failing check is registered in ExTok; the failure leaves once the output stage is empty
  always_ff @(posedge clk_i) begin
    if (state_q == ExTok) fail_code_q <= fail_code_o;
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
    if (b_copy_q) begin
      cmd_data_o        = '0;
      cmd_data_o[8:0]   = 9'(b_len_q);
      cmd_data_o[31:16] = b_dist_q;
    end
  end

  assign out_bytes_o = out_q;

  // Not used: the FIFO's level (tok_ready_o is its room), the piece length's upper bits
  logic unused_exec;
  assign unused_exec = ^{fifo_level, b_len_q[16:9]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= ExIdle;
      b_valid_q <= 1'b0;
      b_fresh_q <= 1'b0;
    end else begin
      state_q <= state_d;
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
    if (b_valid_q && b_fresh_q) b_hold_q <= b_word;
    if (b_valid_d) begin
      b_copy_q <= b_copy_d;
      b_src_q  <= src_q;
      b_off_q  <= addr_q[3:0];
      b_n_q    <= b_n_d;
      b_len_q  <= b_len_d;
      b_dist_q <= dist_q;
    end
  end

endmodule
