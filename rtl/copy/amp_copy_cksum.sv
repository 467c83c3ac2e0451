// amp_copy_cksum: output checksum of an inflate lane, taken at the packer's input, with snapshots
//   at the write DMA's burst boundaries.
// Function: passes the chunk FIFO's chunks to the packer, cutting an output chunk that crosses a
//   burst boundary (output offset k * BurstBytes - dst_addr mod BurstBytes, k >= 1: every burst
//   but the first starts at an 8-beat aligned block) into two pieces; feeds every output piece
//   to amp_cksum. The checksum after each boundary's last byte (Adler-32 or CRC-32, adler_sel_i)
//   enters a FIFO of MaxWrOut + 8 entries; snap_o holds the checksum at the start of the first
//   burst not yet answered OKAY: at each burst answered OKAY (ack_beats_i reaching the next
//   burst's first beat) the FIFO head replaces it. After an error response ack_beats_i stops,
//   so snap_o ends as the checksum of the bytes before the first failed burst.
// Latency: one register slice between the chunk FIFO and the packer; a crossing chunk takes two
//   cycles. A snapshot enters the FIFO 9 cycles after its piece.
// Handshakes: in_* (chunk FIFO) and out_* (packer) valid/ready, never held for a snapshot (one
//   that finds the FIFO full, only once responses stop, is dropped). start_i clears (job
//   start), wopen_i freezes snap_o (the further write is not the job's output), load_i sets
//   the continued stream's checksums (no piece in flight).
module amp_copy_cksum
  import amp_inf_pkg::*;
#(
    parameter int unsigned DataW = 256,
    // Write bursts the write DMA keeps awaiting their response (all requesters)
    parameter int unsigned MaxWrOut = amp_cfg_pkg::max_wr_outstanding(amp_cfg_pkg::ConfigServer),
    // Byte offset in an 8-beat burst block
    localparam int unsigned BlkW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats * DataW / 8)
) (
    // Clock and synchronous active-low reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Job start (destination's offset in its burst block), further write, checksum kind
    input  logic                   start_i,
    input  logic [       BlkW-1:0] dst_off_i,
    input  logic                   wopen_i,
    input  logic                   adler_sel_i,
    // Checksum state load (continued stream)
    input  logic                   load_i,
    input  logic [           31:0] load_crc_i,
    input  logic [           31:0] load_adler_i,
    // Chunks from the chunk FIFO: end marker, output (checksummed) or record bytes
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  logic                   in_end_i,
    input  logic                   in_sum_i,
    input  logic [   CopyCntW-1:0] in_bytes_i,
    input  logic [CopyBytes*8-1:0] in_data_i,
    // Pieces to the packer
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output logic                   out_end_o,
    output logic [   CopyCntW-1:0] out_bytes_o,
    output logic [CopyBytes*8-1:0] out_data_o,
    // The write's command was accepted (before, the count is the previous command's); beats
    // of the open write answered OKAY (write DMA)
    input  logic                   wr_open_i,
    input  logic [           31:0] ack_beats_i,
    // Checksums of the output so far and of the bytes before the first failed burst
    output logic [           31:0] crc_o,
    output logic [           31:0] adler_o,
    output logic [           31:0] snap_o,
    output logic                   busy_o
);

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BurstBeats = amp_cfg_pkg::AxiMaxBurstBeats;
  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam int unsigned DistW = BlkW + 1;
  localparam int unsigned OffW = $clog2(CopyBytes);
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned SliceW = 3 + CopyCntW + CopyBytes * 8;
  // Snapshots of bursts not yet answered: at most the bursts awaiting a response, those the
  // write DMA holds before their grant (staging region of 16 beats, packer registers) and the
  // packer's and the capture's: MaxWrOut + 8
  localparam int unsigned SnapDepth = MaxWrOut + 8;
  localparam int unsigned SnapLevelW = $clog2(SnapDepth + 1);
  // Piece to checksum result: CRC-32 and Adler-32's s1 in 5 cycles, s2 in 9 (amp_cksum)
  localparam int unsigned LoDelay = 5;
  localparam int unsigned HiDelay = 9;

  if (BurstBytes <= 2 * CopyBytes) begin : gen_check_burst
    $fatal(1, "amp_copy_cksum: a burst must hold more than two chunks (one tag in capture)");
  end

  logic [       OffW-1:0] hoff_q;
  logic [      DistW-1:0] dist_q;
  logic [   CopyCntW-1:0] n_rem;
  logic                   at_bnd;
  logic                   split;
  logic [   CopyCntW-1:0] p_bytes;
  logic [CopyBytes*8-1:0] p_data;
  logic                   p_valid;
  logic                   s_ready;
  logic                   p_fire;
  logic [     SliceW-1:0] s_out;
  logic                   s_valid;
  logic                   s_end;
  logic                   s_sum;
  logic                   s_tag;
  logic                   ck_valid;
  logic                   ck_busy;
  logic [    HiDelay-1:0] tag_q;
  logic [           31:0] lo_q;
  logic                   sf_push;
  logic [           31:0] sf_wdata;
  logic                   sf_valid;
  logic [           31:0] sf_rdata;
  logic [ SnapLevelW-1:0] sf_level;
  logic                   sf_full;
  logic                   unused_sf_wready;
  logic                   dwr_q;
  logic [           31:0] nb_q;
  logic [           31:0] ack_q;
  logic                   pop;
  logic [           31:0] snap_q;

  // ---------------------------------------------------------------------------------------------
  // Cut at burst boundaries: hoff bytes of the head chunk have left; dist bytes are left before
  // the next boundary (1 .. BurstBytes). At most one boundary falls in a chunk.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    n_rem      = in_bytes_i - CopyCntW'(hoff_q);
    at_bnd     = in_sum_i && !in_end_i && (dist_q <= DistW'(n_rem));
    split      = in_sum_i && !in_end_i && (dist_q < DistW'(n_rem));
    p_bytes    = split ? CopyCntW'(dist_q) : n_rem;
    p_data     = in_data_i >> {hoff_q, 3'b000};
    p_valid    = in_valid_i;
    p_fire     = p_valid && s_ready;
    in_ready_o = p_fire && !split;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      hoff_q <= '0;
    end else if (p_fire) begin
      hoff_q <= split ? hoff_q + OffW'(dist_q) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      dist_q <= DistW'(BurstBytes) - DistW'(dst_off_i);
    end else if (p_fire && in_sum_i && !in_end_i) begin
      dist_q <= at_bnd ? DistW'(BurstBytes) : dist_q - DistW'(p_bytes);
    end
  end

  amp_reg_slice #(
      .Width(SliceW)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni && !start_i),
      .in_valid_i (p_valid),
      .in_ready_o (s_ready),
      .in_data_i  ({in_end_i, in_sum_i, at_bnd, p_bytes, p_data}),
      .out_valid_o(s_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (s_out)
  );

  always_comb begin
    s_end       = s_out[SliceW-1];
    s_sum       = s_out[SliceW-2];
    s_tag       = s_out[SliceW-3];
    out_valid_o = s_valid;
    out_end_o   = s_end;
    out_bytes_o = s_out[CopyBytes*8+:CopyCntW];
    out_data_o  = s_out[CopyBytes*8-1:0];
    ck_valid    = s_valid && out_ready_i && s_sum && !s_end;
  end

  amp_cksum #(
      .Bytes(CopyBytes)
  ) u_cksum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start_i),
      .load_i      (load_i),
      .load_crc_i  (load_crc_i),
      .load_adler_i(load_adler_i),
      .in_valid_i  (ck_valid),
      .in_data_i   (out_data_o),
      .in_bytes_i  (out_bytes_o),
      .crc_o       (crc_o),
      .adler_o     (adler_o),
      .busy_o      (ck_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Snapshots: a tagged piece's checksum is read when it is final, CRC-32 or s1 after LoDelay
  // cycles (held, later pieces change them), s2 after HiDelay. Tags are at least
  // BurstBytes / CopyBytes pieces apart, so one held word serves.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[HiDelay-2:0], ck_valid && s_tag};
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[LoDelay-1]) lo_q <= adler_sel_i ? {16'h0, adler_o[15:0]} : crc_o;
  end

  // The FIFO fills only when responses stop (after an error response, when the later
  // snapshots are no longer wanted): a snapshot that finds it full is dropped, and the cut
  // never waits for room
  always_comb begin
    sf_full  = (sf_level == SnapLevelW'(SnapDepth));
    sf_push  = tag_q[HiDelay-1] && !sf_full;
    sf_wdata = adler_sel_i ? {adler_o[31:16], lo_q[15:0]} : lo_q;
  end

  amp_fifo_sync #(
      .Width(32),
      .Depth(SnapDepth)
  ) u_snap_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni && !start_i),
      .wr_valid_i(sf_push),
      .wr_ready_o(unused_sf_wready),
      .wr_data_i (sf_wdata),
      .rd_valid_o(sf_valid),
      .rd_ready_i(pop),
      .rd_data_o (sf_rdata),
      .level_o   (sf_level)
  );

  // Burst answered: nb is the first beat of the next burst, counted from the write's first beat
  // (aligned down); the job's data write only (dwr: until a further write opens).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dwr_q <= 1'b0;
    end else if (start_i) begin
      dwr_q <= 1'b1;
    end else if (wopen_i) begin
      dwr_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      nb_q <= 32'(BurstBeats) - 32'(dst_off_i[BlkW-1:BeatOffW]);
    end else if (pop) begin
      nb_q <= nb_q + 32'(BurstBeats);
    end
  end

  // The write DMA's count is registered here first: the compare then starts at a register of
  // this unit (the count only grows during the write; a head is taken one cycle later)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i || !wr_open_i) begin
      ack_q <= '0;
    end else begin
      ack_q <= ack_beats_i;
    end
  end

  assign pop = dwr_q && sf_valid && (ack_q >= nb_q);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      snap_q <= adler_sel_i ? 32'h1 : 32'h0;
    end else if (load_i) begin
      snap_q <= adler_sel_i ? load_adler_i : load_crc_i;
    end else if (pop) begin
      snap_q <= sf_rdata;
    end
  end

  assign snap_o = snap_q;
  // Busy while a piece waits or is summed, and while a snapshot is due or on its way
  assign busy_o = ck_busy || in_valid_i || s_valid || (tag_q != '0) || pop;

endmodule
