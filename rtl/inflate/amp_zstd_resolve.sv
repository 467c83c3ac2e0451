// amp_zstd_resolve: resolve stage of the Zstandard sequence executor ("Zstandard Compression
//   Format", sections "Sequence Execution", "Repeat offsets"); doc/units/zstd_decoder.rst,
//   "Compressed blocks" and "History past 32 KiB". Instanced by amp_zstd_exec.
// Function: takes the tokens of amp_zstd_seq through a four-entry FIFO. A sequence is checked
//   (literals past the section, the offset after the repeat-offset rules: 0, past the frame's
//   bytes or the window, the block maximum, past 32 KiB without far reads, the room), its
//   offset resolved and the repeat offsets updated; the end token gets the block's last
//   literals. Each becomes a resolved token in a 16-entry FIFO to the execute stage (the first
//   failure a failure token, after which the stage holds). A far match (offset past 32 KiB)
//   then requests its source from the destination in pieces of up to 256 bytes, each once
//   acked_i covers it.
// Latency: one cycle of checks a token, one token a cycle. A far piece: 4 cycles from the token
//   to its request (source, end, acknowledge compare, request).
// Handshakes: start_i (one cycle, idle stage) with the block's limits; frame_start_i resets the
//   repeat offsets. tok_valid_i/tok_ready_o, rs_valid_o/rs_ready_i, far_valid_o/far_ready_i
//   valid/ready; far_mode_o is high from a block's first far match to end_i (the execute
//   stage's done or fail, one cycle), which idles the stage and withdraws a far request not
//   yet taken. out_bytes_o: the block's output bytes, final once the end token is resolved.
module amp_zstd_resolve
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Frame start (repeat offsets 1, 4, 8), block start and its limits
    input  logic                    frame_start_i,
    input  logic                    start_i,
    input  logic     [BlkByteW-1:0] lit_total_i,
    input  logic     [BlkByteW-1:0] block_max_i,
    input  logic     [        23:0] window_i,
    input  logic     [        31:0] frame_bytes_i,
    input  logic     [        31:0] room_i,
    // Far history: allowed for the job, bytes pushed before the block, bytes acknowledged
    input  logic                    far_ok_i,
    input  logic     [        31:0] produced_i,
    input  logic     [        31:0] acked_i,
    // Tokens from amp_zstd_seq
    input  logic                    tok_valid_i,
    output logic                    tok_ready_o,
    input  seq_tok_t                tok_i,
    // Far reads: destination offset and length
    output logic                    far_mode_o,
    output logic                    far_valid_o,
    input  logic                    far_ready_i,
    output logic     [        31:0] far_off_o,
    output logic     [        31:0] far_len_o,
    // Resolved tokens to the execute stage
    output logic                    rs_valid_o,
    input  logic                    rs_ready_i,
    output rs_ent_t                 rs_ent_o,
    // The block's end (the execute stage's done or fail); the block's output bytes
    input  logic                    end_i,
    output logic     [BlkByteW-1:0] out_bytes_o
);

  localparam logic [31:0] HistBytes = 32'd32768;

  // A far read: at most 256 bytes, so at most 3 AXI bursts (doc/units/inflate_lane.rst)
  localparam logic [16:0] FarPiece = 17'd256;
  // Resolved tokens ahead of the execute stage: enough to keep the requester's far reads in
  // flight when far matches are a few tokens apart
  localparam int unsigned RsDepth = 16;

  // States: checks and offsets one token at a time, then a far match's reads
  typedef enum logic [2:0] {
    RsIdle,
    RsTok,
    RsFarSrc,
    RsFarEnd,
    RsFarWait,
    RsFarReq,
    RsHold
  } rs_state_e;

  rs_state_e                         rs_q;
  rs_state_e                         rs_d;
  // Token FIFO
  logic                              fifo_valid;
  logic                              fifo_pop;
  seq_tok_t                          tok;
  logic      [                  2:0] fifo_level;
  // Resolved FIFO
  logic                              rs_push;
  rs_ent_t                           rs_new;
  logic                              rs_room;
  logic      [$clog2(RsDepth+1)-1:0] rs_level;
  // Block limits
  logic      [         BlkByteW-1:0] total_q;
  logic      [         BlkByteW-1:0] bmax_q;
  logic      [                 23:0] window_q;
  logic      [                 31:0] fbytes_q;
  logic      [                 31:0] room_q;
  logic                              fok_q;
  // Literals and output so far, the job position after them, repeat offsets
  logic      [         BlkByteW-1:0] lit_pos_q;
  logic      [         BlkByteW-1:0] lit_pos_d;
  logic      [         BlkByteW-1:0] out_q;
  logic      [         BlkByteW-1:0] out_d;
  logic      [                 31:0] pos_q;
  logic      [                 31:0] pos_d;
  logic      [                 31:0] rep_q      [3];
  logic      [                 31:0] rep_d      [3];
  logic                              rep_en;
  // Far reads: next piece's source, its end and length, bytes left, offset
  logic      [                 31:0] fs_q;
  logic      [                 31:0] fs_d;
  logic      [                 31:0] fend_q;
  logic      [                 31:0] fend_d;
  logic      [                  8:0] flen_q;
  logic      [                  8:0] flen_d;
  logic      [                 16:0] fleft_q;
  logic      [                 16:0] fleft_d;
  logic      [                 23:0] foff_q;
  logic      [                 23:0] foff_d;
  logic                              fack_q;
  logic                              far_mode_q;
  logic                              far_mode_d;
  // Checks of the token at the FIFO's head
  logic      [                 31:0] offset;
  logic                              bad_lit;
  logic                              bad_off;
  logic                              bad_max;
  logic                              bad_far;
  logic                              bad_room;
  logic      [                 31:0] room_left;
  logic      [         BlkByteW-1:0] rest;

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
      .wr_data_i (rs_new),
      .rd_valid_o(rs_valid_o),
      .rd_ready_i(rs_ready_i),
      .rd_data_o (rs_ent_o),
      .level_o   (rs_level)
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
    rs_new      = '0;
    rs_new.kind = RsSeq;
    rs_new.code = amp_pkg::ErrZstdSeqStream;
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
          rs_new.kind = RsFail;
          unique case (tok.kind)
            TokSeq: begin
              if (bad_lit) begin
                rs_new.code = amp_pkg::ErrZstdLitOverrun;
              end else if (bad_off) begin
                rs_new.code = amp_pkg::ErrZstdOffset;
              end else if (bad_max) begin
                rs_new.code = amp_pkg::ErrZstdBlockOutput;
              end else if (bad_far) begin
                rs_new.code = amp_pkg::ErrZstdHistory;
              end else if (bad_room) begin
                rs_new.code = amp_pkg::ErrOutOverflow;
              end else begin
                rs_new.kind      = RsSeq;
                rs_new.is_far    = (offset > HistBytes);
                rs_new.offset    = 24'(offset);
                rs_new.lit_len   = tok.lit_len;
                rs_new.match_len = tok.match_len;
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
                rs_new.code = amp_pkg::ErrZstdBlockOutput;
              end else if (32'(rest) > room_left) begin
                rs_new.code = amp_pkg::ErrOutOverflow;
              end else begin
                rs_new.kind    = RsEnd;
                rs_new.lit_len = 17'(rest);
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
      // or until the block's end (end_i, below), which withdraws it: after a failure (a far
      // read's error) the requester takes no further far read of the job, and the next job
      // must not get this one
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
    // The stage ends with the block (the execute stage's end); far mode and a far request
    // not yet taken with it (a request taken in this cycle was taken whole)
    if (end_i) begin
      rs_d       = RsIdle;
      far_mode_d = 1'b0;
    end
  end

  assign far_mode_o  = far_mode_q;
  assign far_off_o   = fs_q;
  assign far_len_o   = 32'(flen_q);

  assign out_bytes_o = out_q;

  // Not used: the FIFOs' levels (their ready is the room)
  logic unused_resolve;
  assign unused_resolve = ^{fifo_level, rs_level};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rs_q       <= RsIdle;
      far_mode_q <= 1'b0;
    end else begin
      rs_q       <= rs_d;
      far_mode_q <= far_mode_d;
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
      total_q  <= lit_total_i;
      bmax_q   <= block_max_i;
      window_q <= window_i;
      fbytes_q <= frame_bytes_i;
      room_q   <= room_i;
      fok_q    <= far_ok_i;
    end
    lit_pos_q <= lit_pos_d;
    out_q     <= out_d;
    pos_q     <= pos_d;
    fs_q      <= fs_d;
    fend_q    <= fend_d;
    flen_q    <= flen_d;
    fleft_q   <= fleft_d;
    foff_q    <= foff_d;
    // The acknowledge compare from registers: acked_i only grows during a job
    fack_q    <= (acked_i >= fend_q);
  end

endmodule
