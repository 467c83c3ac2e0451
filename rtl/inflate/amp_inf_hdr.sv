// amp_inf_hdr: zlib and gzip header parser of an inflate lane.
// Function: after start_i, reads the stream header from the bit buffer's window (byte
//   aligned at the start of the source) and checks it. zlib (ZLIB Compressed Data Format
//   Specification, section 2.2): CMF and FLG in one cycle, checks in zlib's order FCHECK,
//   CM, CINFO, FDICT. gzip (GZIP File Format Specification, section 2.3): one byte a cycle,
//   ID1/ID2, CM, FLG bits 5..7, MTIME, XFL, OS, then FEXTRA, FNAME, FCOMMENT and FHCRC as
//   flagged; FHCRC is compared with the low 16 bits of a byte-serial CRC-32 of the header
//   bytes before it. Raw streams have no header: done at once.
// Latency: zlib 1 cycle, gzip one cycle per header byte (two for the CRC16 field).
// Handshakes: done_o (level) until the next start_i; err_o with err_code_o and err_off_o.
//   Input end before the header is complete gives ErrInputEnd (offset set by the lane).
module amp_inf_hdr #(
    parameter int unsigned AvailW = 10
) (
    // Clock and synchronous active-low reset
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Control
    input  logic                                         start_i,
    input  amp_pkg::amp_format_e                         format_i,
    output logic                                         done_o,
    output logic                                         err_o,
    output amp_pkg::amp_err_e                            err_code_o,
    output logic                 [                 31:0] err_off_o,
    // Bit buffer
    input  logic                 [amp_inf_pkg::WinW-1:0] win_i,
    input  logic                 [           AvailW-1:0] avail_i,
    input  logic                                         in_end_i,
    input  logic                 [                 31:0] abs_i,
    output logic                 [                  7:0] adv_o
);

  typedef enum logic [3:0] {
    StIdle,
    StZlib,
    StGzFixed,
    StGzXlen,
    StGzExtra,
    StGzName,
    StGzComment,
    StGzHcrc,
    StDone
  } state_e;

  localparam int unsigned FlgHcrc = 1;
  localparam int unsigned FlgExtra = 2;
  localparam int unsigned FlgName = 3;
  localparam int unsigned FlgComment = 4;

  state_e                   state_q;
  state_e                   state_d;
  logic              [ 3:0] cnt_q;
  logic              [ 3:0] cnt_d;
  logic              [15:0] xlen_q;
  logic              [15:0] xlen_d;
  logic              [ 7:0] flg_q;
  logic              [ 7:0] flg_d;
  logic              [31:0] crc_q;
  logic              [31:0] crc_d;
  logic                     err_d;
  amp_pkg::amp_err_e        err_code_d;
  logic              [31:0] err_off_d;
  logic                     err_q;
  logic              [ 7:0] hbyte;
  logic                     have_byte;
  logic                     have_half;
  logic                     byte_take;
  logic              [ 9:0] zsum;
  logic              [ 5:0] zfold;
  logic                     zcheck_ok;
  logic                     hdr_en;

  // CRC-32 (reflected, 0xEDB88320) of one byte
  function automatic logic [31:0] crc_byte(input logic [31:0] crc, input logic [7:0] b);
    logic [31:0] c;
    c = crc ^ 32'(b);
    for (int unsigned i = 0; i < 8; i++) begin
      c = c[0] ? ((c >> 1) ^ 32'hedb8_8320) : (c >> 1);
    end
    return c;
  endfunction

  // The optional part that follows, given the flags and the part just finished
  function automatic state_e next_part(input logic [7:0] flg, input state_e after);
    state_e nxt;
    nxt = StDone;
    if (flg[FlgHcrc]) nxt = StGzHcrc;
    if (flg[FlgComment] && after != StGzComment) nxt = StGzComment;
    if (flg[FlgName] && after != StGzComment && after != StGzName) nxt = StGzName;
    if (flg[FlgExtra] && after == StGzFixed) nxt = StGzXlen;
    return nxt;
  endfunction

  always_comb begin
    hbyte     = win_i[7:0];
    have_byte = (avail_i >= AvailW'(8));
    have_half = (avail_i >= AvailW'(16));
  end

  // zlib FCHECK: (CMF * 256 + FLG) mod 31 = 0. 256 = 8 (mod 31) and 32 = 1 (mod 31), so the
  // base-32 digits of 8 * CMF + FLG are summed and folded once more.
  always_comb begin
    logic [11:0] v;
    v         = {1'b0, win_i[7:0], 3'b000} + 12'(win_i[15:8]);
    zsum      = 10'(v[4:0]) + 10'(v[9:5]) + 10'(v[11:10]);
    zfold     = 6'(zsum[4:0]) + 6'(zsum[9:5]);
    zcheck_ok = (zfold == 6'd0) || (zfold == 6'd31) || (zfold == 6'd62);
  end

  always_comb begin
    state_d    = state_q;
    cnt_d      = cnt_q;
    xlen_d     = xlen_q;
    flg_d      = flg_q;
    crc_d      = crc_q;
    err_d      = 1'b0;
    err_code_d = amp_pkg::ErrNone;
    err_off_d  = '0;
    adv_o      = 8'd0;
    byte_take  = 1'b0;
    unique case (state_q)
      // Waiting for a job
      StIdle:  ;
      // zlib CMF and FLG
      StZlib: begin
        if (have_half) begin
          adv_o   = 8'd16;
          state_d = StDone;
          if (!zcheck_ok) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrCheck;
          end else if (win_i[3:0] != 4'd8) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrMethod;
          end else if (win_i[7:4] > 4'd7) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrWindow;
          end else if (win_i[13]) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrDict;
            err_off_d  = 32'd8;
          end
        end
      end
      // gzip ID1, ID2, CM, FLG, MTIME, XFL, OS
      StGzFixed: begin
        if (have_byte) begin
          byte_take = 1'b1;
          cnt_d     = cnt_q + 4'd1;
          if ((cnt_q == 4'd0 && hbyte != 8'h1f) || (cnt_q == 4'd1 && hbyte != 8'h8b)) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrCheck;
          end else if (cnt_q == 4'd2 && hbyte != 8'd8) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrMethod;
            err_off_d  = 32'd16;
          end else if (cnt_q == 4'd3 && hbyte[7:5] != 3'b000) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrFlags;
            err_off_d  = 32'd24;
          end
          if (cnt_q == 4'd3) flg_d = hbyte;
          if (cnt_q == 4'd9) begin
            cnt_d   = '0;
            state_d = next_part(flg_q, StGzFixed);
          end
        end
      end
      // gzip XLEN, little-endian
      StGzXlen: begin
        if (have_byte) begin
          byte_take = 1'b1;
          cnt_d     = cnt_q + 4'd1;
          if (cnt_q == 4'd0) begin
            xlen_d = {8'h00, hbyte};
          end else begin
            xlen_d  = {hbyte, xlen_q[7:0]};
            state_d = ({hbyte, xlen_q[7:0]} == 16'd0) ? next_part(flg_q, StGzExtra) : StGzExtra;
          end
        end
      end
      // gzip extra field bytes
      StGzExtra: begin
        if (have_byte) begin
          byte_take = 1'b1;
          xlen_d    = xlen_q - 16'd1;
          if (xlen_q == 16'd1) state_d = next_part(flg_q, StGzExtra);
        end
      end
      // gzip zero-terminated file name
      StGzName: begin
        if (have_byte) begin
          byte_take = 1'b1;
          if (hbyte == 8'd0) state_d = next_part(flg_q, StGzName);
        end
      end
      // gzip zero-terminated comment
      StGzComment: begin
        if (have_byte) begin
          byte_take = 1'b1;
          if (hbyte == 8'd0) state_d = next_part(flg_q, StGzComment);
        end
      end
      // gzip CRC16 of the header bytes before it
      StGzHcrc: begin
        if (have_half) begin
          adv_o   = 8'd16;
          state_d = StDone;
          if (win_i[15:0] != ~crc_q[15:0]) begin
            err_d      = 1'b1;
            err_code_d = amp_pkg::ErrHdrCrc;
            err_off_d  = abs_i;
          end
        end
      end
      // Header complete (or failed) until the next job
      StDone:  ;
      default: state_d = StIdle;
    endcase
    if (byte_take) begin
      adv_o = 8'd8;
      crc_d = crc_byte(crc_q, hbyte);
    end
    // Input end: the header needs bits the source does not have
    if (in_end_i && state_q != StIdle && state_q != StDone && !err_q) begin
      if ((state_q == StZlib || state_q == StGzHcrc) ? !have_half : !have_byte) begin
        err_d      = 1'b1;
        err_code_d = amp_pkg::ErrInputEnd;
        err_off_d  = '0;
      end
    end
    if (err_d) state_d = StDone;
    // A new job restarts the parser from any state
    if (start_i) begin
      state_d = StDone;
      cnt_d   = '0;
      crc_d   = '1;
      err_d   = 1'b0;
      adv_o   = 8'd0;
      unique case (format_i)
        amp_pkg::FmtZlib: state_d = StZlib;
        amp_pkg::FmtGzip: state_d = StGzFixed;
        default: state_d = StDone;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      err_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        err_q <= 1'b0;
      end else if (err_d) begin
        err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_d) begin
      err_code_o <= err_code_d;
      err_off_o  <= err_off_d;
    end
  end

  // Parser registers load while a header is being read
  assign hdr_en = start_i || (state_q != StIdle && state_q != StDone);

  // Field counter, extra-field length and flags steer the parse: control state, reset. The
  // header CRC is datapath.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_q  <= '0;
      xlen_q <= '0;
      flg_q  <= '0;
    end else if (hdr_en) begin
      cnt_q  <= cnt_d;
      xlen_q <= xlen_d;
      flg_q  <= flg_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_en) crc_q <= crc_d;
  end

  logic unused_win;
  assign unused_win = ^win_i[amp_inf_pkg::WinW-1:16];

  assign done_o = (state_q == StDone);
  assign err_o = err_q;

endmodule
