// amp_copy_pack: packs the copy engine's chunks into AXI-width beats for the write DMA.
// Function: an accumulation buffer of DataW/8 + 16 bytes takes a chunk (1 to 16 bytes) at its
//   fill position while at most DataW/8 bytes remain after this cycle's beat. A full beat
//   leaves only when more bytes are held behind it or the end chunk has arrived, so the last
//   beat (dat_last) carries at least one byte. The write command goes out before the first
//   beat; a job with no output byte sends no command. After the last beat the packer waits for
//   the write DMA's done and reports it with done_valid_o (one cycle). wr_open_o: the write's
//   command was accepted (wr.ack_* are this write's from then on, the previous command's
//   before); wr_err_o: a burst of this write was answered with an error response.
// Latency: a chunk taken in cycle n can leave in a beat in cycle n+1 (output register slice
//   adds one more cycle before dat_valid).
// Handshakes: chunk_valid_i/chunk_ready_o AXI-style; wr.cmd_*, wr.dat_* AXI-style, wr.dat_*
//   from an amp_reg_slice; wr.done_ready is held high.
module amp_copy_pack
  import amp_inf_pkg::*;
#(
    parameter int unsigned DataW = 256
) (
    // Clock and synchronous active-low reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Job start and destination
    input  logic                                 start_i,
    input  logic               [           47:0] dst_addr_i,
    input  logic               [           31:0] dst_cap_i,
    // Chunks from the copy engine
    input  logic                                 chunk_valid_i,
    output logic                                 chunk_ready_o,
    input  logic                                 chunk_end_i,
    input  logic               [   CopyCntW-1:0] chunk_bytes_i,
    input  logic               [CopyBytes*8-1:0] chunk_data_i,
    // Status and end of the write
    output logic                                 idle_o,
    output logic                                 done_valid_o,
    output amp_pkg::amp_err_e                    done_err_o,
    output logic               [           31:0] done_bytes_o,
    output logic                                 wr_open_o,
    output logic                                 wr_err_o,
    // Destination writes (write-DMA requester)
           amp_wr_if.requester                   wr
);

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatBytesW = $clog2(BeatBytes + 1);
  localparam int unsigned AccBytes = BeatBytes + CopyBytes;
  localparam int unsigned FillW = $clog2(AccBytes + 1);
  localparam int unsigned BeatW = DataW + BeatBytesW + 1;

  typedef enum logic [1:0] {
    StIdle,
    StData,
    StWait
  } state_e;

  state_e                  state_q;
  state_e                  state_d;
  logic   [AccBytes*8-1:0] acc_q;
  logic   [AccBytes*8-1:0] acc_e;
  logic   [AccBytes*8-1:0] acc_d;
  logic   [     FillW-1:0] fill_q;
  logic   [     FillW-1:0] fill_e;
  logic   [     FillW-1:0] fill_d;
  logic                    end_q;
  logic                    cmd_sent_q;
  logic                    emit;
  logic   [BeatBytesW-1:0] emit_bytes;
  logic                    emit_last;
  logic                    take;
  logic                    slice_ready;
  logic   [     BeatW-1:0] slice_in;
  logic   [     BeatW-1:0] slice_out;
  logic                    acc_en;

  // Beat: a full beat with bytes behind it, or the rest after the end chunk
  always_comb begin
    emit       = (state_q == StData) && cmd_sent_q && slice_ready &&
                 ((fill_q > FillW'(BeatBytes)) || (end_q && fill_q != '0));
    emit_bytes = (fill_q > FillW'(BeatBytes)) ? BeatBytesW'(BeatBytes) : BeatBytesW'(fill_q);
    emit_last = end_q && (fill_q <= FillW'(BeatBytes));
    slice_in = {emit_last, emit_bytes, acc_q[DataW-1:0]};
    acc_e = emit ? (acc_q >> DataW) : acc_q;
    fill_e = emit ? (fill_q - FillW'(emit_bytes)) : fill_q;
  end

  // Chunk: appended at the fill position left after this cycle's beat
  always_comb begin
    logic [AccBytes*8-1:0] placed;
    logic [AccBytes*8-1:0] keep_mask;
    take          = (state_q == StData) && chunk_valid_i && !end_q && (fill_e <= FillW'(BeatBytes));
    chunk_ready_o = take;
    placed        = (AccBytes * 8)'(chunk_data_i) << (fill_e * 8);
    keep_mask     = ~((AccBytes * 8)'('1) << (fill_e * 8));
    acc_d         = acc_e;
    fill_d        = fill_e;
    if (take && !chunk_end_i) begin
      acc_d  = (acc_e & keep_mask) | (placed & ~keep_mask);
      fill_d = fill_e + FillW'(chunk_bytes_i);
    end
    acc_en = emit || take;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // No job
      StIdle: begin
        if (start_i) state_d = StData;
      end
      // Taking chunks and sending beats until the end chunk's bytes have left
      StData: begin
        if (end_q && fill_q == '0) state_d = cmd_sent_q ? StWait : StIdle;
        if (end_q && emit && emit_last) state_d = StWait;
      end
      // Waiting for the write DMA's done
      StWait: begin
        if (wr.done_valid) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
    if (start_i) state_d = StData;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      fill_q     <= '0;
      end_q      <= 1'b0;
      cmd_sent_q <= 1'b0;
    end else begin
      fill_q <= fill_d;
      if (take && chunk_end_i) end_q <= 1'b1;
      if (wr.cmd_valid && wr.cmd_ready) cmd_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_en) acc_q <= acc_d;
  end

  // Command before the first beat
  always_comb begin
    wr.cmd_valid  = (state_q == StData) && !cmd_sent_q && (fill_q != '0);
    wr.cmd_addr   = dst_addr_i;
    wr.cmd_cap    = dst_cap_i;
    wr.done_ready = 1'b1;
  end

  amp_reg_slice #(
      .Width(BeatW)
  ) u_beat_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (slice_ready),
      .in_data_i  (slice_in),
      .out_valid_o(wr.dat_valid),
      .out_ready_i(wr.dat_ready),
      .out_data_o (slice_out)
  );

  assign wr.dat_last  = slice_out[BeatW-1];
  assign wr.dat_bytes = slice_out[DataW+:BeatBytesW];
  assign wr.dat_data  = slice_out[DataW-1:0];

  // Done: the write DMA's report, or at once when nothing was written
  always_comb begin
    done_valid_o = 1'b0;
    done_err_o   = amp_pkg::ErrNone;
    done_bytes_o = '0;
    if (state_q == StWait && wr.done_valid) begin
      done_valid_o = 1'b1;
      done_err_o   = wr.done_err;
      done_bytes_o = wr.done_bytes;
    end else if (state_q == StData && end_q && fill_q == '0 && !cmd_sent_q) begin
      done_valid_o = 1'b1;
    end
  end

  assign idle_o = (state_q == StIdle);
  assign wr_open_o = cmd_sent_q;
  assign wr_err_o = cmd_sent_q && wr.ack_err;

endmodule
