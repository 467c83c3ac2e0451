// amp_feeder: source reader of one compression lane (doc/units/segment_scheduler.rst).
// Function: for each segment command, requests the priming range [src, src + P) (not for
//   stored segments) and the segment range [src + P, src + P + S) from the read DMA, appends
//   the returned beats back to back in a byte accumulator of 2 * DataW/8 bytes and sends them
//   on as lane beats of W bytes: to the match-search lane (user[0] set on a beat that holds a
//   priming byte), or, for a stored segment, as literal tokens to the token buffer. The
//   lane beats' segment bytes also go to the CRC-32/Adler-32 unit, which takes W bytes a
//   cycle (the lane's rate, not the read DMA's). The beat that holds the last
//   byte has `last`; an empty segment, or one ended by abort_i or a read error, ends with a
//   last beat of 0 or more bytes. On abort_i or a read error the feeder pulses rd.abort and
//   waits for rd.idle before it ends the lane input.
// Latency: a read beat's bytes leave on the lane port from the next cycle on.
// Throughput: W bytes a cycle; a read beat is taken while the accumulator holds at most
//   DataW/8 bytes.
// Handshakes: seg (amp_seg_if), rd (amp_rd_if), strm (amp_strm_if) and lit (amp_tok_if) are
//   AXI-style. abort_i is a level (held by the scheduler until the job completes). done_o is
//   a level from the end of the segment until the next command, with the checksums final.
module amp_feeder #(
    parameter  int unsigned Config     = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W          = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned DataW      = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned LaneBytesW = $clog2(W + 1),
    localparam int unsigned InBytesW   = $clog2(W * amp_pkg::MatchLenMax + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Segment command (amp_seg_if) and abort
           amp_seg_if.dst             seg,
    input  logic                      abort_i,
    // Read-DMA requester (amp_rd_if, DataW bits): request, data return, cancellation
           amp_rd_if.requester        rd,
    // Lane bytes to the match-search lane (amp_strm_if, W bytes, user[0]: priming)
           amp_strm_if.src            strm,
    // Literal tokens of a stored segment (amp_tok_if, W tokens)
           amp_tok_if.src             lit,
    // Segment status
    output logic                      done_o,
    output amp_pkg::amp_err_e         done_err_o,
    output logic               [31:0] crc_o,
    output logic               [31:0] adler_o,
    output logic               [31:0] bytes_o,
    output logic                      busy_o
);

  import amp_pkg::*;

  localparam int unsigned DB = DataW / 8;
  localparam int unsigned AccBytes = 2 * DB;
  localparam int unsigned FillW = $clog2(AccBytes + 1);
  localparam int unsigned DbW = $clog2(DB + 1);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_feeder: unknown Config");
  end
  if ((DB % W) != 0) begin : gen_check_width
    $fatal(1, "amp_feeder: the AXI data width must be a multiple of the lane width");
  end

  typedef enum logic [2:0] {
    FdIdle,
    FdReq,
    FdData,
    FdCancel,
    FdWaitIdle,
    FdTail,
    FdCheck
  } amp_fd_state_e;

  amp_fd_state_e                  state_q;
  amp_fd_state_e                  state_d;
  amp_seg_t                       seg_q;
  logic                           stored_q;
  logic                           need_prime_q;
  logic                           need_seg_q;
  logic                           need_prime_d;
  logic                           need_seg_d;
  logic          [           1:0] ranges_q;
  logic          [           1:0] ranges_d;
  logic                           prime_open_q;
  logic                           prime_open_d;
  amp_err_e                       err_q;
  amp_err_e                       err_d;
  logic                           done_q;
  logic                           done_d;
  logic                           last_sent_q;
  logic          [          31:0] pos_q;
  logic          [          31:0] bytes_q;
  logic                           seg_fire;
  logic                           rsp_fire;
  logic                           rsp_bad;
  logic                           rsp_take;
  logic                           out_valid;
  logic                           out_ready;
  logic                           out_fire;
  logic                           out_last;
  logic          [LaneBytesW-1:0] out_bytes;
  logic                           ck_busy;
  // Checksum input: the lane beat without its priming bytes
  logic          [          15:0] prime_left_q;
  logic          [LaneBytesW-1:0] ck_skip;
  logic          [LaneBytesW-1:0] ck_bytes;
  logic          [       W*8-1:0] ck_data;
  logic                           rsp_space;

  // Accumulator
  logic          [AccBytes*8-1:0] acc_q;
  logic          [AccBytes*8-1:0] acc_d;
  logic          [AccBytes*8-1:0] acc_shift;
  logic          [     DataW-1:0] rsp_masked;
  logic          [     FillW-1:0] fill_q;
  logic          [     FillW-1:0] fill_d;
  logic          [     FillW-1:0] fill_shift;
  logic                           in_done;

  always_comb begin
    seg_fire  = seg.valid && seg.ready;
    rsp_fire  = rd.rsp_valid && rd.rsp_ready;
    rsp_bad   = (rd.rsp_err != RespOkay);
    rsp_take  = rsp_fire && !rsp_bad && (state_q == FdReq || state_q == FdData);
    rsp_space = (fill_q <= FillW'(DB));
    in_done   = (state_q == FdTail);
  end

  // Requests: the priming range first, then the segment range.
  always_comb begin
    rd.req_valid = (state_q == FdReq) && (need_prime_q || need_seg_q);
    rd.req_addr  = need_prime_q ? seg_q.src_addr[amp_cfg_pkg::AxiAddrW-1:0] :
                                  seg_q.src_addr[amp_cfg_pkg::AxiAddrW-1:0] +
                                  amp_cfg_pkg::AxiAddrW'(seg_q.prime_len);
    rd.req_len = need_prime_q ? 32'(seg_q.prime_len) : seg_q.seg_len;
    rd.rsp_ready = ((state_q == FdReq || state_q == FdData) && rsp_space) ||
                   (state_q == FdCancel) || (state_q == FdWaitIdle);
    rd.abort = (state_q == FdCancel);
  end

  // Segment FSM.
  always_comb begin
    state_d      = state_q;
    need_prime_d = need_prime_q;
    need_seg_d   = need_seg_q;
    ranges_d     = ranges_q;
    prime_open_d = prime_open_q;
    err_d        = err_q;
    done_d       = done_q;
    seg.ready    = (state_q == FdIdle);
    if (rd.req_valid && rd.req_ready) begin
      ranges_d = ranges_d + 2'd1;
      if (need_prime_q) begin
        need_prime_d = 1'b0;
        prime_open_d = 1'b1;
      end else begin
        need_seg_d = 1'b0;
      end
    end
    if (rsp_fire && rd.rsp_last && (state_q == FdReq || state_q == FdData)) begin
      ranges_d     = ranges_d - 2'd1;
      prime_open_d = 1'b0;
    end
    if (rsp_fire && rsp_bad && (err_q == ErrNone)) begin
      err_d = (rd.rsp_err == RespDecerr) ? ErrRdDecerr : ErrRdSlverr;
    end
    unique case (state_q)
      // Wait for a segment command.
      FdIdle: begin
        if (seg.valid) begin
          need_prime_d = (seg.seg.huff != HuffStored) && (seg.seg.prime_len != '0);
          need_seg_d   = (seg.seg.seg_len != '0);
          ranges_d     = '0;
          prime_open_d = 1'b0;
          err_d        = ErrNone;
          done_d       = 1'b0;
          state_d      = FdReq;
        end
      end
      // Issue the read ranges (a request, once presented, is held until taken).
      FdReq: begin
        if (!need_prime_d && !need_seg_d) state_d = FdData;
      end
      // Receive; leave on abort or a read error, or when every range has ended.
      FdData: begin
        if (abort_i || (err_d != ErrNone)) begin
          state_d = FdCancel;
        end else if (ranges_d == '0) begin
          state_d = FdTail;
        end
      end
      // Cancel the ranges still queued or in flight.
      FdCancel: begin
        state_d = FdWaitIdle;
      end
      // No beat of a cancelled range arrives after the DMA reports idle.
      FdWaitIdle: begin
        if (rd.idle) state_d = FdTail;
      end
      // Send the rest and the last beat.
      FdTail: begin
        if (out_fire && out_last) state_d = FdCheck;
      end
      // Wait until the checksums are final.
      FdCheck: begin
        if (!ck_busy) begin
          done_d  = 1'b1;
          state_d = FdIdle;
        end
      end
      default: state_d = FdIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= FdIdle;
      need_prime_q <= 1'b0;
      need_seg_q   <= 1'b0;
      ranges_q     <= '0;
      prime_open_q <= 1'b0;
      err_q        <= ErrNone;
      done_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      need_prime_q <= need_prime_d;
      need_seg_q   <= need_seg_d;
      ranges_q     <= ranges_d;
      prime_open_q <= prime_open_d;
      err_q        <= err_d;
      done_q       <= done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_fire) begin
      seg_q    <= seg.seg;
      stored_q <= (seg.seg.huff == HuffStored);
    end
  end

  // Output beat: W bytes from the bottom of the accumulator; the beat that empties it after
  // the input ended is the last (0 bytes when nothing is left).
  always_comb begin
    out_valid = (fill_q >= FillW'(W)) || (in_done && !last_sent_q);
    out_last  = in_done && (fill_q <= FillW'(W));
    out_bytes = (fill_q >= FillW'(W)) ? LaneBytesW'(W) : LaneBytesW'(fill_q);
  end

  // The beat's valid never depends on the consumer's ready.
  always_comb begin
    out_ready = stored_q ? lit.ready : strm.ready;
    out_fire  = out_valid && out_ready;
  end

  always_comb begin
    strm.valid = out_valid && !stored_q;
    strm.data = acc_q[W*8-1:0];
    strm.bytes = out_bytes;
    strm.last = out_last;
    strm.user = (pos_q < 32'(seg_q.prime_len));
    lit.valid = out_valid && stored_q;
    lit.count = out_bytes;
    lit.in_bytes = InBytesW'(out_bytes);
    lit.last = out_last;
    for (int unsigned j = 0; j < W; j++) begin
      lit.tok[j]         = '0;
      lit.tok[j].len_lit = TokLenW'(acc_q[j*8+:8]);
    end
  end

  // Accumulator: the output shifts it down by W bytes, the read beat is appended at the fill
  // level. Bytes above the fill level are kept at zero (rd bytes above rsp_bytes are masked;
  // the register is ignored at fill level 0), so the append is an OR.
  always_comb begin
    acc_shift  = (fill_q == '0) ? '0 : acc_q;
    fill_shift = fill_q;
    if (out_fire) begin
      acc_shift  = acc_shift >> (W * 8);
      fill_shift = (fill_q > FillW'(W)) ? fill_q - FillW'(W) : '0;
    end
    for (int unsigned j = 0; j < DB; j++) begin
      rsp_masked[j*8+:8] = (DbW'(j) < DbW'(rd.rsp_bytes)) ? rd.rsp_data[j*8+:8] : 8'h00;
    end
    acc_d  = acc_shift;
    fill_d = fill_shift;
    if (rsp_take) begin
      acc_d  = acc_shift | ((AccBytes * 8)'(rsp_masked) << {fill_shift, 3'b000});
      fill_d = fill_shift + FillW'(rd.rsp_bytes);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      last_sent_q <= 1'b0;
      pos_q       <= '0;
      bytes_q     <= '0;
    end else begin
      fill_q <= fill_d;
      if (seg_fire) begin
        last_sent_q <= 1'b0;
        pos_q       <= '0;
        bytes_q     <= '0;
      end else begin
        if (out_fire && out_last) last_sent_q <= 1'b1;
        if (out_fire) pos_q <= pos_q + 32'(out_bytes);
        if (rsp_take && !prime_open_q) bytes_q <= bytes_q + 32'(rd.rsp_bytes);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire || rsp_take) acc_q <= acc_d;
  end

  // Checksums of the segment range's bytes. The lane beats carry the priming bytes first:
  // prime_left_q counts those not yet sent (none for a stored segment, which reads no priming
  // range), so the beat that holds the last priming bytes gives the checksum unit only the
  // bytes above them, moved down to byte 0. The count is a register, so the skip is a compare
  // with W and the move a W-to-1 byte select.
  always_comb begin
    ck_skip  = (prime_left_q >= 16'(W)) ? LaneBytesW'(W) : LaneBytesW'(prime_left_q);
    ck_bytes = (out_bytes > ck_skip) ? out_bytes - ck_skip : '0;
    ck_data  = acc_q[W*8-1:0] >> {ck_skip, 3'b000};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prime_left_q <= '0;
    end else if (seg_fire) begin
      prime_left_q <= (seg.seg.huff == HuffStored) ? '0 : seg.seg.prime_len;
    end else if (out_fire) begin
      prime_left_q <= prime_left_q - 16'((out_bytes > ck_skip) ? ck_skip : out_bytes);
    end
  end

  amp_cksum #(
      .Bytes(W)
  ) u_cksum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (seg_fire),
      .in_valid_i(out_fire),
      .in_data_i (ck_data),
      .in_bytes_i(ck_bytes),
      .crc_o     (crc_o),
      .adler_o   (adler_o),
      .busy_o    (ck_busy)
  );

  // Fields of the command the feeder does not use.
  logic unused_seg_fields;
  assign unused_seg_fields = ^{seg_q.tag, seg_q.format, seg_q.level, seg_q.huff, seg_q.first,
                               seg_q.last, seg_q.dst_addr, seg_q.dst_cap,
                               seg_q.src_addr[63:amp_cfg_pkg::AxiAddrW]};

  always_comb begin
    done_o     = done_q;
    done_err_o = err_q;
    bytes_o    = bytes_q;
    busy_o     = (state_q != FdIdle);
  end

endmodule
