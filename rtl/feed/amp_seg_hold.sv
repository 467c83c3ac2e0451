// amp_seg_hold: a compression lane's output hold, between its encoder and its write-DMA port
//   (doc/units/segment_scheduler.rst, "Output placement").
// Function: a write command taken while hold_i is low passes to the write DMA at once, and its
//   stream passes through unchanged. A command taken while hold_i is high (a segment whose
//   offset is not yet known) is kept, and its stream enters the hold FIFO (amp_seg_hold_fifo,
//   one single-port RAM of Depth beats). The command leaves at the release address and
//   capacity (rel_*) when the job layer releases it; it leaves at its own (staging) address
//   when the stream needs more room than the FIFO holds before the release, or on abort_i
//   (spill: spill_o rises and the job layer moves the segment as staged). Either way the
//   FIFO then drains to the write DMA while the rest of the stream passes through it.
// Latency: pass-through none (wires); a held stream leaves the FIFO 4 cycles after it enters
//   at the earliest, the command one cycle after the release or the spill.
// Handshakes: up and dn per amp_wr_if; rel_valid_i/rel_ready_o AXI-style, taken only while a
//   command is held (rel_ready_o is held_o); hold_i, abort_i levels. done passes unchanged.
// Streams: every beat but a command's last carries DataW/8 bytes (amp_wr_if), so the FIFO
//   keeps data only; the last beat's byte count is kept in a register.
module amp_seg_hold #(
    parameter int unsigned DataW = 256,
    parameter int unsigned Depth = 2048
) (
    // Clock and synchronous active-low reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Encoder's write requester
           amp_wr_if.dma                                   up,
    // Write-DMA requester port of the lane
           amp_wr_if.requester                             dn,
    // Hold the next command (level, sampled when the command is taken); abort (level)
    input  logic                                           hold_i,
    input  logic                                           abort_i,
    // Release of the held command: final address and capacity
    input  logic                                           rel_valid_i,
    output logic                                           rel_ready_o,
    input  logic               [amp_cfg_pkg::AxiAddrW-1:0] rel_addr_i,
    input  logic               [                     31:0] rel_cap_i,
    // Status: a command is held; the held command spilled to its own address
    output logic                                           held_o,
    output logic                                           spill_o
);

  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned BytesW = $clog2(DataBytes + 1);
  localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW;
  localparam int unsigned LevelW = $clog2(Depth + 4);
  localparam logic [LevelW-1:0] OneBeat = LevelW'(1);

  if (DataW < 8 || (DataW % 8) != 0) begin : gen_check_width
    $fatal(1, "amp_seg_hold: DataW must be a multiple of 8");
  end

  typedef enum logic [2:0] {
    StIdle,
    StPass,
    StHold,
    StIssue,
    StDrain
  } amp_hold_state_e;

  amp_hold_state_e              state_q;
  amp_hold_state_e              state_d;
  logic            [ AddrW-1:0] cmd_addr_q;
  logic            [      31:0] cmd_cap_q;
  logic                         last_in_q;
  logic            [BytesW-1:0] last_bytes_q;
  logic                         spill_q;
  logic                         take_held;
  logic                         do_release;
  logic                         do_spill;
  logic                         fifo_wr_valid;
  logic                         fifo_wr_ready;
  logic                         fifo_rd_valid;
  logic                         fifo_rd_ready;
  logic            [ DataW-1:0] fifo_rd_data;
  logic            [LevelW-1:0] fifo_level;
  logic                         in_fire;
  logic                         out_last;
  logic                         out_fire;
  logic                         stored;

  // The FIFO serves the held states; it holds only the current command's stream (the next
  // command is taken in StIdle only, and no beat enters after the last one).
  always_comb begin
    stored = (state_q == StHold) || (state_q == StIssue) || (state_q == StDrain);
    take_held = (state_q == StIdle) && up.cmd_valid && hold_i;
    do_release = (state_q == StHold) && rel_valid_i;
    do_spill      = (state_q == StHold) && !rel_valid_i &&
                    (abort_i || (up.dat_valid && !last_in_q && !fifo_wr_ready));
    fifo_wr_valid = stored && up.dat_valid && !last_in_q;
    in_fire = fifo_wr_valid && fifo_wr_ready;
    out_last = last_in_q && (fifo_level == OneBeat);
    fifo_rd_ready = (state_q == StDrain) && dn.dat_ready;
    out_fire = (state_q == StDrain) && fifo_rd_valid && dn.dat_ready;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // Next command: held, or passed to the write DMA
      StIdle: begin
        if (take_held) begin
          state_d = StHold;
        end else if (up.cmd_valid && dn.cmd_ready) begin
          state_d = StPass;
        end
      end
      // Stream passes through; the command ends at its last beat
      StPass:  if (up.dat_valid && dn.dat_ready && up.dat_last) state_d = StIdle;
      // Stream enters the FIFO until the release or a spill
      StHold:  if (do_release || do_spill) state_d = StIssue;
      // Command to the write DMA, at the release address or the command's own
      StIssue: if (dn.cmd_ready) state_d = StDrain;
      // FIFO drains; the command ends when its last beat leaves
      StDrain: if (out_fire && out_last) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      last_in_q <= 1'b0;
      spill_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if (take_held) begin
        spill_q <= 1'b0;
      end else if (do_spill) begin
        spill_q <= 1'b1;
      end
      if (out_fire && out_last) begin
        last_in_q <= 1'b0;
      end else if (in_fire && up.dat_last) begin
        last_in_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_held) begin
      cmd_addr_q <= up.cmd_addr;
      cmd_cap_q  <= up.cmd_cap;
    end else if (do_release) begin
      cmd_addr_q <= rel_addr_i;
      cmd_cap_q  <= rel_cap_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && up.dat_last) last_bytes_q <= up.dat_bytes;
  end

  amp_seg_hold_fifo #(
      .Width(DataW),
      .Depth(Depth)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(fifo_wr_valid),
      .wr_ready_o(fifo_wr_ready),
      .wr_data_i (up.dat_data),
      .rd_valid_o(fifo_rd_valid),
      .rd_ready_i(fifo_rd_ready),
      .rd_data_o (fifo_rd_data),
      .level_o   (fifo_level)
  );

  // Command and data multiplexers: pass-through in StIdle and StPass, the kept command and
  // the FIFO otherwise.
  always_comb begin
    up.cmd_ready = (state_q == StIdle) && (hold_i || dn.cmd_ready);
    dn.cmd_valid = ((state_q == StIdle) && up.cmd_valid && !hold_i) || (state_q == StIssue);
    dn.cmd_addr  = (state_q == StIssue) ? cmd_addr_q : up.cmd_addr;
    dn.cmd_cap   = (state_q == StIssue) ? cmd_cap_q : up.cmd_cap;
    if (state_q == StPass) begin
      dn.dat_valid = up.dat_valid;
      dn.dat_data  = up.dat_data;
      dn.dat_bytes = up.dat_bytes;
      dn.dat_last  = up.dat_last;
      up.dat_ready = dn.dat_ready;
    end else begin
      dn.dat_valid = (state_q == StDrain) && fifo_rd_valid;
      dn.dat_data  = fifo_rd_data;
      dn.dat_bytes = out_last ? last_bytes_q : BytesW'(DataBytes);
      dn.dat_last  = out_last;
      up.dat_ready = stored && !last_in_q && fifo_wr_ready;
    end
    up.done_valid = dn.done_valid;
    dn.done_ready = up.done_ready;
    up.done_err   = dn.done_err;
    up.done_bytes = dn.done_bytes;
  end

  always_comb begin
    rel_ready_o = (state_q == StHold);
    held_o      = (state_q == StHold);
    spill_o     = spill_q;
  end

endmodule
