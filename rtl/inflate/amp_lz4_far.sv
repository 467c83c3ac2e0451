// amp_lz4_far: an LZ4 match more than 32 KiB back, read back from the job's destination;
//   doc/units/lz4_decoder.rst, "Matches past 32 KiB".
// Function: from the match's source offset S (destination offset of its first source byte)
//   and length, the request stage asks the lane's read requester for pieces of up to 256
//   bytes, each once every byte it reads has had its write response (acked_i >= S + n); the
//   data stage takes the reads' beats (the pieces back to back, in request order) and pushes
//   them as LIT commands of up to 16 bytes. A beat with an error response ends the match with
//   RD_SLVERR or RD_DECERR.
// Latency: a piece's request 3 cycles after the one before (end, acknowledge compare,
//   request); the data 16 bytes a cycle under cmd_room_i.
// Handshakes: start_i (one cycle, idle unit) with src_i and len_i (at least 1). far_valid_o/
//   far_ready_i and far_dvalid_i/far_dready_o valid/ready; a request is held until taken
//   unless the job stops (run_i low, clear_i, a failure). cmd_valid_o only with cmd_room_i.
//   done_o (the match's last byte pushed) and fail_o are one-cycle pulses.
module amp_lz4_far
  import amp_inf_pkg::*;
#(
    parameter  int unsigned FarDataW  = 256,
    localparam int unsigned FarBytesW = $clog2(FarDataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Job start (idle), the job runs
    input  logic                                clear_i,
    input  logic                                run_i,
    // The match: its source's destination offset and its length
    input  logic                                start_i,
    input  logic              [           31:0] src_i,
    input  logic              [           31:0] len_i,
    // Destination bytes whose write responses have returned
    input  logic              [           31:0] acked_i,
    // Far reads: destination offset and length; the reads' beats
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
    // LIT commands of the far data
    output logic                                cmd_valid_o,
    output logic              [   CopyCntW-1:0] cmd_bytes_o,
    output logic              [CopyBytes*8-1:0] cmd_data_o,
    input  logic                                cmd_room_i,
    // End of the match
    output logic                                done_o,
    output logic                                fail_o,
    output amp_pkg::amp_err_e                   fail_code_o
);

  // A far read: at most 256 bytes, so at most 3 AXI bursts (doc/units/inflate_lane.rst)
  localparam logic [8:0] FarPiece = 9'd256;
  localparam int unsigned ChunkW = $clog2(CopyBytes + 1);

  if (FarDataW != 128 && FarDataW != 256) begin : gen_check_far_w
    $fatal(1, "amp_lz4_far: FarDataW must be 128 or 256");
  end

  // Request stage
  typedef enum logic [1:0] {
    FrIdle,
    FrEnd,
    FrWait,
    FrReq
  } fr_state_e;

  fr_state_e                 fr_q;
  fr_state_e                 fr_d;
  // Next piece's source, its end and length, bytes left to request, last piece
  logic      [         31:0] fs_q;
  logic      [         31:0] fs_d;
  logic      [         31:0] fend_q;
  logic      [         31:0] fend_d;
  logic      [          8:0] flen_q;
  logic      [          8:0] flen_d;
  logic      [         31:0] fleft_q;
  logic      [         31:0] fleft_d;
  logic                      flast_q;
  logic                      flast_d;
  logic                      fack_q;
  // Data stage: active, bytes still to take from the stream and to push, the beat register
  logic                      dact_q;
  logic                      dact_d;
  logic      [         31:0] ftake_q;
  logic      [         31:0] ftake_d;
  logic      [         31:0] mrem_q;
  logic      [         31:0] mrem_d;
  logic                      fv_q;
  logic                      fv_d;
  logic      [ FarDataW-1:0] fdat_q;
  logic      [ FarDataW-1:0] fdat_d;
  logic      [FarBytesW-1:0] fcnt_q;
  logic      [FarBytesW-1:0] fcnt_d;
  logic      [   ChunkW-1:0] fn;
  logic                      far_take;
  logic                      push;
  logic                      stop;

  // The beat register's next chunk: 16 bytes or the beat's rest
  assign fn = (32'(fcnt_q) > 32'(CopyBytes)) ? ChunkW'(CopyBytes) : ChunkW'(fcnt_q);

  // Request stage: a piece's end (one add), the registered compare with the acknowledged
  // bytes, the request. fack_q is that compare against the current piece's end, a cycle old:
  // acked_i only grows in a job, so once high it stays high for that piece.
  always_comb begin
    fr_d        = fr_q;
    fs_d        = fs_q;
    fend_d      = fend_q;
    flen_d      = flen_q;
    fleft_d     = fleft_q;
    flast_d     = flast_q;
    far_valid_o = 1'b0;
    unique case (fr_q)
      FrIdle:  ;
      FrEnd: begin
        flen_d  = (fleft_q[31:8] != '0) ? FarPiece : 9'(fleft_q[7:0]);
        fend_d  = fs_q + ((fleft_q[31:8] != '0) ? 32'(FarPiece) : 32'(fleft_q[7:0]));
        flast_d = (fleft_q[31:9] == '0) && (!fleft_q[8] || (fleft_q[7:0] == '0));
        fr_d    = FrWait;
      end
      FrWait:  fr_d = FrReq;
      FrReq: begin
        far_valid_o = fack_q && run_i;
        if (far_valid_o && far_ready_i) begin
          fs_d    = fend_q;
          fleft_d = fleft_q - 32'(flen_q);
          fr_d    = flast_q ? FrIdle : FrEnd;
        end
      end
      default: fr_d = FrIdle;
    endcase
    if (start_i) begin
      fs_d    = src_i;
      fleft_d = len_i;
      fr_d    = FrEnd;
    end
  end

  // Data stage: the far beats of the match, 16 bytes a cycle as LIT commands; the next beat
  // is taken in the cycle the register's last chunk leaves
  always_comb begin
    dact_d = dact_q;
    ftake_d = ftake_q;
    mrem_d = mrem_q;
    fv_d = fv_q;
    fdat_d = fdat_q;
    fcnt_d = fcnt_q;
    done_o = 1'b0;
    fail_o = 1'b0;
    fail_code_o = amp_pkg::ErrRdSlverr;
    push = dact_q && fv_q && cmd_room_i && run_i;
    far_dready_o = dact_q && run_i && (ftake_q != '0) &&
        (!fv_q || (cmd_room_i && (32'(fcnt_q) == 32'(fn))));
    far_take = far_dvalid_i && far_dready_o;
    if (push) begin
      fdat_d = FarDataW'({128'd0, fdat_q} >> 128);
      fcnt_d = fcnt_q - FarBytesW'(fn);
      mrem_d = mrem_q - 32'(fn);
      if (32'(fcnt_q) == 32'(fn)) fv_d = 1'b0;
      if (mrem_q == 32'(fn)) begin
        done_o = 1'b1;
        dact_d = 1'b0;
      end
    end
    if (far_take) begin
      fv_d    = 1'b1;
      fdat_d  = far_data_i;
      fcnt_d  = far_bytes_i;
      ftake_d = ftake_q - 32'(far_bytes_i);
      if (far_err_i != 2'b00) begin
        fv_d = 1'b0;
        dact_d = 1'b0;
        fail_o = 1'b1;
        fail_code_o = (far_err_i == amp_pkg::RespSlverr) ? amp_pkg::ErrRdSlverr :
                                                           amp_pkg::ErrRdDecerr;
      end
    end
    if (start_i) begin
      dact_d  = 1'b1;
      ftake_d = len_i;
      mrem_d  = len_i;
      fv_d    = 1'b0;
    end
  end

  // A failure ends both stages: a request not yet taken is withdrawn
  assign stop = clear_i || fail_o;

  assign far_off_o = fs_q;
  assign far_len_o = 32'(flen_q);
  assign cmd_valid_o = push;
  assign cmd_bytes_o = CopyCntW'(fn);
  assign cmd_data_o = fdat_q[CopyBytes*8-1:0];

  // Not used: the beats' last flag (the unit counts the match's bytes)
  logic unused_far;
  assign unused_far = far_last_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      fr_q   <= FrIdle;
      dact_q <= 1'b0;
      fv_q   <= 1'b0;
    end else if (run_i) begin
      fr_q   <= fr_d;
      dact_q <= dact_d;
      fv_q   <= fv_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      fs_q    <= fs_d;
      fend_q  <= fend_d;
      flen_q  <= flen_d;
      fleft_q <= fleft_d;
      flast_q <= flast_d;
      ftake_q <= ftake_d;
      mrem_q  <= mrem_d;
      fdat_q  <= fdat_d;
      fcnt_q  <= fcnt_d;
    end
    // The acknowledge compare from registers
    fack_q <= (acked_i >= fend_q);
  end

endmodule
