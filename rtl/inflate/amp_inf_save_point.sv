// amp_inf_save_point: stateful-job state of an inflate lane's controller.
// Function: for a job whose source ends inside the stream (a first or middle job), keeps the
//   resume point and its kind at the failing cycle (the save decision: the start of the unit
//   the source does not complete, doc/descriptors.rst) and gives the record's fields to
//   amp_inf_ctx; keeps the job's flags that steer its end (record invalid, aborted),
//   the stream's output count before this job (from a restored record) and the end of a
//   dynamic header (for the replay capture). doc/units/inflate_lane.rst, "Stateful jobs".
// Latency: every output is a register, or a register plus the output count.
// Handshakes: none; clear_i (the job's start) resets the flags.
module amp_inf_save_point (
    // Clock and synchronous active-low reset
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Job start
    input  logic                     clear_i,
    // Failure this cycle, the save decision, the error already kept
    input  logic                     fail_i,
    input  amp_pkg::amp_err_e        fail_code_i,
    input  logic                     save_now_i,
    input  logic                     err_i,
    // The controller's state: block header, stream header, stored data, decode loop, trailer
    // check field, gzip ISIZE; the block is dynamic; header parser start
    input  logic                     at_block_i,
    input  logic                     at_header_i,
    input  logic                     at_stored_i,
    input  logic                     at_decode_i,
    input  logic                     at_check_i,
    input  logic                     at_isize_i,
    input  logic                     dynamic_i,
    input  logic                     hdr_start_i,
    // Bit position, offset of the decode loop's error
    input  logic              [31:0] abs_i,
    input  logic              [31:0] dec_off_i,
    // Restored record checked (its output count), dynamic header done
    input  logic                     rec_load_i,
    input  logic              [31:0] rec_total_i,
    input  logic                     dyn_done_i,
    // Record fields of the save
    input  logic                     restore_i,
    input  logic              [31:0] src_len_i,
    input  logic              [31:0] produced_i,
    input  logic                     tail_fits_i,
    input  logic                     wr_ok_i,
    // Flags and fields
    output logic                     save_pend_o,
    output logic                     ctx_bad_o,
    output logic                     aborted_o,
    output logic              [31:0] total_base_o,
    output logic                     dyn_end_o,
    output logic                     save_open_o,
    output logic              [ 2:0] sv_resume_o,
    output logic              [31:0] sv_rp_o,
    output logic              [31:0] sv_end_bytes_o,
    output logic              [31:0] sv_total_o
);

  localparam logic [31:0] RecordBytes = 32'(amp_inf_pkg::CtxRecordBytes);

  logic        save_pend_q;
  logic        ctx_bad_q;
  logic        aborted_q;
  logic [31:0] total_base_q;
  logic        dyn_done_q;
  logic [ 2:0] sv_resume_q;
  logic [31:0] sv_rp_q;
  logic [31:0] rp_hdr_q;
  logic [31:0] bh_abs_q;
  logic [ 2:0] resume_now;
  logic [31:0] rp_now;

  // Resume point of this cycle's state: the stream header's start, the block header's start
  // (also after a block's end), the stored byte, the decode loop's symbol (its error offset
  // is the failing symbol's), the trailer field
  always_comb begin
    resume_now = amp_inf_pkg::ResumeBlock;
    rp_now     = bh_abs_q;
    if (at_block_i) begin
      rp_now = abs_i;
    end else if (at_header_i) begin
      resume_now = amp_inf_pkg::ResumeHeader;
      rp_now     = rp_hdr_q;
    end else if (at_stored_i) begin
      resume_now = amp_inf_pkg::ResumeStored;
      rp_now     = abs_i;
    end else if (at_decode_i) begin
      resume_now = dynamic_i ? amp_inf_pkg::ResumeDynamic : amp_inf_pkg::ResumeFixed;
      rp_now     = dec_off_i;
    end else if (at_check_i) begin
      resume_now = amp_inf_pkg::ResumeTrailer;
      rp_now     = abs_i;
    end else if (at_isize_i) begin
      resume_now = amp_inf_pkg::ResumeTrailer;
      rp_now     = abs_i - 32'd32;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_start_i) rp_hdr_q <= abs_i;
    if (at_block_i) bh_abs_q <= abs_i;
  end

  // Flags: a save decided, the record invalid, the job aborted; the stream's output before
  // this job; a dynamic header ended (one cycle)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      save_pend_q  <= 1'b0;
      ctx_bad_q    <= 1'b0;
      aborted_q    <= 1'b0;
      total_base_q <= '0;
      dyn_done_q   <= 1'b0;
    end else begin
      dyn_done_q <= dyn_done_i;
      if (save_now_i && !err_i) save_pend_q <= 1'b1;
      if (fail_i && !save_now_i && !err_i && fail_code_i == amp_pkg::ErrCtxInvalid) begin
        ctx_bad_q <= 1'b1;
      end
      if (fail_i && fail_code_i == amp_pkg::ErrAborted) aborted_q <= 1'b1;
      if (rec_load_i) total_base_q <= rec_total_i;
    end
  end

  // The resume point of the save
  always_ff @(posedge clk_i) begin
    if (save_now_i && !err_i) begin
      sv_resume_q <= resume_now;
      sv_rp_q     <= rp_now;
    end
  end

  assign save_pend_o    = save_pend_q;
  assign ctx_bad_o      = ctx_bad_q;
  assign aborted_o      = aborted_q;
  assign total_base_o   = total_base_q;
  assign dyn_end_o      = dyn_done_q;
  assign save_open_o    = save_pend_q && tail_fits_i && !err_i && wr_ok_i;
  assign sv_resume_o    = sv_resume_q;
  assign sv_rp_o        = sv_rp_q;
  assign sv_end_bytes_o = (restore_i ? RecordBytes : 32'd0) + src_len_i;
  assign sv_total_o     = total_base_q + produced_i;

endmodule
