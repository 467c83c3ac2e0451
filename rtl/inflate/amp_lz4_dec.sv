// amp_lz4_dec: LZ4 block decoder of an inflate lane ("LZ4 Block Format Description", section
//   "Compressed block format"); doc/units/lz4_decoder.rst, doc/descriptors.rst "LZ4 blocks".
// Function: parses the block's sequences from the bit buffer's 16-byte view (token, the
//   literal length's extra bytes up to 16 a cycle through amp_lz4_len, the literals, the
//   offset, the match length's extra bytes), checks each run and match in stream order
//   (room, offset 0 or past the bytes written, past 32 KiB in a gather job, the source's end)
//   and pushes the literals as LIT commands of up to 16 bytes and each match up to 32 KiB back
//   as COPY commands of up to 256 bytes; a match further back is read from the destination by
//   amp_lz4_far in far mode. The block ends when the source ends right after a run.
// Latency: the token 1 cycle (a literal field below 15 checked in it), literals 16 bytes a
//   cycle, the offset 1 cycle (a match field below 15 checked in it), a length field of 15 two
//   cycles more and one per 16 extra bytes; a match one COPY command a cycle.
// Handshakes: start_i (one cycle, idle unit) begins the block; nothing moves while run_i is
//   low; clear_i (job start) returns the unit to idle. chunk_valid_o pushes one command (only
//   with cmd_room_i). Far ports as amp_lz4_far. done_o and fail_o are one-cycle pulses that
//   end the block.
module amp_lz4_dec
  import amp_inf_pkg::*;
#(
    parameter  int unsigned AvailW    = 10,
    parameter  int unsigned FarDataW  = 256,
    localparam int unsigned FarBytesW = $clog2(FarDataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Job start (idle), block start, the job runs
    input  logic                                clear_i,
    input  logic                                start_i,
    input  logic                                run_i,
    // The job: source bytes, destination capacity, far reads allowed (not a gather job)
    input  logic              [           31:0] src_len_i,
    input  logic              [           31:0] dst_cap_i,
    input  logic                                far_ok_i,
    // Bit buffer: 16 bytes from the pointer, valid bits, source end, bit offset; advance
    input  logic              [          127:0] bytes_i,
    input  logic              [     AvailW-1:0] avail_i,
    input  logic                                in_end_i,
    input  logic              [           31:0] abs_i,
    output logic              [            7:0] adv_o,
    // Commands to the copy engine (OUT mode)
    output logic                                chunk_valid_o,
    output amp_copy_op_e                        chunk_op_o,
    output logic              [   CopyCntW-1:0] chunk_bytes_o,
    output logic              [CopyBytes*8-1:0] chunk_data_o,
    input  logic                                cmd_room_i,
    // Destination bytes whose write responses have returned
    input  logic              [           31:0] acked_i,
    // Far reads: mode, destination offset and length; the reads' beats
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
    // End of the block
    output logic                                done_o,
    output logic                                fail_o,
    output amp_pkg::amp_err_e                   fail_code_o,
    output logic              [           31:0] fail_off_o
);

  localparam int unsigned ViewCntW = $clog2(CopyBytes + 1);
  localparam int unsigned IncW = 12;
  // Token fields; a field of 15 is followed by extra length bytes
  localparam logic [3:0] FieldMore = 4'd15;
  // Match lengths: the format's minimum, and the length of a match field of 15
  localparam logic [4:0] MinMatch = 5'd4;
  localparam logic [31:0] MatchMore = 32'd19;
  // The copy engine's history and its largest COPY piece
  localparam logic [15:0] HistBytes = 16'd32768;
  localparam logic [8:0] CopyPiece = 9'd256;

  if (AvailW < 9) begin : gen_check_avail
    $fatal(1, "amp_lz4_dec: AvailW must be at least 9 (a window of 256 bits)");
  end
  if (CopyBytes != 16) begin : gen_check_copy
    $fatal(1, "amp_lz4_dec: the copy engine's width must be 16 bytes");
  end

  typedef enum logic [3:0] {
    LzIdle,
    LzTok,
    LzLen,
    LzSum,
    LzLitChk,
    LzLit,
    LzOff,
    LzMatChk,
    LzMatch,
    LzFar
  } lz_state_e;

  lz_state_e                           state_q;
  lz_state_e                           state_d;
  // Token's match field, the length being scanned is the match's
  logic              [            3:0] mfield_q;
  logic              [            3:0] mfield_d;
  logic                                is_mat_q;
  logic                                is_mat_d;
  // The run's or match's length (bytes left while it is pushed), the scan's increment
  logic              [           31:0] len_q;
  logic              [           31:0] len_d;
  logic              [       IncW-1:0] inc_q;
  logic              [       IncW-1:0] inc_d;
  logic              [           32:0] len_sum;
  // The length passed 2**32 - 1 (held there): no room takes it
  logic                                over_q;
  logic                                over_d;
  logic              [           31:0] len_sat;
  // Room left and bytes written (both changed at each run's and match's check)
  logic              [           31:0] room_q;
  logic              [           31:0] room_d;
  logic              [           31:0] pos_q;
  logic              [           31:0] pos_d;
  // The match's offset, far flag, and the bit offsets of the token and the offset field
  logic              [           15:0] off_q;
  logic              [           15:0] off_d;
  logic                                far_q;
  logic                                far_d;
  logic              [           31:0] tok_off_q;
  logic              [           31:0] tok_off_d;
  logic              [           31:0] fld_off_q;
  logic              [           31:0] fld_off_d;
  // The view: valid bytes (at most 16), the token, the offset field and its checks
  logic              [     AvailW-4:0] avail_bytes;
  logic              [   ViewCntW-1:0] held;
  logic              [            3:0] lfield;
  logic              [           15:0] off_view;
  logic                                off_bad;
  logic                                off_far;
  logic              [            4:0] mat_short;
  logic                                lit_short_over;
  logic                                mat_short_over;
  // Length scan
  logic              [   ViewCntW-1:0] scan_take;
  logic                                scan_found;
  logic              [       IncW-1:0] scan_inc;
  // Literal chunk, match piece
  logic              [   ViewCntW-1:0] lit_n;
  logic              [   ViewCntW-1:0] run16;
  logic              [            8:0] piece;
  logic                                lit_push;
  logic                                copy_push;
  // Far match
  logic                                far_start;
  logic              [           15:0] far_offset;
  logic              [           31:0] far_len;
  logic                                far_cmd_valid;
  logic              [   CopyCntW-1:0] far_cmd_bytes;
  logic              [CopyBytes*8-1:0] far_cmd_data;
  logic                                far_done;
  logic                                far_fail;
  amp_pkg::amp_err_e                   far_code;
  // Room and position updates of a check that passes
  logic                                upd_en;
  logic              [           31:0] upd_len;

  // The view's valid bytes, limited to 16 by a test of the high bits
  always_comb begin
    avail_bytes = avail_i[AvailW-1:3];
    held = (avail_bytes[AvailW-4:4] != '0) ? ViewCntW'(CopyBytes) : ViewCntW'(avail_bytes[3:0]);
    lfield = bytes_i[7:4];
    off_view = bytes_i[15:0];
    // Offset 0, or past the bytes written (pos's high bits, then a 16-bit compare)
    off_bad = (off_view == '0) || ((pos_q[31:16] == '0) && (off_view > pos_q[15:0]));
    off_far = (off_view > HistBytes);
    mat_short = 5'(mfield_q) + MinMatch;
    // Short fields against the room: its high bits, then a 4- or 5-bit compare
    lit_short_over = (room_q[31:4] == '0) && (lfield > room_q[3:0]);
    mat_short_over = (room_q[31:5] == '0) && (mat_short > room_q[4:0]);
  end

  amp_lz4_len u_len (
      .bytes_i(bytes_i),
      .valid_i(held),
      .take_o (scan_take),
      .found_o(scan_found),
      .inc_o  (scan_inc)
  );

  // The length's add, held at 2**32 - 1 (the carry selects all ones and marks the length as
  // past every room)
  always_comb begin
    len_sum = 33'(len_q) + 33'(inc_q);
    len_sat = len_sum[32] ? '1 : len_sum[31:0];
  end

  // The literal chunk: the least of 16, the run's rest and the bytes held; a match piece
  always_comb begin
    run16 = (len_q[31:4] != '0) ? ViewCntW'(CopyBytes) : ViewCntW'(len_q[3:0]);
    lit_n = (run16 < held) ? run16 : held;
    piece = (len_q[31:8] != '0) ? CopyPiece : 9'(len_q[7:0]);
  end

  // Next state, checks and commands
  always_comb begin
    state_d     = state_q;
    mfield_d    = mfield_q;
    is_mat_d    = is_mat_q;
    len_d       = len_q;
    inc_d       = inc_q;
    over_d      = over_q;
    off_d       = off_q;
    far_d       = far_q;
    tok_off_d   = tok_off_q;
    fld_off_d   = fld_off_q;
    upd_en      = 1'b0;
    upd_len     = len_q;
    adv_o       = 8'd0;
    lit_push    = 1'b0;
    copy_push   = 1'b0;
    far_start   = 1'b0;
    far_offset  = off_q;
    far_len     = len_q;
    done_o      = 1'b0;
    fail_o      = 1'b0;
    fail_code_o = amp_pkg::ErrInputEnd;
    fail_off_o  = {src_len_i[28:0], 3'b000};
    unique case (state_q)
      LzIdle:  ;
      // The token; a literal field below 15 is the run's length, checked here
      LzTok: begin
        if (held == '0) begin
          // The source ended right after a match: a block ends with literals
          fail_o = in_end_i;
        end else begin
          adv_o     = 8'd8;
          mfield_d  = bytes_i[3:0];
          tok_off_d = abs_i;
          len_d     = 32'(lfield);
          if (lfield == FieldMore) begin
            inc_d    = '0;
            over_d   = 1'b0;
            is_mat_d = 1'b0;
            state_d  = LzLen;
          end else if (lit_short_over) begin
            fail_o      = 1'b1;
            fail_code_o = amp_pkg::ErrOutOverflow;
            fail_off_o  = abs_i;
          end else begin
            upd_en  = 1'b1;
            upd_len = 32'(lfield);
            state_d = (lfield == '0) ? LzOff : LzLit;
          end
        end
      end
      // Extra length bytes, up to 16 a cycle; the previous cycle's sum is added
      LzLen: begin
        len_d  = len_sat;
        over_d = over_q || len_sum[32];
        inc_d  = '0;
        if (held == '0) begin
          fail_o = in_end_i;
        end else begin
          adv_o = {scan_take, 3'b000};
          inc_d = scan_inc;
          if (scan_found) state_d = LzSum;
        end
      end
      // The last sum added
      LzSum: begin
        len_d   = len_sat;
        over_d  = over_q || len_sum[32];
        inc_d   = '0;
        state_d = is_mat_q ? LzMatChk : LzLitChk;
      end
      // A long run against the room (at the token)
      LzLitChk: begin
        if (over_q || (len_q > room_q)) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrOutOverflow;
          fail_off_o  = tok_off_q;
        end else begin
          upd_en  = 1'b1;
          state_d = LzLit;
        end
      end
      // The run's bytes; a source that ends inside them ends the job after the bytes it holds
      LzLit: begin
        if (held == '0) begin
          fail_o = in_end_i;
        end else if (cmd_room_i) begin
          lit_push = 1'b1;
          adv_o    = {lit_n, 3'b000};
          len_d    = len_q - 32'(lit_n);
          if ((len_q[31:5] == '0) && (len_q[4:0] == 5'(lit_n))) state_d = LzOff;
        end
      end
      // The block's end, or the offset and its checks; a match field below 15 checked here
      LzOff: begin
        if (held == '0 && in_end_i) begin
          done_o = 1'b1;
        end else if (held < ViewCntW'(2)) begin
          fail_o = in_end_i;
        end else begin
          adv_o      = 8'd16;
          off_d      = off_view;
          far_d      = off_far;
          fld_off_d  = abs_i;
          far_offset = off_view;
          far_len    = 32'(mat_short);
          len_d      = 32'(mat_short);
          if (off_bad) begin
            fail_o      = 1'b1;
            fail_code_o = amp_pkg::ErrLz4Offset;
            fail_off_o  = abs_i;
          end else if (off_far && !far_ok_i) begin
            fail_o      = 1'b1;
            fail_code_o = amp_pkg::ErrLz4History;
            fail_off_o  = abs_i;
          end else if (mfield_q == FieldMore) begin
            len_d    = MatchMore;
            inc_d    = '0;
            over_d   = 1'b0;
            is_mat_d = 1'b1;
            state_d  = LzLen;
          end else if (mat_short_over) begin
            fail_o      = 1'b1;
            fail_code_o = amp_pkg::ErrOutOverflow;
            fail_off_o  = abs_i;
          end else begin
            upd_en    = 1'b1;
            upd_len   = 32'(mat_short);
            far_start = off_far;
            state_d   = off_far ? LzFar : LzMatch;
          end
        end
      end
      // A long match against the room (at the offset field)
      LzMatChk: begin
        if (over_q || (len_q > room_q)) begin
          fail_o      = 1'b1;
          fail_code_o = amp_pkg::ErrOutOverflow;
          fail_off_o  = fld_off_q;
        end else begin
          upd_en    = 1'b1;
          far_start = far_q;
          state_d   = far_q ? LzFar : LzMatch;
        end
      end
      // COPY pieces from the history
      LzMatch: begin
        if (cmd_room_i) begin
          copy_push = 1'b1;
          len_d     = len_q - 32'(piece);
          if ((len_q[31:9] == '0) && (!len_q[8] || (len_q[7:0] == '0))) state_d = LzTok;
        end
      end
      // The match read back from the destination
      LzFar: begin
        if (far_fail) begin
          fail_o      = 1'b1;
          fail_code_o = far_code;
          fail_off_o  = fld_off_q;
        end else if (far_done) begin
          state_d = LzTok;
        end
      end
      default: state_d = LzIdle;
    endcase
    if (fail_o || done_o) state_d = LzIdle;
    if (start_i) state_d = LzTok;
    // Nothing moves while the controller holds the job (read error, abort, write error)
    if (!run_i && state_q != LzIdle) begin
      state_d   = state_q;
      adv_o     = 8'd0;
      lit_push  = 1'b0;
      copy_push = 1'b0;
      far_start = 1'b0;
      upd_en    = 1'b0;
      done_o    = 1'b0;
      fail_o    = 1'b0;
    end
  end

  // Room and bytes written: a run's or match's length at its check, two adds side by side
  always_comb begin
    room_d = room_q - upd_len;
    pos_d  = pos_q + upd_len;
  end

  amp_lz4_far #(
      .FarDataW(FarDataW)
  ) u_far (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .run_i       (run_i),
      .start_i     (far_start),
      .src_i       (pos_q - 32'(far_offset)),
      .len_i       (far_len),
      .acked_i     (acked_i),
      .far_valid_o (far_valid_o),
      .far_ready_i (far_ready_i),
      .far_off_o   (far_off_o),
      .far_len_o   (far_len_o),
      .far_dvalid_i(far_dvalid_i),
      .far_dready_o(far_dready_o),
      .far_data_i  (far_data_i),
      .far_bytes_i (far_bytes_i),
      .far_last_i  (far_last_i),
      .far_err_i   (far_err_i),
      .cmd_valid_o (far_cmd_valid),
      .cmd_bytes_o (far_cmd_bytes),
      .cmd_data_o  (far_cmd_data),
      .cmd_room_i  (cmd_room_i),
      .done_o      (far_done),
      .fail_o      (far_fail),
      .fail_code_o (far_code)
  );

  // Not used: the source length's bits past a bit offset's 32 bits (src_len is below 2**29,
  // the queue manager's check) and the bits of a byte that is only part valid (the view is
  // byte-aligned in an LZ4 job)
  logic unused_dec;
  assign unused_dec = ^{src_len_i[31:29], avail_i[2:0]};

  // Far mode: from the far match's check to its last byte (the state is registered)
  assign far_mode_o = (state_q == LzFar);

  // Commands: the run's bytes from the view, a COPY piece, or the far data
  always_comb begin
    chunk_valid_o = lit_push || copy_push || far_cmd_valid;
    chunk_op_o    = copy_push ? CmdCopy : CmdLit;
    chunk_bytes_o = far_cmd_valid ? far_cmd_bytes : CopyCntW'(lit_n);
    chunk_data_o  = far_cmd_valid ? far_cmd_data : bytes_i;
    if (copy_push) begin
      chunk_data_o        = '0;
      chunk_data_o[8:0]   = piece;
      chunk_data_o[31:16] = off_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state_q <= LzIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      room_q <= dst_cap_i;
      pos_q  <= '0;
    end else if (upd_en) begin
      room_q <= room_d;
      pos_q  <= pos_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      mfield_q  <= mfield_d;
      is_mat_q  <= is_mat_d;
      len_q     <= len_d;
      inc_q     <= inc_d;
      over_q    <= over_d;
      off_q     <= off_d;
      far_q     <= far_d;
      tok_off_q <= tok_off_d;
      fld_off_q <= fld_off_d;
    end
  end

endmodule
