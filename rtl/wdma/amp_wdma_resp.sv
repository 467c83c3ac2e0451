// amp_wdma_resp: write-response tracking and done reports of one write requester.
// Function: counts the bursts issued for the open command; at its end the count enters the
//   record FIFO. B responses of the requester (its own AXI ID, so they return in issue order)
//   are counted; when the count equals the head record's, the command is done: the first
//   error response of its bursts, the overflow flag and the kept bytes from the result FIFO
//   make the done report, which waits in a 4-entry FIFO for done_ready; after an error
//   response the bytes reported are those before the first failed burst. A B error is passed
//   to the packer with the number of the command it belongs to. Commands accepted and not yet
//   reported are held at 4 by a credit counter (cmd_room_o). The beats of each burst wait in
//   a FIFO for its B (in issue order): ack_beats_o counts the beats answered OKAY since the
//   last command was accepted, up to the first error response, which sets ack_err_o.
// Latency: done enters the done FIFO in the cycle after the command's last B is registered
//   and is visible one cycle later.
// Handshakes: done_* valid/ready; iss_*, b_* and cmd_fire_i are single-cycle events.
module amp_wdma_resp #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataBytes = amp_cfg_pkg::axi_data_w(Config) / 8,
    localparam int unsigned OffW = $clog2(DataBytes),
    localparam int unsigned LenW = 32,
    localparam int unsigned SeqW = 3,
    localparam int unsigned BurstLenW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats)
) (
    // Clock and synchronous active-low reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Command accepted; room for another command
    input  logic                              cmd_fire_i,
    output logic                              cmd_room_o,
    // Issue events: a burst granted, the end of the command (with or after its last burst)
    input  logic                              iss_burst_i,
    input  logic              [BurstLenW-1:0] iss_nbm1_i,
    input  logic                              iss_end_i,
    output logic                              rec_room_o,
    // Command results from the packer
    input  logic                              res_valid_i,
    output logic                              res_ready_o,
    input  logic              [     LenW-1:0] res_bytes_i,
    input  logic              [     OffW-1:0] res_off_i,
    input  logic                              res_ovf_i,
    // B response for this requester
    input  logic                              b_valid_i,
    input  logic              [          1:0] b_resp_i,
    // Write error for the packer
    output logic                              err_drop_o,
    output logic              [     SeqW-1:0] err_seq_o,
    // Done reports
    output logic                              done_valid_o,
    input  logic                              done_ready_i,
    output amp_pkg::amp_err_e                 done_err_o,
    output logic              [     LenW-1:0] done_bytes_o,
    // Beats of the open command answered OKAY before its first error response; that error
    output logic              [     LenW-1:0] ack_beats_o,
    output logic                              ack_err_o
);

  // Bursts of one command: at most one per beat of a 2**32-byte capacity, plus one.
  localparam int unsigned NbW = LenW - OffW + 1;
  localparam int unsigned CmdsInFlight = amp_pkg::WrCmdsInFlight;
  localparam int unsigned DoneW = 8 + LenW;
  // Bursts of this requester awaiting B: at most the DMA's outstanding writes
  localparam int unsigned MaxOut = amp_cfg_pkg::max_wr_outstanding(Config);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_wdma_resp: unknown Config");
  end

  logic              [                   NbW-1:0] iss_cnt_q;
  logic              [                   NbW-1:0] iss_cnt_d;
  logic              [                   NbW-1:0] rec_nb;
  logic                                           rec_valid;
  logic              [                   NbW-1:0] rec_head;
  logic                                           rec_pop;
  logic              [                   NbW-1:0] b_cnt_q;
  logic              [                   NbW-1:0] b_cnt_d;
  logic              [                       1:0] b_err_q;
  logic              [                       1:0] b_err_d;
  logic                                           b_bad;
  logic                                           done_now;
  logic                                           df_wr_ready;
  logic              [                 DoneW-1:0] df_wr_data;
  logic              [                 DoneW-1:0] df_rd_data;
  amp_pkg::amp_err_e                              done_code;
  logic              [                  SeqW-1:0] done_seq_q;
  logic              [$clog2(CmdsInFlight+1)-1:0] rec_level;
  logic                                           unused_rec_wr_ready;
  logic              [$clog2(CmdsInFlight+1)-1:0] unused_df_level;
  logic              [$clog2(CmdsInFlight+1)-1:0] unused_crd_count;
  logic              [             BurstLenW-1:0] ack_nbm1;
  logic                                           unused_ack_wr_ready;
  logic                                           unused_ack_valid;
  logic              [      $clog2(MaxOut+1)-1:0] unused_ack_level;
  logic              [                  LenW-1:0] ack_q;
  logic                                           ack_err_q;
  logic              [                  LenW-1:0] ack_n;
  logic              [                  LenW-1:0] good_q;
  logic              [                  LenW-1:0] good_d;
  logic              [                  LenW-1:0] done_bytes;

  amp_credit_cnt #(
      .MaxCredits(CmdsInFlight)
  ) u_cmd_crd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (cmd_fire_i),
      .give_i (done_valid_o && done_ready_i),
      .avail_o(cmd_room_o),
      .count_o(unused_crd_count)
  );

  // Bursts issued for the open command
  always_comb begin
    rec_nb    = iss_cnt_q + NbW'(iss_burst_i);
    iss_cnt_d = iss_end_i ? '0 : rec_nb;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      iss_cnt_q <= '0;
    end else if (iss_burst_i || iss_end_i) begin
      iss_cnt_q <= iss_cnt_d;
    end
  end

  amp_fifo_sync #(
      .Width(NbW),
      .Depth(CmdsInFlight)
  ) u_rec_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(iss_end_i),
      .wr_ready_o(unused_rec_wr_ready),
      .wr_data_i (rec_nb),
      .rd_valid_o(rec_valid),
      .rd_ready_i(rec_pop),
      .rd_data_o (rec_head),
      .level_o   (rec_level)
  );

  // Room from the registered level: the grant that writes a record then never depends on this
  // cycle's read. Records never outnumber the commands in flight, so the FIFO does not fill.
  assign rec_room_o = (rec_level != ($clog2(CmdsInFlight + 1))'(CmdsInFlight));

  // A command is done when all its B have been counted. A B in that same cycle belongs to the
  // next command (its bursts were issued after this command's record).
  always_comb begin
    b_bad = b_valid_i && ((b_resp_i == amp_pkg::RespSlverr) || (b_resp_i == amp_pkg::RespDecerr));
    done_now = rec_valid && res_valid_i && (b_cnt_q == rec_head) && df_wr_ready;
    rec_pop = done_now;
    res_ready_o = done_now;
  end

  always_comb begin
    if (done_now) begin
      b_cnt_d = NbW'(b_valid_i);
      b_err_d = b_bad ? b_resp_i : amp_pkg::RespOkay;
    end else begin
      b_cnt_d = b_cnt_q + NbW'(b_valid_i);
      b_err_d = (b_bad && (b_err_q == amp_pkg::RespOkay)) ? b_resp_i : b_err_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_cnt_q <= '0;
      b_err_q <= amp_pkg::RespOkay;
    end else begin
      b_cnt_q <= b_cnt_d;
      b_err_q <= b_err_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_seq_q <= '0;
    end else if (done_now) begin
      done_seq_q <= done_seq_q + SeqW'(1);
    end
  end

  always_comb begin
    err_drop_o = b_bad;
    err_seq_o  = done_now ? done_seq_q + SeqW'(1) : done_seq_q;
  end

  // Error code: write error first, then overflow
  always_comb begin
    if (b_err_q == amp_pkg::RespSlverr) begin
      done_code = amp_pkg::ErrWrSlverr;
    end else if (b_err_q == amp_pkg::RespDecerr) begin
      done_code = amp_pkg::ErrWrDecerr;
    end else if (res_ovf_i) begin
      done_code = amp_pkg::ErrOutOverflow;
    end else begin
      done_code = amp_pkg::ErrNone;
    end
    df_wr_data = {done_code, done_bytes};
  end

  amp_fifo_sync #(
      .Width(DoneW),
      .Depth(CmdsInFlight)
  ) u_done_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(done_now),
      .wr_ready_o(df_wr_ready),
      .wr_data_i (df_wr_data),
      .rd_valid_o(done_valid_o),
      .rd_ready_i(done_ready_i),
      .rd_data_o (df_rd_data),
      .level_o   (unused_df_level)
  );

  // Acknowledged beats: each burst's beat count leaves the FIFO with its B (B of this
  // requester return in issue order, and never outnumber the bursts issued)
  amp_fifo_sync #(
      .Width(BurstLenW),
      .Depth(MaxOut)
  ) u_ack_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(iss_burst_i),
      .wr_ready_o(unused_ack_wr_ready),
      .wr_data_i (iss_nbm1_i),
      .rd_valid_o(unused_ack_valid),
      .rd_ready_i(b_valid_i),
      .rd_data_o (ack_nbm1),
      .level_o   (unused_ack_level)
  );

  assign ack_n = LenW'(ack_nbm1) + LenW'(1);

  // The open command's count stops at its first error response: the destination past it is
  // not known to hold the stream
  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmd_fire_i) begin
      ack_q     <= '0;
      ack_err_q <= 1'b0;
    end else if (b_valid_i && !ack_err_q) begin
      if (b_bad) begin
        ack_err_q <= 1'b1;
      end else begin
        ack_q <= ack_q + ack_n;
      end
    end
  end

  assign ack_beats_o = ack_q;
  assign ack_err_o   = ack_err_q;

  // Beats of the head command's bursts answered OKAY before its first error response (a B in
  // the cycle the command is done belongs to the next one, as for b_cnt_d)
  always_comb begin
    if (done_now) begin
      good_d = (b_valid_i && !b_bad) ? ack_n : '0;
    end else if (b_valid_i && !b_bad && b_err_q == amp_pkg::RespOkay) begin
      good_d = good_q + ack_n;
    end else begin
      good_d = good_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      good_q <= '0;
    end else begin
      good_q <= good_d;
    end
  end

  // Bytes reported: after an error response those before the first failed burst. Every burst
  // before it ends at an 8-beat aligned block and holds whole beats, the first from the
  // destination's byte offset in its beat: good_q beats less that offset.
  always_comb begin
    if (b_err_q == amp_pkg::RespOkay) begin
      done_bytes = res_bytes_i;
    end else if (good_q == '0) begin
      done_bytes = '0;
    end else begin
      done_bytes = (good_q << OffW) - LenW'(res_off_i);
    end
  end

  always_comb begin
    done_err_o   = amp_pkg::amp_err_e'(df_rd_data[DoneW-1-:8]);
    done_bytes_o = df_rd_data[LenW-1:0];
  end

endmodule
