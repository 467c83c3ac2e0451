// amp_zstd_lit_hdr: the fields of a Zstandard Literals_Section_Header at a byte-aligned view
//   ("Zstandard Compression Format", section "Literals_Section_Header"), and the sum of the
//   three stream sizes of a jump table at the same view (section "Jump_Table");
//   doc/units/zstd_decoder.rst, "Compressed blocks", block walk step 2.
// Function: Literals_Block_Type, Size_Format, the header's byte count (1 to 5), the
//   regenerated size and, for compressed and treeless literals, the compressed size.
// Latency: combinational; amp_zstd_blk_walk takes the fields in the cycle its forward window
//   is valid.
// Handshakes: none.
module amp_zstd_lit_hdr
  import amp_zstd_blk_pkg::*;
(
    // Forward window's view at the header's first byte
    input  logic [       63:0] view_i,
    // Header fields
    output logic [        1:0] type_o,
    output logic [        1:0] size_format_o,
    output logic [BlkPosW-1:0] hdr_bytes_o,
    output logic [BlkPosW-1:0] regen_o,
    output logic [BlkPosW-1:0] csize_o,
    // Jump table: the first three streams' sizes added
    output logic [BlkPosW-1:0] jump_sum_o
);

  localparam int unsigned PosW = BlkPosW;

  logic [39:3] val;

  assign type_o        = view_i[1:0];
  assign size_format_o = view_i[3:2];
  assign val           = view_i[39:3];

  // Raw and RLE literals: no compressed size; compressed and treeless: both sizes
  always_comb begin
    if (type_o == 2'd0 || type_o == 2'd1) begin
      csize_o = '0;
      unique case (size_format_o)
        2'd1: begin
          hdr_bytes_o = PosW'(2);
          regen_o     = PosW'(val[15:4]);
        end
        2'd3: begin
          hdr_bytes_o = PosW'(3);
          regen_o     = PosW'(val[23:4]);
        end
        default: begin
          hdr_bytes_o = PosW'(1);
          regen_o     = PosW'(val[7:3]);
        end
      endcase
    end else begin
      unique case (size_format_o)
        2'd2: begin
          hdr_bytes_o = PosW'(4);
          regen_o     = PosW'(val[17:4]);
          csize_o     = PosW'(val[31:18]);
        end
        2'd3: begin
          hdr_bytes_o = PosW'(5);
          regen_o     = PosW'(val[21:4]);
          csize_o     = PosW'(val[39:22]);
        end
        default: begin
          hdr_bytes_o = PosW'(3);
          regen_o     = PosW'(val[13:4]);
          csize_o     = PosW'(val[23:14]);
        end
      endcase
    end
  end

  assign jump_sum_o = PosW'(view_i[15:0]) + PosW'(view_i[31:16]) + PosW'(view_i[47:32]);

  // Not used: the view's bits past the largest header
  logic unused_view;
  assign unused_view = ^{view_i[63:48], view_i[2:0]};

endmodule
