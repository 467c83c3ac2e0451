// amp_inf_job_result: first error and result record of an inflate lane's job.
// Function: keeps the job's first error and its bit offset (a destination write error at the
//   write done, else a failure the lane controller finds, else the write DMA's overflow at the
//   write done, else a late error of the record save), the bytes consumed the controller sets
//   and the bytes written at the write done (before the first failed burst), and
//   builds the result: a restored job counts offsets and bytes from its own source (the
//   record's bits in front of it are taken off), a job that saved its record consumed its whole
//   source, the checksum is Adler-32 (zlib), CRC-32 (raw, gzip) or the Zstandard walk's, after
//   a write error that of the bytes before the first failed burst.
// Latency: the error and the counts are registered; the result is a function of registers
//   and of the checksum inputs.
// Handshakes: none; job_idle_i clears the error flag for the next job, the other registers
//   load before they are used.
module amp_inf_job_result (
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Job: idle (clears the error), kind and descriptor fields
    input  logic                            job_idle_i,
    input  logic                            restore_i,
    input  logic                            zstd_i,
    input  amp_pkg::amp_format_e            format_i,
    input  logic                     [31:0] src_len_i,
    // Failure found by the controller this cycle (not kept when the job saves instead), and a
    // late error of the record save
    input  logic                            fail_i,
    input  logic                            save_now_i,
    input  amp_pkg::amp_err_e               fail_code_i,
    input  logic                     [31:0] fail_off_i,
    input  logic                            late_err_i,
    input  amp_pkg::amp_err_e               late_code_i,
    // Bytes consumed (set by the controller), the write done with its error and bytes
    input  logic                            consumed_en_i,
    input  logic                     [31:0] consumed_i,
    input  logic                            wr_done_i,
    input  amp_pkg::amp_err_e               wr_err_i,
    input  logic                     [31:0] wr_bytes_i,
    // The job saved its record (its source ended inside the stream)
    input  logic                            save_pend_i,
    // Checksums of the bytes produced; of those before the first failed write (the format's
    // kind, and the Zstandard frames' that end within them)
    input  logic                     [31:0] crc_i,
    input  logic                     [31:0] adler_i,
    input  logic                     [31:0] snap_i,
    input  logic                     [31:0] zs_checksum_i,
    input  logic                     [31:0] zs_wr_ck_i,
    // Error kept, write error seen, result
    output logic                            err_o,
    output logic                            wr_ok_o,
    output amp_pkg::amp_job_result_t        result_o
);

  // Context record (doc/descriptors.rst): size, stream bit offset of the source in a restored
  // job
  localparam logic [31:0] RecordBytes = 32'(amp_inf_pkg::CtxRecordBytes);
  localparam logic [31:0] PrefixBits = RecordBytes << 3;

  logic                     err_q;
  amp_pkg::amp_err_e        err_code_q;
  logic              [31:0] err_off_q;
  logic              [31:0] consumed_q;
  logic              [31:0] written_q;
  amp_pkg::amp_err_e        wr_err_q;
  logic                     wr_fail;

  assign wr_fail = (wr_err_i == amp_pkg::ErrWrSlverr) || (wr_err_i == amp_pkg::ErrWrDecerr);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || job_idle_i) begin
      err_q <= 1'b0;
    end else if ((fail_i && !save_now_i) || late_err_i) begin
      err_q <= 1'b1;
    end
  end

  // The first error in stream order. A failed destination write holds bytes decoded before
  // any error the controller finds (the write DMA is given only bytes decoded without error),
  // so it comes first and replaces the controller's: the controller stops at the write
  // DMA's report, and the stream's later errors it may have found before the report are not
  // the first. Then the controller's, else the write DMA's overflow, else the save's.
  always_ff @(posedge clk_i) begin
    if (wr_done_i && wr_fail) begin
      err_code_q <= wr_err_i;
      err_off_q  <= '0;
    end else if (fail_i && !save_now_i && !err_q) begin
      err_code_q <= fail_code_i;
      err_off_q  <= fail_off_i;
    end else if (wr_done_i && !err_q && wr_err_i != amp_pkg::ErrNone) begin
      err_code_q <= wr_err_i;
      err_off_q  <= '0;
    end else if (late_err_i && !err_q && wr_err_q == amp_pkg::ErrNone) begin
      err_code_q <= late_code_i;
      err_off_q  <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (consumed_en_i) consumed_q <= consumed_i;
  end

  always_ff @(posedge clk_i) begin
    if (wr_done_i) begin
      written_q <= wr_bytes_i;
      wr_err_q  <= wr_err_i;
    end
  end

  // Result. A restored job counts offsets from its own source (an error in the record's bits
  // reports offset 0).
  always_comb begin
    logic        failed;
    logic [31:0] off;
    logic [31:0] used;
    failed = err_q || (wr_err_q != amp_pkg::ErrNone);
    off    = err_off_q;
    used   = consumed_q;
    if (restore_i && err_code_q != amp_pkg::ErrInputEnd) begin
      off = (err_off_q > PrefixBits) ? (err_off_q - PrefixBits) : '0;
    end
    if (restore_i) used = (consumed_q > RecordBytes) ? (consumed_q - RecordBytes) : '0;
    if (save_pend_i) used = src_len_i;
    result_o.err_code = failed ? err_code_q : amp_pkg::ErrNone;
    result_o.err_bit_offset = failed ? off : '0;
    result_o.consumed = failed ? (off >> 3) : used;
    result_o.produced = written_q;
    // After a failed destination write the checksum is that of the bytes produced, those
    // before the first failed burst (the checksum units took the bytes after it too); for a
    // Zstandard job that of the last frame that ends within them
    if (wr_err_q == amp_pkg::ErrWrSlverr || wr_err_q == amp_pkg::ErrWrDecerr) begin
      result_o.checksum = zstd_i ? zs_wr_ck_i : snap_i;
    end else if (zstd_i) begin
      result_o.checksum = zs_checksum_i;
    end else begin
      result_o.checksum = (format_i == amp_pkg::FmtZlib) ? adler_i : crc_i;
    end
  end

  assign err_o   = err_q;
  assign wr_ok_o = (wr_err_q == amp_pkg::ErrNone);

endmodule
