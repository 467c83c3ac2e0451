// amp_inf_ctrl: job and block-layer controller of an inflate lane.
// Function: runs one decompress job: starts the read range, the header parser, block headers
//   (BFINAL, BTYPE), stored blocks (LEN/NLEN check, up to 16 bytes a cycle to the copy
//   engine), fixed-Huffman blocks (tables filled with the fixed code unless they still hold
//   it, from an earlier block or job), dynamic blocks (header parse, table fill), the decode
//   loop, the trailer (Adler-32, or CRC-32 and ISIZE) and the end of the job: end marker to
//   the copy engine, write done, read drain, result. Keeps the first error and its bit
//   offset. Stateful jobs: a middle or last job reads the context record in front of its
//   source (header, history to the copy engine, replay of a dynamic header, skip to the
//   resume point); a first or middle job whose source ends inside the stream saves the
//   record through amp_inf_ctx. A Zstandard job (format 3) or an LZ4 job (format 4) hands the
//   bit buffer and the command path to the lane's walk (amp_zstd_frame or amp_lz4_dec, which
//   the lane selects by format) instead of the header parser and the block layer. Units:
//   amp_inf_restore (record read), amp_inf_job_result (first error, result),
//   amp_inf_save_point (stateful-job state), amp_inf_block_hold (block-boundary hold).
// Latency: block header 1 cycle; stored block 2 cycles + 1 per 16 bytes; trailer after the
//   copy engine and the checksum are idle (3 cycles of settle) + 1 cycle per field.
// Handshakes: job_valid_i/job_ready_o and done_valid_o/done_ready_i AXI-style; rd_req_valid_o
//   (a range, cut into chunks by amp_inf_rdreq) held until rd_req_ready_i; rd_run_o allows
//   chunk requests while the job runs. abort_i (one cycle) ends the job with ErrAborted.
module amp_inf_ctrl
  import amp_inf_pkg::*;
#(
    parameter int unsigned AvailW = 10
) (
    // Clock and synchronous active-low reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Job
    input  logic                                       job_valid_i,
    output logic                                       job_ready_o,
    input  amp_pkg::amp_desc_t                         job_desc_i,
    input  logic                                       abort_i,
    output logic                                       done_valid_o,
    input  logic                                       done_ready_i,
    output amp_pkg::amp_job_result_t                   result_o,
    output logic                                       busy_o,
    // Read range control
    output logic                                       rd_req_valid_o,
    output logic                                       rd_req_rec_o,
    input  logic                                       rd_req_ready_i,
    output logic                                       rd_run_o,
    output logic                                       rd_sink_o,
    input  logic                                       rd_req_pend_i,
    output logic                                       rd_abort_o,
    input  logic                                       rd_idle_i,
    // Bit buffer
    output logic                                       bb_clear_o,
    input  logic                     [       WinW-1:0] win_i,
    input  logic                     [          127:0] bytes_i,
    input  logic                     [     AvailW-1:0] avail_i,
    input  logic                                       in_end_i,
    input  logic                                       src_end_i,
    input  logic                     [           31:0] abs_i,
    input  logic                     [            1:0] rd_err_i,
    output logic                     [            7:0] adv_o,
    output logic                     [  AdvOwners-1:0] adv_owner_o,
    // Header parser
    output logic                                       hdr_start_o,
    input  logic                                       hdr_done_i,
    input  logic                                       hdr_err_i,
    input  amp_pkg::amp_err_e                          hdr_err_code_i,
    input  logic                     [           31:0] hdr_err_off_i,
    // Dynamic block header parser
    output logic                                       dyn_start_o,
    input  logic                                       dyn_done_i,
    input  logic                                       dyn_err_i,
    input  amp_pkg::amp_err_e                          dyn_err_code_i,
    input  logic                     [           31:0] dyn_err_off_i,
    // Table fill (fixed code, or the dynamic header's lengths); clear ends a parse and a fill
    output logic                                       fill_start_o,
    output logic                                       fill_fixed_o,
    output logic                                       fill_clear_o,
    input  logic                                       fill_done_i,
    // Decode loop
    output logic                                       dec_job_start_o,
    output logic                                       dec_start_o,
    output logic                                       dec_stop_o,
    input  logic                                       dec_busy_i,
    input  logic                                       dec_eob_i,
    input  logic                                       dec_err_i,
    input  amp_pkg::amp_err_e                          dec_err_code_i,
    input  logic                     [           31:0] dec_err_off_i,
    input  logic                     [           31:0] produced_i,
    input  logic                     [           31:0] room_i,
    output logic                                       chunk_valid_o,
    output amp_copy_mode_e                             chunk_mode_o,
    output logic                     [   CopyCntW-1:0] chunk_bytes_o,
    output logic                     [CopyBytes*8-1:0] chunk_data_o,
    output logic                                       end_o,
    input  logic                                       cmd_room_i,
    input  logic                                       cmdq_empty_i,
    // Copy engine
    output logic                                       copy_start_o,
    input  logic                                       copy_idle_i,
    input  logic                     [           31:0] crc_i,
    input  logic                     [           31:0] adler_i,
    input  logic                     [           31:0] snap_i,
    input  logic                                       ck_busy_i,
    input  logic                                       copy_done_i,
    input  amp_pkg::amp_err_e                          copy_done_err_i,
    input  logic                     [           31:0] copy_done_bytes_i,
    input  logic                                       wr_err_i,
    output logic                                       ck_load_o,
    // Context record unit: restore fields, dynamic header capture, save
    output logic                                       fld_we_o,
    input  logic                                       rec_ok_i,
    input  logic                     [            2:0] rec_resume_i,
    input  logic                                       rec_bfinal_i,
    input  logic                     [           15:0] rec_tail_bytes_i,
    input  logic                     [            7:0] rec_tail_lead_i,
    input  logic                     [           15:0] rec_srem_i,
    input  logic                     [            7:0] rec_replay_lead_i,
    input  logic                     [           16:0] rec_hist_i,
    input  logic                     [           31:0] rec_total_i,
    output logic                                       dyn_begin_o,
    output logic                     [           31:0] dyn_begin_abs_o,
    output logic                                       dyn_end_o,
    output logic                                       save_start_o,
    output logic                                       save_open_o,
    output logic                     [            2:0] sv_resume_o,
    output logic                                       sv_bfinal_o,
    output logic                     [           15:0] sv_srem_o,
    output logic                     [           31:0] sv_rp_o,
    output logic                     [           31:0] sv_end_bytes_o,
    output logic                     [           31:0] sv_total_o,
    input  logic                                       tail_fits_i,
    input  logic                                       save_done_i,
    input  amp_pkg::amp_err_e                          save_err_i,
    // Block-boundary hold and step (amp_dbg_blk_if.lane); stored block end (debug event)
    input  logic                                       hold_i,
    input  logic                                       step_i,
    output logic                                       held_o,
    output logic                                       stored_end_o,
    // Zstandard frame walk (format 3): start, enable, end, first error, record checksum
    output logic                                       zs_start_o,
    output logic                                       zs_run_o,
    input  logic                                       zs_done_i,
    input  logic                                       zs_fail_i,
    input  amp_pkg::amp_err_e                          zs_fail_code_i,
    input  logic                     [           31:0] zs_fail_off_i,
    input  logic                     [           31:0] zs_checksum_i,
    input  logic                     [           31:0] zs_wr_ck_i
);

  typedef enum logic [4:0] {
    StIdle,
    StCheck,
    StRecReq,
    StStart,
    StRestore,
    StReplay,
    StHdrGo,
    StHdr,
    StZstd,
    StBhdr,
    StSalign,
    StSlen,
    StScopy,
    StDyn,
    StFill,
    StDecStart,
    StDec,
    StTdrain,
    StTalign,
    StTrail1,
    StTrail2,
    StFinish,
    StWdone,
    StSaveGo,
    StSaveWait,
    StRdDrain,
    StCkWait,
    StReport
  } state_e;

  localparam logic [1:0] BtypeStored = 2'd0;
  localparam logic [1:0] BtypeFixed = 2'd1;
  localparam logic [1:0] BtypeDynamic = 2'd2;
  state_e                            state_q;
  state_e                            state_d;
  amp_pkg::amp_desc_t                desc_q;
  logic                              bfinal_q;
  logic                              bfinal_d;
  logic                              fixed_loaded_q;
  logic                              fill_fixed_q;
  logic               [        15:0] srem_q;
  logic               [        15:0] srem_d;
  logic               [         1:0] settle_q;
  logic                              rd_issued_q;
  logic                              abort_sent_q;
  logic                              err_q;
  logic                              wr_ok;
  logic                              fail;
  amp_pkg::amp_err_e                 fail_code;
  logic               [        31:0] fail_off;
  logic                              consumed_en;
  logic               [        31:0] consumed_d;
  logic                              job_run;
  logic               [         2:0] pad_bits;
  logic               [  AvailW-4:0] avail_bytes;
  logic               [         4:0] s_n;
  logic                              drained;
  logic                              src_end;
  logic               [        31:0] adler_be;
  // Stateful jobs
  logic                              st_first;
  logic                              st_middle;
  logic                              st_last;
  logic                              stateful;
  logic                              zstd;
  logic                              walk;
  logic                              restore;
  logic                              save_ok;
  logic                              save_now;
  logic                              save_pend;
  logic                              ctx_bad;
  logic                              aborted;
  logic                              btype_dyn_q;
  logic                              btype_dyn_d;
  logic                              rs_pend_q;
  logic                              rs_pend_d;
  // Restore sequence (amp_inf_restore)
  logic                              rs_run;
  logic                              rs_start;
  logic                              rs_tail;
  logic               [         7:0] rs_adv;
  logic                              rs_fld_we;
  logic                              rs_hist_valid;
  logic               [CopyCntW-1:0] rs_hist_bytes;
  logic                              rs_ck_load;
  logic                              rs_chk_ok;
  logic                              rs_fail;
  logic                              rs_done;
  amp_inf_rs_next_e                  rs_next;
  logic               [        31:0] total_base;
  logic                              late_err;
  amp_pkg::amp_err_e                 late_code;
  // Block-boundary hold: a block ended, the next header waits
  logic                              bnd_set;
  logic                              bnd_wait;

  always_comb begin
    job_run     = (state_q >= StCheck) && (state_q <= StTrail2);
    pad_bits    = 3'(4'd8 - 4'(abs_i[2:0]));
    avail_bytes = avail_i[AvailW-1:3];
    drained     = cmdq_empty_i && copy_idle_i && !ck_busy_i && !dec_busy_i;
    // The source's last beat is in the bit buffer. An error beat also ends the bit buffer's
    // input, but later chunks may still be requested or in flight: those are cancelled.
    src_end     = src_end_i && (rd_err_i == amp_pkg::RespOkay);
    adler_be    = {win_i[7:0], win_i[15:8], win_i[23:16], win_i[31:24]};
  end

  // Job kind (doc/descriptors.rst, "Stateful streams"); the queue manager has rejected the
  // other combinations
  always_comb begin
    st_first  = desc_q.flags[amp_pkg::FlagFirstBit] && !desc_q.flags[amp_pkg::FlagLastBit];
    st_last   = desc_q.flags[amp_pkg::FlagLastBit] && !desc_q.flags[amp_pkg::FlagFirstBit];
    st_middle = desc_q.flags[amp_pkg::FlagMiddleBit];
    stateful  = st_first || st_middle || st_last;
    restore   = st_middle || st_last;
    save_ok   = st_first || st_middle;
    // Zstandard frames: stateless only (the queue manager rejects the stateful kinds)
    zstd      = (desc_q.format == amp_pkg::FmtZstd);
    // Zstandard frames or an LZ4 block: the walk state (both stateless)
    walk      = zstd || (desc_q.format == amp_pkg::FmtLz4);
  end

  // Restore of a middle or last job: record header, history, skips (the controller's restore
  // state hands the bit buffer and the command path to it)
  assign rs_run = (state_q == StRestore) && (rd_err_i == 2'b00) && !abort_i;

  amp_inf_restore #(
      .AvailW(AvailW)
  ) u_restore (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (state_q == StCheck),
      .run_i            (rs_run),
      .start_i          (rs_start),
      .tail_i           (rs_tail),
      .fixed_loaded_i   (fixed_loaded_q),
      .avail_i          (avail_i),
      .abs_i            (abs_i),
      .adv_o            (rs_adv),
      .fld_we_o         (rs_fld_we),
      .rec_ok_i         (rec_ok_i),
      .rec_resume_i     (rec_resume_i),
      .rec_tail_bytes_i (rec_tail_bytes_i),
      .rec_tail_lead_i  (rec_tail_lead_i),
      .rec_replay_lead_i(rec_replay_lead_i),
      .rec_hist_i       (rec_hist_i),
      .hist_valid_o     (rs_hist_valid),
      .hist_bytes_o     (rs_hist_bytes),
      .cmd_room_i       (cmd_room_i),
      .ck_load_o        (rs_ck_load),
      .chk_ok_o         (rs_chk_ok),
      .fail_o           (rs_fail),
      .done_o           (rs_done),
      .next_o           (rs_next)
  );

  // Stored bytes this cycle: the least of 16, the block's rest, the bytes held and the room,
  // each first limited to 16 by a test of its high bits (no wide compare on the advance)
  always_comb begin
    logic [4:0] rest16;
    logic [4:0] held16;
    logic [4:0] room16;
    rest16 = (srem_q[15:4] != '0) ? 5'd16 : 5'(srem_q[3:0]);
    held16 = (avail_bytes[AvailW-4:4] != '0) ? 5'd16 : 5'(avail_bytes[3:0]);
    room16 = (room_i[31:4] != '0) ? 5'd16 : 5'(room_i[3:0]);
    s_n    = (rest16 < held16) ? rest16 : held16;
    if (room16 < s_n) s_n = room16;
  end

  // Block-boundary hold and step
  amp_inf_block_hold u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .idle_i     (state_q == StIdle),
      .at_header_i(state_q == StBhdr),
      .block_end_i(bnd_set),
      .drained_i  (drained),
      .hold_i     (hold_i),
      .step_i     (step_i),
      .held_o     (held_o),
      .wait_o     (bnd_wait)
  );

  assign stored_end_o = (state_q == StScopy) && (srem_q == 16'd0);

  // Next state, the first error of the job, and the bit buffer advance
  always_comb begin
    state_d         = state_q;
    bfinal_d        = bfinal_q;
    srem_d          = srem_q;
    fail            = 1'b0;
    fail_code       = amp_pkg::ErrNone;
    fail_off        = '0;
    adv_o           = 8'd0;
    consumed_en     = 1'b0;
    consumed_d      = abs_i >> 3;
    job_ready_o     = 1'b0;
    bb_clear_o      = 1'b0;
    rd_req_valid_o  = 1'b0;
    hdr_start_o     = 1'b0;
    fill_start_o    = 1'b0;
    fill_fixed_o    = 1'b0;
    rd_req_rec_o    = 1'b0;
    fld_we_o        = 1'b0;
    ck_load_o       = 1'b0;
    chunk_mode_o    = ModeOut;
    dyn_begin_o     = 1'b0;
    dyn_begin_abs_o = abs_i + 32'd3;
    save_start_o    = 1'b0;
    rs_start        = 1'b0;
    rs_tail         = 1'b0;
    rs_pend_d       = rs_pend_q;
    btype_dyn_d     = btype_dyn_q;
    late_err        = 1'b0;
    late_code       = amp_pkg::ErrNone;
    bnd_set         = 1'b0;
    fill_clear_o    = 1'b0;
    zs_start_o      = 1'b0;
    dyn_start_o     = 1'b0;
    dec_job_start_o = 1'b0;
    dec_start_o     = 1'b0;
    dec_stop_o      = 1'b0;
    copy_start_o    = 1'b0;
    chunk_valid_o   = 1'b0;
    end_o           = 1'b0;
    unique case (state_q)
      // Waiting for a job
      StIdle: begin
        job_ready_o = 1'b1;
        if (job_valid_i) state_d = StCheck;
      end
      // Reset the lane's units; an empty source completes at once
      StCheck: begin
        bb_clear_o      = 1'b1;
        fill_clear_o    = 1'b1;
        dec_job_start_o = 1'b1;
        copy_start_o    = 1'b1;
        if (desc_q.src_len == '0) begin
          // An empty source (possible only with the queue manager's length check bypassed):
          // nothing is read, so no beat could ever end the input. The job ends at once with
          // INPUT_END at bit offset 0; no context record is read or saved.
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end else begin
          state_d = restore ? StRecReq : StStart;
        end
      end
      // Context record range in front of the source (middle and last jobs)
      StRecReq: begin
        rd_req_valid_o = 1'b1;
        rd_req_rec_o   = 1'b1;
        if (rd_req_ready_i) state_d = StStart;
      end
      // Source range request, header parser start (or the record's restore first)
      StStart: begin
        rd_req_valid_o = 1'b1;
        if (rd_req_ready_i) begin
          hdr_start_o = !restore && !walk;
          zs_start_o  = walk;
          rs_start    = restore;
          state_d     = restore ? StRestore : (walk ? StZstd : StHdr);
        end
      end
      // Restore: record header, checks, history, skip to the resume point (amp_inf_restore);
      // then the state of the resume point, or the tables of its block first
      StRestore: begin
        adv_o         = rs_adv;
        fld_we_o      = rs_fld_we;
        ck_load_o     = rs_ck_load;
        chunk_valid_o = rs_hist_valid;
        chunk_mode_o  = ModeHist;
        if (rs_fail) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrCtxInvalid;
        end else if (rs_chk_ok) begin
          bfinal_d    = rec_bfinal_i;
          srem_d      = rec_srem_i;
          btype_dyn_d = (rec_resume_i == ResumeDynamic);
          rs_pend_d   = 1'b1;
        end else if (rs_done) begin
          rs_pend_d = 1'b0;
          unique case (rs_next)
            RsNextReplay: begin
              rs_pend_d = 1'b1;
              state_d   = StReplay;
            end
            RsNextFixedFill: begin
              rs_pend_d    = 1'b1;
              state_d      = StFill;
              fill_start_o = 1'b1;
              fill_fixed_o = 1'b1;
            end
            RsNextHeader:  state_d = StHdrGo;
            RsNextStored:  state_d = (srem_q == 16'd0) ? StBhdr : StScopy;
            RsNextDecode:  state_d = StDecStart;
            RsNextTrailer: state_d = StTrail1;
            default:       state_d = StBhdr;
          endcase
        end
      end
      // The current block's dynamic header from the replay field
      StReplay: begin
        dyn_start_o     = 1'b1;
        dyn_begin_o     = 1'b1;
        dyn_begin_abs_o = abs_i;
        state_d         = StDyn;
      end
      // Stream header from the tail
      StHdrGo: begin
        hdr_start_o = 1'b1;
        state_d     = StHdr;
      end
      // zlib or gzip header
      StHdr: begin
        if (hdr_err_i) begin
          fail      = 1'b1;
          fail_code = hdr_err_code_i;
          fail_off  = hdr_err_off_i;
        end else if (hdr_done_i) begin
          state_d = StBhdr;
        end
      end
      // Zstandard frames or an LZ4 block (amp_zstd_frame or amp_lz4_dec drives the bit buffer
      // and the commands)
      StZstd: begin
        if (zs_fail_i) begin
          fail      = 1'b1;
          fail_code = zs_fail_code_i;
          fail_off  = zs_fail_off_i;
        end else if (zs_done_i) begin
          consumed_en = 1'b1;
          consumed_d  = desc_q.src_len;
          state_d     = StFinish;
        end
      end
      // Block header: BFINAL and BTYPE (after a block end, not while held)
      StBhdr: begin
        if (bnd_wait) begin
          state_d = StBhdr;
        end else if (avail_i >= AvailW'(3)) begin
          adv_o    = 8'd3;
          bfinal_d = win_i[0];
          unique case (win_i[2:1])
            BtypeStored: state_d = StSalign;
            BtypeFixed: begin
              state_d      = fixed_loaded_q ? StDecStart : StFill;
              fill_start_o = !fixed_loaded_q;
              fill_fixed_o = 1'b1;
              btype_dyn_d  = 1'b0;
            end
            BtypeDynamic: begin
              state_d     = StDyn;
              dyn_start_o = 1'b1;
              dyn_begin_o = 1'b1;
              btype_dyn_d = 1'b1;
            end
            default: begin
              adv_o     = 8'd0;
              fail      = 1'b1;
              fail_code = amp_pkg::ErrBlockType;
              fail_off  = abs_i;
            end
          endcase
        end else if (in_end_i) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end
      end
      // Stored block: skip to the byte boundary (the rest of the byte is in the buffer)
      StSalign: begin
        adv_o   = (abs_i[2:0] != 3'd0) ? 8'(pad_bits) : 8'd0;
        state_d = StSlen;
      end
      // LEN and NLEN
      StSlen: begin
        if (avail_i >= AvailW'(32)) begin
          if (win_i[15:0] != ~win_i[31:16]) begin
            fail      = 1'b1;
            fail_code = amp_pkg::ErrStoredLen;
            fail_off  = abs_i;
          end else begin
            adv_o   = 8'd32;
            srem_d  = win_i[15:0];
            state_d = StScopy;
          end
        end else if (in_end_i) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end
      end
      // Stored data to the copy engine
      StScopy: begin
        if (srem_q == 16'd0) begin
          state_d = bfinal_q ? StTdrain : StBhdr;
          bnd_set = !bfinal_q;
        end else if (room_i == 32'd0 && avail_bytes != '0) begin
          // Out of room with a byte still to write (a source that ends first is INPUT_END)
          fail      = 1'b1;
          fail_code = amp_pkg::ErrOutOverflow;
          fail_off  = abs_i;
        end else if (s_n != 5'd0) begin
          if (cmd_room_i) begin
            chunk_valid_o = 1'b1;
            adv_o         = {s_n, 3'b000};
            srem_d        = srem_q - 16'(s_n);
          end
        end else if (in_end_i) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end
      end
      // Dynamic block header: HLIT, HDIST, HCLEN, code lengths, code checks
      StDyn: begin
        if (dyn_err_i) begin
          fail      = 1'b1;
          fail_code = dyn_err_code_i;
          fail_off  = dyn_err_off_i;
        end else if (dyn_done_i) begin
          fill_start_o = 1'b1;
          state_d      = StFill;
        end
      end
      // Codes into the tables; on a restore, then the skip to the resume point
      StFill: begin
        if (fill_done_i) begin
          state_d = StDecStart;
          if (rs_pend_q) begin
            rs_pend_d = 1'b0;
            rs_tail   = 1'b1;
            state_d   = StRestore;
          end
        end
      end
      // Decode loop start
      StDecStart: begin
        dec_start_o = 1'b1;
        state_d     = StDec;
      end
      // Decode until the end of block or an error, and the token stages drained
      StDec: begin
        if (!dec_busy_i) begin
          if (dec_err_i) begin
            fail      = 1'b1;
            fail_code = dec_err_code_i;
            fail_off  = dec_err_off_i;
          end else if (dec_eob_i) begin
            state_d = bfinal_q ? StTdrain : StBhdr;
            bnd_set = !bfinal_q;
          end
        end
      end
      // Trailer: every command through the copy engine, checksum final
      StTdrain: begin
        if (drained && settle_q == 2'd3) begin
          state_d = (desc_q.format == amp_pkg::FmtRaw) ? StFinish : StTalign;
          if (desc_q.format == amp_pkg::FmtRaw) begin
            consumed_en = 1'b1;
            consumed_d  = (abs_i + 32'd7) >> 3;
          end
        end
      end
      // Trailer starts at a byte boundary
      StTalign: begin
        adv_o   = (abs_i[2:0] != 3'd0) ? 8'(pad_bits) : 8'd0;
        state_d = StTrail1;
      end
      // Adler-32 (zlib, big-endian) or CRC-32 (gzip, little-endian)
      StTrail1: begin
        if (avail_i >= AvailW'(32)) begin
          adv_o = 8'd32;
          if ((desc_q.format == amp_pkg::FmtZlib) ? (adler_be != adler_i) :
              (win_i[31:0] != crc_i)) begin
            fail      = 1'b1;
            fail_code = amp_pkg::ErrDataCheck;
            fail_off  = abs_i;
          end else if (desc_q.format == amp_pkg::FmtZlib) begin
            consumed_en = 1'b1;
            consumed_d  = (abs_i >> 3) + 32'd4;
            state_d     = StFinish;
          end else begin
            state_d = StTrail2;
          end
        end else if (in_end_i) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end
      end
      // gzip ISIZE
      StTrail2: begin
        if (avail_i >= AvailW'(32)) begin
          adv_o = 8'd32;
          if (win_i[31:0] != total_base + produced_i) begin
            fail      = 1'b1;
            fail_code = amp_pkg::ErrLengthCheck;
            fail_off  = abs_i;
          end else begin
            consumed_en = 1'b1;
            consumed_d  = (abs_i >> 3) + 32'd4;
            state_d     = StFinish;
          end
        end else if (in_end_i) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end
      end
      // End marker to the copy engine after the commands already queued
      StFinish: begin
        dec_stop_o = 1'b1;
        if (cmd_room_i) begin
          end_o   = 1'b1;
          state_d = StWdone;
        end
      end
      // Write done (immediate when nothing was written); a stateful job then writes its
      // record (not after CTX_INVALID or an abort)
      StWdone: begin
        if (copy_done_i) state_d = (stateful && !ctx_bad && !aborted) ? StSaveGo : StRdDrain;
      end
      // Open record when the source ended inside the stream and the tail fits; closed record
      // otherwise
      StSaveGo: begin
        if (!ck_busy_i) begin
          save_start_o = 1'b1;
          state_d      = StSaveWait;
          if (save_pend && !tail_fits_i) begin
            late_err  = 1'b1;
            late_code = amp_pkg::ErrUnsupported;
          end
        end
      end
      StSaveWait: begin
        if (save_done_i) begin
          state_d = StRdDrain;
          if (save_err_i != amp_pkg::ErrNone) begin
            late_err  = 1'b1;
            late_code = save_err_i;
          end
        end
      end
      // Bytes of the range that were not needed: cancel and wait for the DMA's idle
      StRdDrain: begin
        if (!rd_issued_q || (abort_sent_q && rd_idle_i) || (src_end && rd_idle_i)) begin
          state_d = StCkWait;
        end
      end
      // Checksum of the bytes produced
      StCkWait: begin
        if (!ck_busy_i && settle_q == 2'd3) state_d = StReport;
      end
      // Result to the dispatcher
      StReport: begin
        if (done_ready_i) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
    // Read errors, aborts and destination write errors end the job from any running state.
    // Every other error comes from a branch of the case above that starts nothing, so only
    // these gate the starts and the stored chunk (the window compares of the other errors stay
    // off those paths). A write error ends the decoding as soon as the write DMA reports it;
    // its code (SLVERR or DECERR) is the write done's (amp_inf_job_result).
    if (job_run && state_q != StCheck && rd_err_i != 2'b00) begin
      fail      = 1'b1;
      fail_code = (rd_err_i == amp_pkg::RespDecerr) ? amp_pkg::ErrRdDecerr : amp_pkg::ErrRdSlverr;
      fail_off  = '0;
    end else if (job_run && abort_i) begin
      fail      = 1'b1;
      fail_code = amp_pkg::ErrAborted;
      fail_off  = '0;
    end else if (job_run && state_q != StCheck && wr_err_i) begin
      fail      = 1'b1;
      fail_code = amp_pkg::ErrWrSlverr;
      fail_off  = '0;
    end
    if (job_run && (rd_err_i != 2'b00 || abort_i || wr_err_i) && state_q != StCheck) begin
      adv_o         = 8'd0;
      chunk_valid_o = 1'b0;
      fill_start_o  = 1'b0;
      dyn_start_o   = 1'b0;
    end
    // A first or middle job whose source ends inside the stream saves the record instead
    // (not while a restore is still rebuilding the state)
    save_now = fail && (fail_code == amp_pkg::ErrInputEnd) && save_ok && !rs_pend_q &&
               (state_q != StCheck);
    if (fail) begin
      state_d = StFinish;
      if (fail_code == amp_pkg::ErrInputEnd) fail_off = {desc_q.src_len[28:0], 3'b000};
    end
  end

  // Window bits above the 32-bit fields, and descriptor fields other units use
  logic unused_fields;
  assign unused_fields = ^{win_i[WinW-1:32], desc_q};

  assign chunk_bytes_o = (state_q == StRestore) ? rs_hist_bytes : CopyCntW'(s_n);
  assign chunk_data_o = bytes_i;
  assign rd_run_o = job_run;
  // The frame walk moves only in its state, with no read error, abort or write error this cycle
  assign zs_run_o = (state_q == StZstd) && (rd_err_i == 2'b00) && !abort_i && !wr_err_i;
  // While the job's reads drain, beats are taken and dropped, so that a chunk request still
  // waiting for the read DMA is taken (the DMA frees IDs only as beats leave it) before the
  // cancel
  assign rd_sink_o = (state_q == StRdDrain);
  // The cancel waits for a chunk request still waiting for the read DMA
  assign rd_abort_o    = (state_q == StRdDrain) && rd_issued_q && !src_end && !abort_sent_q &&
      !rd_req_pend_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // Owner of the bit buffer's advance in the next cycle, from the next state: the lane selects
  // that unit's advance (a registered one-hot select instead of an OR of every unit's)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      adv_owner_o <= AdvOwners'(1) << AdvByCtrl;
    end else begin
      unique case (state_d)
        StHdr:   adv_owner_o <= AdvOwners'(1) << AdvByHdr;
        StDyn:   adv_owner_o <= AdvOwners'(1) << AdvByDyn;
        StDec:   adv_owner_o <= AdvOwners'(1) << AdvByDec;
        StZstd:  adv_owner_o <= AdvOwners'(1) << AdvByZstd;
        default: adv_owner_o <= AdvOwners'(1) << AdvByCtrl;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && job_valid_i) desc_q <= job_desc_i;
  end

  always_ff @(posedge clk_i) begin
    if (job_run) begin
      bfinal_q <= bfinal_d;
      srem_q   <= srem_d;
    end
  end

  // The tables keep the fixed code across blocks and jobs until another fill starts (a fill
  // that a job's end stops leaves them undefined: the flag was cleared at its start)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fixed_loaded_q <= 1'b0;
      fill_fixed_q   <= 1'b0;
    end else if (fill_start_o) begin
      fixed_loaded_q <= 1'b0;
      fill_fixed_q   <= fill_fixed_o;
    end else if (fill_done_i && state_q == StFill) begin
      fixed_loaded_q <= fill_fixed_q;
    end
  end

  // Settle count: the drain conditions must hold for three cycles (checksum pipeline entry)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!(state_q == StTdrain && drained) && !(state_q == StCkWait && !ck_busy_i)) begin
      settle_q <= '0;
    end else if (settle_q != 2'd3) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_q == StIdle) begin
      rd_issued_q  <= 1'b0;
      abort_sent_q <= 1'b0;
    end else begin
      if (rd_req_valid_o && rd_req_ready_i) rd_issued_q <= 1'b1;
      if (rd_abort_o) abort_sent_q <= 1'b1;
    end
  end

  // A restore still rebuilding the lane's state (its tables, the skip to the resume point)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || state_q == StCheck) begin
      rs_pend_q <= 1'b0;
    end else begin
      rs_pend_q <= rs_pend_d;
    end
  end

  // Stateful-job state: save decision and resume point, flags, the stream's output before
  // this job
  amp_inf_save_point u_save_point (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (state_q == StCheck),
      .fail_i        (fail),
      .fail_code_i   (fail_code),
      .save_now_i    (save_now),
      .err_i         (err_q),
      .at_block_i    (state_q == StBhdr),
      .at_header_i   (state_q == StHdr),
      .at_stored_i   (state_q == StScopy),
      .at_decode_i   (state_q == StDec),
      .at_check_i    (state_q == StTrail1),
      .at_isize_i    (state_q == StTrail2),
      .dynamic_i     (btype_dyn_q),
      .hdr_start_i   (hdr_start_o),
      .abs_i         (abs_i),
      .dec_off_i     (dec_err_off_i),
      .rec_load_i    (state_q == StRestore && rs_chk_ok),
      .rec_total_i   (rec_total_i),
      .dyn_done_i    ((state_q == StDyn) && dyn_done_i && !dyn_err_i),
      .restore_i     (restore),
      .src_len_i     (desc_q.src_len),
      .produced_i    (produced_i),
      .tail_fits_i   (tail_fits_i),
      .wr_ok_i       (wr_ok),
      .save_pend_o   (save_pend),
      .ctx_bad_o     (ctx_bad),
      .aborted_o     (aborted),
      .total_base_o  (total_base),
      .dyn_end_o     (dyn_end_o),
      .save_open_o   (save_open_o),
      .sv_resume_o   (sv_resume_o),
      .sv_rp_o       (sv_rp_o),
      .sv_end_bytes_o(sv_end_bytes_o),
      .sv_total_o    (sv_total_o)
  );

  always_ff @(posedge clk_i) begin
    if (job_run) begin
      btype_dyn_q <= btype_dyn_d;
    end
  end

  assign sv_bfinal_o = bfinal_q;
  assign sv_srem_o   = srem_q;

  // First error, bytes consumed and written, result record
  amp_inf_job_result u_result (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_idle_i   (state_q == StIdle),
      .restore_i    (restore),
      .zstd_i       (zstd),
      .format_i     (desc_q.format),
      .src_len_i    (desc_q.src_len),
      .fail_i       (fail),
      .save_now_i   (save_now),
      .fail_code_i  (fail_code),
      .fail_off_i   (fail_off),
      .late_err_i   (late_err),
      .late_code_i  (late_code),
      .consumed_en_i(consumed_en),
      .consumed_i   (consumed_d),
      .wr_done_i    (state_q == StWdone && copy_done_i),
      .wr_err_i     (copy_done_err_i),
      .wr_bytes_i   (copy_done_bytes_i),
      .save_pend_i  (save_pend),
      .crc_i        (crc_i),
      .adler_i      (adler_i),
      .snap_i       (snap_i),
      .zs_checksum_i(zs_checksum_i),
      .zs_wr_ck_i   (zs_wr_ck_i),
      .err_o        (err_q),
      .wr_ok_o      (wr_ok),
      .result_o     (result_o)
  );

  assign done_valid_o = (state_q == StReport);
  assign busy_o       = (state_q != StIdle);

endmodule
