// amp_inf_restore: restore sequence of a middle or last stateful job in an inflate lane.
// Function: reads the context record in front of the job's source from the bit buffer: the
//   header (eight 64-bit words to amp_inf_ctx), its check, the skip to the valid history, the
//   history as history-only literal commands (up to 16 bytes a cycle), then the skip to the
//   resume point in the record's tail. For a dynamic block it first skips to the replayed
//   header and hands over (next_o = RsNextReplay) until the tables are built (tail_i); for a
//   fixed block whose tables do not hold the fixed code it asks for the fixed fill first.
//   doc/units/inflate_lane.rst, "Stateful jobs".
// Latency: 8 header cycles, 1 check cycle, skips of up to 128 bits a cycle (a down-counter of
//   the bits left, loaded with the target's distance from the pointer when the skip is set),
//   one history command a cycle while the command FIFO has room.
// Handshakes: start_i and tail_i are one-cycle pulses from the lane controller; the unit
//   advances only while run_i (the controller is in its restore state and no read error or
//   abort ends the job); chk_ok_o, done_o and fail_o are one-cycle results; clear_i (job
//   start) returns it to idle.
module amp_inf_restore
  import amp_inf_pkg::*;
#(
    parameter int unsigned AvailW = 10
) (
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Control from the lane controller
    input  logic                            clear_i,
    input  logic                            run_i,
    input  logic                            start_i,
    input  logic                            tail_i,
    input  logic                            fixed_loaded_i,
    // Bit buffer
    input  logic             [  AvailW-1:0] avail_i,
    input  logic             [        31:0] abs_i,
    output logic             [         7:0] adv_o,
    // Record header (amp_inf_ctx): field write, check, fields
    output logic                            fld_we_o,
    input  logic                            rec_ok_i,
    input  logic             [         2:0] rec_resume_i,
    input  logic             [        15:0] rec_tail_bytes_i,
    input  logic             [         7:0] rec_tail_lead_i,
    input  logic             [         7:0] rec_replay_lead_i,
    input  logic             [        16:0] rec_hist_i,
    // History commands to the copy engine (history only), checksum load
    output logic                            hist_valid_o,
    output logic             [CopyCntW-1:0] hist_bytes_o,
    input  logic                            cmd_room_i,
    output logic                            ck_load_o,
    // Results
    output logic                            chk_ok_o,
    output logic                            fail_o,
    output logic                            done_o,
    output amp_inf_rs_next_e                next_o
);

  typedef enum logic [2:0] {
    RsIdle,
    RsFields,
    RsCheck,
    RsSkip,
    RsHload,
    RsTables
  } rs_state_e;

  // Context record (doc/descriptors.rst): size, history end and replay field, in bits
  localparam logic [31:0] RecordBytes = 32'(CtxRecordBytes);
  localparam logic [31:0] HistEndBits = 32'(CtxHistEnd) << 3;
  localparam logic [31:0] ReplayBits = 32'(CtxHistEnd) << 3;

  rs_state_e                     state_q;
  rs_state_e                     state_d;
  logic             [       3:0] fld_cnt_q;
  logic             [      31:0] skip_to_d;
  logic             [      31:0] skip_left_q;
  logic             [      31:0] skip_left_d;
  logic                          skip_behind_q;
  logic                          skip_behind_d;
  logic                          skip_hist_q;
  logic                          skip_hist_d;
  amp_inf_rs_next_e              next_q;
  amp_inf_rs_next_e              next_d;
  logic                          skip_set;
  logic             [      31:0] skip_count;
  logic             [      31:0] tail_abs;
  logic             [      16:0] hleft_q;
  logic             [      16:0] hleft_d;
  logic             [       4:0] h_n;
  logic             [AvailW-4:0] avail_bytes;

  always_comb begin
    avail_bytes = avail_i[AvailW-1:3];
    // Resume point of the tail: the bit offset in the stream where the record's tail starts
    tail_abs    = ((RecordBytes - 32'(rec_tail_bytes_i)) << 3) + 32'(rec_tail_lead_i);
  end

  // History bytes to the copy engine this cycle: up to 16, the rest, the bytes held
  always_comb begin
    logic [16:0] n;
    n = (hleft_q > 17'd16) ? 17'd16 : hleft_q;
    if (17'(avail_bytes) < n) n = 17'(avail_bytes);
    h_n = 5'(n);
  end

  // Where the lane goes on from the resume point
  function automatic amp_inf_rs_next_e resume_next(input logic [2:0] resume);
    unique case (resume)
      ResumeHeader:  return RsNextHeader;
      ResumeStored:  return RsNextStored;
      ResumeFixed:   return RsNextDecode;
      ResumeDynamic: return RsNextDecode;
      ResumeTrailer: return RsNextTrailer;
      default:       return RsNextBlock;
    endcase
  endfunction

  always_comb begin
    state_d      = state_q;
    adv_o        = 8'd0;
    fld_we_o     = 1'b0;
    hist_valid_o = 1'b0;
    ck_load_o    = 1'b0;
    chk_ok_o     = 1'b0;
    fail_o       = 1'b0;
    done_o       = 1'b0;
    skip_set     = 1'b0;
    skip_to_d    = '0;
    skip_count   = skip_left_q;
    skip_hist_d  = skip_hist_q;
    next_d       = next_q;
    hleft_d      = hleft_q;
    unique case (state_q)
      // Waiting for a restore
      RsIdle: begin
        if (start_i) state_d = RsFields;
      end
      // Record header: eight 64-bit words
      RsFields: begin
        if (run_i && avail_i >= AvailW'(64)) begin
          adv_o    = 8'd64;
          fld_we_o = 1'b1;
          if (fld_cnt_q == 4'd7) state_d = RsCheck;
        end
      end
      // Record checks; checksum of the stream so far; skip to the valid history
      RsCheck: begin
        if (run_i) begin
          if (!rec_ok_i) begin
            fail_o = 1'b1;
          end else begin
            ck_load_o   = 1'b1;
            chk_ok_o    = 1'b1;
            hleft_d     = rec_hist_i;
            skip_set    = 1'b1;
            skip_to_d   = HistEndBits - (32'(rec_hist_i) << 3);
            skip_hist_d = 1'b1;
            state_d     = RsSkip;
          end
        end
      end
      // Skip to a bit offset of the record, up to 128 bits a cycle (a record whose fields
      // put it behind the pointer is not decoded)
      RsSkip: begin
        if (run_i) begin
          if (skip_behind_q) begin
            fail_o = 1'b1;
          end else if (skip_left_q == 32'd0) begin
            if (skip_hist_q) begin
              state_d = RsHload;
            end else begin
              done_o  = 1'b1;
              state_d = (next_q == RsNextReplay) ? RsTables : RsIdle;
            end
          end else begin
            adv_o = (skip_left_q > 32'd128) ? 8'd128 : 8'(skip_left_q);
            if (AvailW'(adv_o) > avail_i) adv_o = 8'(avail_i);
            skip_count = skip_left_q - 32'(adv_o);
          end
        end
      end
      // History bytes to the copy engine, then the tables of the block or the tail
      RsHload: begin
        if (run_i) begin
          if (hleft_q == 17'd0) begin
            skip_set    = 1'b1;
            skip_to_d   = tail_abs;
            skip_hist_d = 1'b0;
            next_d      = resume_next(rec_resume_i);
            state_d     = RsSkip;
            if (rec_resume_i == ResumeDynamic) begin
              skip_to_d = ReplayBits + 32'(rec_replay_lead_i);
              next_d    = RsNextReplay;
            end else if (rec_resume_i == ResumeFixed && !fixed_loaded_i) begin
              done_o  = 1'b1;
              next_d  = RsNextFixedFill;
              state_d = RsTables;
            end
          end else if (h_n != 5'd0 && cmd_room_i) begin
            hist_valid_o = 1'b1;
            adv_o        = {h_n, 3'b000};
            hleft_d      = hleft_q - 17'(h_n);
          end
        end
      end
      // The controller builds the tables (replayed dynamic header or fixed code); then the
      // skip to the tail
      RsTables: begin
        if (tail_i) begin
          skip_set    = 1'b1;
          skip_to_d   = tail_abs;
          skip_hist_d = 1'b0;
          next_d      = RsNextDecode;
          state_d     = RsSkip;
        end
      end
      default: state_d = RsIdle;
    endcase
  end

  // The done of a fixed fill request names it in the same cycle
  assign next_o       = (state_q == RsHload) ? next_d : next_q;
  assign hist_bytes_o = CopyCntW'(h_n);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state_q   <= RsIdle;
      fld_cnt_q <= '0;
    end else begin
      state_q <= state_d;
      if (fld_we_o) fld_cnt_q <= fld_cnt_q + 4'd1;
    end
  end

  // Control state (the step after the restore, the skip's end and kind, the history bytes
  // left) is reset; the skip target is loaded before it is used.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skip_hist_q <= 1'b0;
      next_q      <= RsNextBlock;
    end else if (skip_set || (state_q == RsHload && done_o)) begin
      skip_hist_q <= skip_hist_d;
      next_q      <= next_d;
    end
  end

  // Skip: the bits from the pointer to the target, set where the pointer stands still (the
  // check, the history's end, the tables' end: no advance in those cycles), then counted down
  // by the skip's advance; a target behind the pointer fails the record
  always_comb begin
    if (skip_set) begin
      {skip_behind_d, skip_left_d} = {1'b0, skip_to_d} - {1'b0, abs_i};
    end else begin
      skip_behind_d = skip_behind_q;
      skip_left_d   = skip_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skip_behind_q <= 1'b0;
      skip_left_q   <= '0;
    end else if (run_i || skip_set) begin
      skip_behind_q <= skip_behind_d;
      skip_left_q   <= skip_left_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hleft_q <= '0;
    end else if (run_i) begin
      hleft_q <= hleft_d;
    end
  end

endmodule
