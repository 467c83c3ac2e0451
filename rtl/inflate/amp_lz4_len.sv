// amp_lz4_len: scan of an LZ4 length's extra bytes in the bit buffer's 16-byte view ("LZ4
//   Block Format Description", section "Compressed block format"); doc/units/lz4_decoder.rst.
// Function: a length field of 15 is followed by bytes that are added to it while they are 255.
//   Of the view's valid bytes, every leading byte of 255 and the first other byte (the last of
//   the length) are taken in one cycle: take_o counts them, found_o says the length ends among
//   them, inc_o is their sum (255 * k + b, at most 4,080).
// Latency: combinational (16 byte compares, a 16-bit priority encoder, a 12-bit add).
// Handshakes: none.
module amp_lz4_len
  import amp_inf_pkg::*;
#(
    localparam int unsigned ViewBytes = CopyBytes,
    localparam int unsigned CntW      = $clog2(ViewBytes + 1),
    localparam int unsigned IdxW      = $clog2(ViewBytes),
    localparam int unsigned IncW      = 12
) (
    // The view: source bytes from the bit pointer and how many of them are valid
    input  logic [ViewBytes*8-1:0] bytes_i,
    input  logic [       CntW-1:0] valid_i,
    // Bytes to take, the length ends in them, their sum
    output logic [       CntW-1:0] take_o,
    output logic                   found_o,
    output logic [       IncW-1:0] inc_o
);

  localparam logic [7:0] ByteMax = 8'hFF;

  if (ViewBytes != 16) begin : gen_check_view
    $fatal(1, "amp_lz4_len: the view must be 16 bytes");
  end

  // A valid byte other than 255 ends the length
  logic [ViewBytes-1:0] stop;
  // The first such byte: its index and value
  logic [     IdxW-1:0] first;
  logic [          7:0] last_byte;
  // Bytes of 255 taken
  logic [     CntW-1:0] full;

  always_comb begin
    for (int i = 0; i < ViewBytes; i++) begin
      stop[i] = (CntW'(i) < valid_i) && (bytes_i[8*i+:8] != ByteMax);
    end
  end

  // Priority encoder: the lowest index of a stop (a loop over the view's constant width)
  always_comb begin
    first = '0;
    for (int i = ViewBytes - 1; i >= 0; i--) begin
      if (stop[i]) first = IdxW'(i);
    end
  end

  always_comb begin
    found_o   = (stop != '0);
    last_byte = bytes_i[8*first+:8];
    full      = found_o ? CntW'(first) : valid_i;
    take_o    = found_o ? CntW'(first) + CntW'(1) : valid_i;
    // 255 * full + the last byte: (full << 8) - full, then the byte
    inc_o     = (IncW'(full) << 8) - IncW'(full) + (found_o ? IncW'(last_byte) : '0);
  end

endmodule
