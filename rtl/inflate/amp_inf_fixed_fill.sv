// amp_inf_fixed_fill: fills the lookup tables with the fixed Huffman code.
// Function: after start_i, writes the 512 literal/length root entries and then the 64 distance
//   root entries, one a cycle. Each entry is a function of its index: the index holds the
//   next source bits with the first code bit in bit 0, so the bit-reversed index is the code
//   read most significant bit first (DEFLATE Compressed Data Format Specification, section
//   3.2.6: litlen 0-143 8 bits from 0x30, 144-255 9 bits from 0x190, 256-279 7 bits from 0,
//   280-287 8 bits from 0xc0; distances 5 bits).
// Latency: 576 cycles from start_i to done_o (a one-cycle pulse after the last write).
// Handshakes: none; start_i only while idle.
module amp_inf_fixed_fill
  import amp_inf_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Control
    input  logic                          start_i,
    output logic                          busy_o,
    output logic                          done_o,
    // Table write port
    output logic                          tbl_we_o,
    output logic                          tbl_dist_o,
    output logic           [LitAddrW-1:0] tbl_addr_o,
    output amp_inf_entry_t                tbl_data_o
);

  localparam int unsigned Entries = (1 << LitRootBits) + DistRootWords;
  localparam int unsigned CntW = $clog2(Entries + 1);
  localparam logic [CntW-1:0] LastIdx = CntW'(Entries - 1);
  localparam logic [CntW-1:0] DistStart = CntW'(1 << LitRootBits);

  logic            busy_q;
  logic [CntW-1:0] idx_q;
  logic [     8:0] code9;
  logic [     8:0] lit_sym;
  logic [     3:0] lit_len;
  logic [     4:0] code5;
  logic            in_dist;

  function automatic logic [8:0] rev9(input logic [8:0] v);
    logic [8:0] r;
    for (int unsigned i = 0; i < 9; i++) r[i] = v[8-i];
    return r;
  endfunction

  function automatic logic [4:0] rev5(input logic [4:0] v);
    logic [4:0] r;
    for (int unsigned i = 0; i < 5; i++) r[i] = v[4-i];
    return r;
  endfunction

  // Literal/length symbol and code length of a 9-bit root index
  always_comb begin
    code9 = rev9(idx_q[8:0]);
    if (code9[8:2] < 7'h18) begin
      lit_sym = 9'd256 + 9'(code9[8:2]);
      lit_len = 4'd7;
    end else if (code9[8:1] >= 8'h30 && code9[8:1] <= 8'hbf) begin
      lit_sym = 9'(code9[8:1] - 8'h30);
      lit_len = 4'd8;
    end else if (code9[8:1] >= 8'hc0 && code9[8:1] <= 8'hc7) begin
      lit_sym = 9'd280 + 9'(code9[8:1] - 8'hc0);
      lit_len = 4'd8;
    end else begin
      lit_sym = 9'd144 + (code9 - 9'h190);
      lit_len = 4'd9;
    end
  end

  always_comb begin
    in_dist    = (idx_q >= DistStart);
    code5      = rev5(idx_q[4:0]);
    tbl_we_o   = busy_q;
    tbl_dist_o = in_dist;
    tbl_addr_o = in_dist ? LitAddrW'(idx_q[DistRootBits-1:0]) : LitAddrW'(idx_q[8:0]);
    tbl_data_o = in_dist ? dist_entry(code5, 4'd5) : lit_entry(lit_sym, lit_len);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (start_i) begin
      busy_q <= 1'b1;
    end else if (busy_q && idx_q == LastIdx) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      idx_q <= '0;
    end else if (busy_q) begin
      idx_q <= idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= busy_q && (idx_q == LastIdx);
    end
  end

  assign busy_o = busy_q;

endmodule
