// amp_enc_rrd: source re-read requester of the encoder, for token blocks stored under
//   huff=auto.
// Function: takes one range command (address, length in bytes) per stored block and asks the
//   read DMA for it in pieces of min(65535, remaining) bytes, one request per stored piece, so
//   that every returned range is exactly one piece's bytes (amp_rd_if returns each range from
//   bit 0 of its first beat). A command of length 0 issues nothing.
// Latency: the first piece is requested the cycle after the command; one piece a cycle after
//   that while req_ready is high.
// Handshakes: cmd_* and rd_req_* are AXI-style; a command is taken only when the previous one
//   has been issued whole.
module amp_enc_rrd #(
    localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW
) (
    // Clock and synchronous active-low reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Range command from the sequencer
    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  logic [AddrW-1:0] cmd_addr_i,
    input  logic [     31:0] cmd_len_i,
    // Read-DMA request (amp_rd_if)
    output logic             req_valid_o,
    input  logic             req_ready_i,
    output logic [AddrW-1:0] req_addr_o,
    output logic [     31:0] req_len_o
);

  localparam logic [31:0] StoredMax = 32'd65535;

  logic [AddrW-1:0] addr_q;
  logic [     31:0] rem_q;
  logic [     31:0] piece;

  always_comb begin
    piece       = (rem_q > StoredMax) ? StoredMax : rem_q;
    cmd_ready_o = (rem_q == '0);
    req_valid_o = (rem_q != '0);
    req_addr_o  = addr_q;
    req_len_o   = piece;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rem_q <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      rem_q <= cmd_len_i;
    end else if (req_valid_o && req_ready_i) begin
      rem_q <= rem_q - piece;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      addr_q <= cmd_addr_i;
    end else if (req_valid_o && req_ready_i) begin
      addr_q <= addr_q + AddrW'(piece);
    end
  end

endmodule
