// amp_inf_ctx: context record unit of an inflate lane (stateful decompress jobs).
// Function: keeps the last 2 KiB of the lane's source stream in a capture buffer (every beat
//   the bit buffer takes, at its stream beat index); copies the beats of each dynamic header
//   into a 1 KiB replay buffer when the header ends; holds the record header read on restore
//   (eight 64-bit words) and checks it; on save, writes the history (RAW copies read back
//   from the copy engine), the replay and tail beats and the header fields as four writes of
//   the copy engine's requester (doc/descriptors.rst, "Context record";
//   doc/units/inflate_lane.rst, "Stateful jobs").
// Latency: header copy one beat a cycle after dyn_end_i; save: one command a cycle for the
//   history, (DataW/128 + 2) cycles a beat for the replay and tail, each write then waits
//   for its done.
// Handshakes: commands are pushed only while cmd_room_i (a registered FIFO level compare)
//   is high; save_start_i only while save_busy_o is low; save_done_o is a one-cycle pulse.
module amp_inf_ctx
  import amp_inf_pkg::*;
#(
    parameter int unsigned DataW = 256
) (
    // Clock and synchronous active-low reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Job: clears the capture count; the record's owner and place
    input  logic                                job_start_i,
    input  logic              [            7:0] format_i,
    input  logic              [            7:0] queue_i,
    input  logic              [           47:0] ctx_addr_i,
    // Source stream beats taken by the bit buffer
    input  logic                                beat_valid_i,
    input  logic              [      DataW-1:0] beat_data_i,
    // Dynamic header: first bit (with begin) and the bit after its end (with end)
    input  logic                                dyn_begin_i,
    input  logic              [           31:0] dyn_begin_abs_i,
    input  logic                                dyn_end_i,
    input  logic              [           31:0] dyn_end_abs_i,
    // Record header read on restore, one 64-bit word a cycle in record order
    input  logic                                fld_we_i,
    input  logic              [           63:0] fld_word_i,
    output logic                                rec_ok_o,
    output logic              [            2:0] rec_resume_o,
    output logic                                rec_bfinal_o,
    output logic              [           15:0] rec_tail_bytes_o,
    output logic              [            7:0] rec_tail_lead_o,
    output logic              [           15:0] rec_srem_o,
    output logic              [            7:0] rec_replay_lead_o,
    output logic              [           16:0] rec_hist_o,
    output logic              [           31:0] rec_total_o,
    output logic              [           31:0] rec_cksum_o,
    // Save: open (full record) or closed (header only), and the stream's state
    input  logic                                save_start_i,
    input  logic                                save_open_i,
    input  logic              [            2:0] sv_resume_i,
    input  logic                                sv_bfinal_i,
    input  logic              [           15:0] sv_srem_i,
    input  logic              [           31:0] sv_rp_i,
    input  logic              [           31:0] sv_end_bytes_i,
    input  logic              [           16:0] sv_hist_i,
    input  logic              [           31:0] sv_total_i,
    input  logic              [           31:0] sv_cksum_i,
    output logic                                tail_fits_o,
    output logic                                save_busy_o,
    output logic                                save_done_o,
    output amp_pkg::amp_err_e                   save_err_o,
    // Commands to the copy engine (through the decode unit's command push)
    output logic                                cmd_valid_o,
    output amp_copy_op_e                        cmd_op_o,
    output logic              [   CopyCntW-1:0] cmd_bytes_o,
    output logic              [CopyBytes*8-1:0] cmd_data_o,
    output logic                                end_o,
    input  logic                                cmd_room_i,
    // Further writes of the copy engine and their done
    output logic                                wopen_o,
    output logic              [           47:0] wopen_addr_o,
    output logic              [           31:0] wopen_cap_o,
    input  logic                                copy_done_i,
    input  amp_pkg::amp_err_e                   copy_done_err_i
);

  localparam int unsigned BeatShift = $clog2(DataW);
  localparam int unsigned CapWords = 16384 / DataW;
  localparam int unsigned CapIdxW = $clog2(CapWords);
  localparam int unsigned RepWords = 8192 / DataW;
  localparam int unsigned RepIdxW = $clog2(RepWords);
  localparam int unsigned Pieces = DataW / (CopyBytes * 8);
  localparam int unsigned PieceW = (Pieces > 1) ? $clog2(Pieces) : 1;
  // Record layout (doc/descriptors.rst)
  localparam logic [31:0] CtxMagic = 32'h494E_4643;
  localparam logic [47:0] OffHistEnd = 48'(CtxHistEnd);
  localparam logic [47:0] OffReplay = 48'(CtxHistEnd);
  localparam logic [47:0] RecordBytes = 48'(CtxRecordBytes);
  localparam logic [31:0] MaxFieldBytes = 32'd1024;
  localparam logic [2:0] ResumeMax = ResumeTrailer;

  if (DataW != 128 && DataW != 256) begin : gen_check_width
    $fatal(1, "amp_inf_ctx: DataW must be 128 or 256");
  end

  typedef enum logic [3:0] {
    SvIdle,
    SvCopyWait,
    SvHistOpen,
    SvHistCmd,
    SvRepOpen,
    SvTailOpen,
    SvBeatRead,
    SvBeatLoad,
    SvBeatCmd,
    SvHdrOpen,
    SvHdrCmd,
    SvEnd,
    SvWait,
    SvDone
  } sv_state_e;

  // ---------------------------------------------------------------------------------------
  // Capture buffer: every beat at its stream beat index
  // ---------------------------------------------------------------------------------------
  logic [CapIdxW-1:0] cap_wr_idx_q;
  logic               cap_rd_en;
  logic [CapIdxW-1:0] cap_rd_idx;
  logic [  DataW-1:0] cap_rd_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || job_start_i) begin
      cap_wr_idx_q <= '0;
    end else if (beat_valid_i) begin
      cap_wr_idx_q <= cap_wr_idx_q + CapIdxW'(1);
    end
  end

  amp_ram_2p #(
      .Words(CapWords),
      .DataW(DataW)
  ) u_capture (
      .clk_i    (clk_i),
      .rd_en_i  (cap_rd_en),
      .rd_addr_i(cap_rd_idx),
      .rd_data_o(cap_rd_data),
      .wr_en_i  (beat_valid_i),
      .wr_addr_i(cap_wr_idx_q),
      .wr_data_i(beat_data_i)
  );

  // ---------------------------------------------------------------------------------------
  // Replay buffer: the beats of the last dynamic header, copied one a cycle when it ends.
  // The capture buffer overwrites a beat CapWords beats after it, far more than a header's
  // beats, so every beat of the copy is still there.
  // ---------------------------------------------------------------------------------------
  logic [       31:0] hs_abs_q;
  logic               cp_busy_q;
  logic [CapIdxW-1:0] cp_idx_q;
  logic [RepIdxW-1:0] cp_wr_q;
  logic [  RepIdxW:0] cp_left_q;
  logic               cp_wr_en_q;
  logic [RepIdxW-1:0] cp_wr_idx_q;
  logic [  RepIdxW:0] rep_words_q;
  logic [        7:0] rep_lead_q;
  logic [       31:0] he_beat;
  logic [       31:0] hs_beat;
  logic [       31:0] hdr_words;
  logic               rep_rd_en;
  logic [RepIdxW-1:0] rep_rd_idx;
  logic [  DataW-1:0] rep_rd_data;

  always_ff @(posedge clk_i) begin
    if (dyn_begin_i) hs_abs_q <= dyn_begin_abs_i;
  end

  always_comb begin
    hs_beat   = hs_abs_q >> BeatShift;
    he_beat   = (dyn_end_abs_i - 32'd1) >> BeatShift;
    hdr_words = he_beat - hs_beat + 32'd1;
    if (hdr_words > 32'(RepWords)) hdr_words = 32'(RepWords);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || job_start_i) begin
      cp_busy_q  <= 1'b0;
      cp_wr_en_q <= 1'b0;
    end else begin
      cp_wr_en_q <= cp_busy_q;
      if (dyn_end_i) begin
        cp_busy_q <= 1'b1;
      end else if (cp_busy_q && cp_left_q == (RepIdxW + 1)'(1)) begin
        cp_busy_q <= 1'b0;
      end
    end
  end

  // Copy counters: control state (they end the copy), reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cp_idx_q    <= '0;
      cp_wr_q     <= '0;
      cp_left_q   <= '0;
      rep_words_q <= '0;
      rep_lead_q  <= '0;
    end else if (dyn_end_i) begin
      cp_idx_q    <= hs_beat[CapIdxW-1:0];
      cp_wr_q     <= '0;
      cp_left_q   <= (RepIdxW + 1)'(hdr_words);
      rep_words_q <= (RepIdxW + 1)'(hdr_words);
      rep_lead_q  <= 8'(hs_abs_q[BeatShift-1:0]);
    end else if (cp_busy_q) begin
      cp_idx_q  <= cp_idx_q + CapIdxW'(1);
      cp_wr_q   <= cp_wr_q + RepIdxW'(1);
      cp_left_q <= cp_left_q - (RepIdxW + 1)'(1);
    end
  end

  // The write follows the read by one cycle (the capture buffer's read latency)
  always_ff @(posedge clk_i) begin
    if (cp_busy_q) cp_wr_idx_q <= cp_wr_q;
  end

  amp_ram_2p #(
      .Words(RepWords),
      .DataW(DataW)
  ) u_replay (
      .clk_i    (clk_i),
      .rd_en_i  (rep_rd_en),
      .rd_addr_i(rep_rd_idx),
      .rd_data_o(rep_rd_data),
      .wr_en_i  (cp_wr_en_q),
      .wr_addr_i(cp_wr_idx_q),
      .wr_data_i(cap_rd_data)
  );

  // ---------------------------------------------------------------------------------------
  // Record header of a restore: eight words shifted in, fields and checks
  // ---------------------------------------------------------------------------------------
  logic [511:0] fld_q;
  logic [ 31:0] fld_xor;

  always_ff @(posedge clk_i) begin
    if (fld_we_i) fld_q <= {fld_word_i, fld_q[511:64]};
  end

  always_comb begin
    fld_xor = '0;
    for (int unsigned w = 0; w < 15; w++) fld_xor = fld_xor ^ fld_q[w*32+:32];
  end

  always_comb begin
    rec_resume_o = fld_q[58:56];
    rec_bfinal_o = fld_q[64];
    rec_tail_bytes_o = fld_q[95:80];
    rec_tail_lead_o = fld_q[103:96];
    rec_srem_o = fld_q[127:112];
    rec_replay_lead_o = fld_q[151:144];
    rec_hist_o = fld_q[176:160];
    rec_total_o = fld_q[223:192];
    rec_cksum_o = fld_q[255:224];
    rec_ok_o          = (fld_q[31:0] == CtxMagic) && (fld_q[39:32] == 8'd1) &&
                        (fld_q[47:40] == format_i) && (fld_q[55:48] == queue_i) &&
                        (fld_q[511:480] == ~fld_xor) && (fld_q[63:56] <= 8'(ResumeMax)) &&
                        (32'(fld_q[95:80]) <= MaxFieldBytes) &&
                        (fld_q[111:96] <= 16'd255) &&
                        (19'(fld_q[111:96]) <= {fld_q[95:80], 3'b000}) &&
                        ((fld_q[63:56] != 8'(ResumeDynamic)) ||
                         ((32'(fld_q[143:128]) <= MaxFieldBytes) &&
                          (fld_q[159:144] <= 16'd255) && (fld_q[143:128] != '0))) &&
                        (fld_q[191:160] <= 32'd32768);
  end

  // ---------------------------------------------------------------------------------------
  // Save
  // ---------------------------------------------------------------------------------------
  sv_state_e                        sv_q;
  sv_state_e                        sv_d;
  sv_state_e                        sv_after_q;
  sv_state_e                        sv_after_d;
  logic                             open_q;
  logic              [         2:0] resume_q;
  logic                             bfinal_q;
  logic              [        15:0] srem_q;
  logic              [        31:0] total_q;
  logic              [        31:0] cksum_q;
  logic              [        16:0] hist_q;
  logic              [        16:0] dist_q;
  logic              [        31:0] tail_bytes;
  logic              [        31:0] rp_beat;
  logic              [        15:0] tail_bytes_q;
  logic              [         7:0] tail_lead_q;
  logic              [ CapIdxW-1:0] tail_idx_q;
  // Beat writes (replay, then tail): source, next word, bytes left, beat register, piece
  logic                             bsrc_tail_q;
  logic              [ CapIdxW-1:0] bidx_q;
  logic              [        15:0] bleft_q;
  logic              [   DataW-1:0] beat_q;
  logic              [  PieceW-1:0] piece_q;
  logic              [         1:0] hpiece_q;
  logic              [       511:0] hdr_vec;
  amp_pkg::amp_err_e                err_q;
  logic              [CopyCntW-1:0] piece_n;
  logic              [        15:0] rep_bytes;
  logic              [         4:0] first_n;

  assign rep_bytes = 16'(32'(rep_words_q) << (BeatShift - 3));

  always_comb begin
    rp_beat     = sv_rp_i >> BeatShift;
    tail_bytes  = sv_end_bytes_i - (rp_beat << (BeatShift - 3));
    tail_fits_o = (tail_bytes <= MaxFieldBytes);
  end

  // A write error on the history, replay or tail closes the record: the header, written last
  // and only after the done of every earlier write, then carries open = 0, so the next job of
  // the stream gets CTX_INVALID rather than decoding from a partly written record.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (save_start_i) begin
      open_q <= save_open_i;
    end else if (copy_done_i && (sv_q == SvWait) && (copy_done_err_i != amp_pkg::ErrNone)) begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (save_start_i) begin
      resume_q     <= sv_resume_i;
      bfinal_q     <= sv_bfinal_i;
      srem_q       <= sv_srem_i;
      total_q      <= sv_total_i;
      cksum_q      <= sv_cksum_i;
      hist_q       <= save_open_i ? sv_hist_i : '0;
      tail_bytes_q <= 16'(tail_bytes);
      tail_lead_q  <= 8'(sv_rp_i[BeatShift-1:0]);
      tail_idx_q   <= rp_beat[CapIdxW-1:0];
    end
  end

  // Header fields (doc/descriptors.rst); a closed record keeps only the owner
  always_comb begin
    logic [31:0] x;
    hdr_vec        = '0;
    hdr_vec[31:0]  = CtxMagic;
    hdr_vec[39:32] = {7'd0, open_q};
    hdr_vec[47:40] = format_i;
    hdr_vec[55:48] = queue_i;
    if (open_q) begin
      hdr_vec[63:56]   = {5'd0, resume_q};
      hdr_vec[71:64]   = {7'd0, bfinal_q};
      hdr_vec[95:80]   = tail_bytes_q;
      hdr_vec[111:96]  = {8'd0, tail_lead_q};
      hdr_vec[127:112] = srem_q;
      hdr_vec[143:128] = (resume_q == ResumeDynamic) ? rep_bytes : 16'd0;
      hdr_vec[159:144] = (resume_q == ResumeDynamic) ? {8'd0, rep_lead_q} : 16'd0;
      hdr_vec[191:160] = 32'(hist_q);
      hdr_vec[223:192] = total_q;
      hdr_vec[255:224] = cksum_q;
    end
    x = '0;
    for (int unsigned w = 0; w < 15; w++) x = x ^ hdr_vec[w*32+:32];
    hdr_vec[511:480] = ~x;
  end

  // First history command: the part of the history that is not a multiple of 16 bytes
  always_comb begin
    first_n = (hist_q[3:0] != 4'd0) ? {1'b0, hist_q[3:0]} : 5'd16;
    piece_n = (bleft_q > 16'(CopyBytes)) ? CopyCntW'(CopyBytes) : CopyCntW'(bleft_q);
  end

  // Next state and command outputs
  always_comb begin
    sv_d         = sv_q;
    sv_after_d   = sv_after_q;
    cmd_valid_o  = 1'b0;
    cmd_op_o     = CmdLit;
    cmd_bytes_o  = '0;
    cmd_data_o   = '0;
    end_o        = 1'b0;
    wopen_o      = 1'b0;
    wopen_addr_o = ctx_addr_i;
    wopen_cap_o  = '0;
    cap_rd_en    = cp_busy_q;
    cap_rd_idx   = cp_idx_q;
    rep_rd_en    = 1'b0;
    rep_rd_idx   = RepIdxW'(bidx_q);
    save_done_o  = 1'b0;
    unique case (sv_q)
      SvIdle: begin
        if (save_start_i) sv_d = save_open_i ? SvCopyWait : SvHdrOpen;
      end
      // A header copy still running is finished first
      SvCopyWait: begin
        if (!cp_busy_q) sv_d = (hist_q != '0) ? SvHistOpen : SvRepOpen;
      end
      SvHistOpen: begin
        wopen_o      = 1'b1;
        wopen_addr_o = ctx_addr_i + OffHistEnd - 48'(hist_q);
        wopen_cap_o  = 32'(hist_q);
        sv_d         = SvHistCmd;
      end
      // RAW copies from the oldest byte: distance from hist_valid down to 16
      SvHistCmd: begin
        if (cmd_room_i) begin
          cmd_valid_o       = 1'b1;
          cmd_op_o          = CmdCopy;
          cmd_data_o[8:0]   = (dist_q == hist_q) ? 9'(first_n) : 9'd16;
          cmd_data_o[31:16] = 16'(dist_q);
          if (dist_q <= 17'd16) begin
            sv_d       = SvEnd;
            sv_after_d = SvRepOpen;
          end
        end
      end
      // Replay beats (resume 4), then tail beats: RAW literals through the beat register
      SvRepOpen: begin
        sv_d = SvTailOpen;
        if (resume_q == ResumeDynamic) begin
          wopen_o      = 1'b1;
          wopen_addr_o = ctx_addr_i + OffReplay;
          wopen_cap_o  = 32'(rep_bytes);
          sv_d         = SvBeatRead;
        end
      end
      SvTailOpen: begin
        sv_d = SvHdrOpen;
        if (tail_bytes_q != '0) begin
          wopen_o      = 1'b1;
          wopen_addr_o = ctx_addr_i + RecordBytes - 48'(tail_bytes_q);
          wopen_cap_o  = 32'(tail_bytes_q);
          sv_d         = SvBeatRead;
        end
      end
      SvBeatRead: begin
        cap_rd_en  = bsrc_tail_q;
        cap_rd_idx = bidx_q;
        rep_rd_en  = !bsrc_tail_q;
        sv_d       = SvBeatLoad;
      end
      SvBeatLoad: begin
        sv_d = SvBeatCmd;
      end
      // RAW literals of 16 bytes from the beat register, the last one the rest
      SvBeatCmd: begin
        if (cmd_room_i) begin
          cmd_valid_o = 1'b1;
          cmd_bytes_o = piece_n;
          cmd_data_o  = beat_q[piece_q*CopyBytes*8+:CopyBytes*8];
          if (bleft_q <= 16'(CopyBytes)) begin
            sv_d       = SvEnd;
            sv_after_d = bsrc_tail_q ? SvHdrOpen : SvTailOpen;
          end else if (piece_q == PieceW'(Pieces - 1)) begin
            sv_d = SvBeatRead;
          end
        end
      end
      SvHdrOpen: begin
        wopen_o      = 1'b1;
        wopen_addr_o = ctx_addr_i;
        wopen_cap_o  = 32'd64;
        sv_d         = SvHdrCmd;
      end
      SvHdrCmd: begin
        if (cmd_room_i) begin
          cmd_valid_o = 1'b1;
          cmd_bytes_o = CopyCntW'(CopyBytes);
          cmd_data_o  = hdr_vec[hpiece_q*128+:128];
          if (hpiece_q == 2'd3) begin
            sv_d       = SvEnd;
            sv_after_d = SvDone;
          end
        end
      end
      // End marker of the write, then its done
      SvEnd: begin
        if (cmd_room_i) begin
          end_o = 1'b1;
          sv_d  = SvWait;
        end
      end
      SvWait: begin
        if (copy_done_i) sv_d = sv_after_q;
      end
      SvDone: begin
        save_done_o = 1'b1;
        sv_d        = SvIdle;
      end
      default: sv_d = SvIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sv_q <= SvIdle;
    end else begin
      sv_q <= sv_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sv_after_q <= SvIdle;
    end else begin
      sv_after_q <= sv_after_d;
    end
  end

  // Sequencer registers: history distance, header piece (control state, reset)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dist_q   <= '0;
      hpiece_q <= '0;
    end else if (save_start_i) begin
      dist_q   <= save_open_i ? sv_hist_i : '0;
      hpiece_q <= '0;
    end else begin
      if (sv_q == SvHistCmd && cmd_valid_o) begin
        dist_q <= dist_q - ((dist_q == hist_q) ? 17'(first_n) : 17'd16);
      end
      if (sv_q == SvHdrCmd && cmd_valid_o) hpiece_q <= hpiece_q + 2'd1;
    end
  end

  // Beat writes: source, next word, bytes left (set when the write opens; control state, reset)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bsrc_tail_q <= 1'b0;
      bidx_q      <= '0;
      bleft_q     <= '0;
    end else if (sv_q == SvRepOpen) begin
      bsrc_tail_q <= 1'b0;
      bidx_q      <= '0;
      bleft_q     <= rep_bytes;
    end else if (sv_q == SvTailOpen) begin
      bsrc_tail_q <= 1'b1;
      bidx_q      <= tail_idx_q;
      bleft_q     <= tail_bytes_q;
    end else if (sv_q == SvBeatCmd && cmd_valid_o) begin
      bleft_q <= bleft_q - 16'(piece_n);
      if (piece_q == PieceW'(Pieces - 1)) bidx_q <= bidx_q + CapIdxW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sv_q == SvBeatLoad) beat_q <= bsrc_tail_q ? cap_rd_data : rep_rd_data;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      piece_q <= '0;
    end else if (sv_q == SvBeatLoad) begin
      piece_q <= '0;
    end else if (sv_q == SvBeatCmd && cmd_valid_o) begin
      piece_q <= piece_q + PieceW'(1);
    end
  end

  // First write error of the save
  always_ff @(posedge clk_i) begin
    if (!rst_ni || save_start_i) begin
      err_q <= amp_pkg::ErrNone;
    end else if (copy_done_i && sv_q == SvWait && err_q == amp_pkg::ErrNone) begin
      err_q <= copy_done_err_i;
    end
  end

  assign save_busy_o = (sv_q != SvIdle);
  assign save_err_o  = err_q;

endmodule
