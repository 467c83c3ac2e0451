// amp_csr_status: a bank of read-only 32-bit status registers on an amp_csr_if unit port.
// Function: register i of the bank sits at byte offset 4*i from the region base; a read
//   returns status_i[i], a write is answered OKAY and changes nothing (doc/registers.rst,
//   access rules). Offsets at or past 4*NumWords inside the region answer SLVERR.
// Latency: the answer comes one cycle after req_valid rises; the status words are sampled in
//   that cycle.
// Handshakes: amp_csr_if unit side: one rsp_valid pulse per request; the register block drops
//   req_valid in the cycle after rsp_valid, so the request register below is cleared there.
module amp_csr_status #(
    parameter int unsigned NumWords   = 4,
    parameter int unsigned RegionBits = 8
) (
    // Core clock and synchronous active-low reset
    input logic                                clk_i,
    input logic                                rst_ni,
    // Register access
          amp_csr_if.unit                      csr,
    // Status words, sampled when read
    input logic           [NumWords-1:0][31:0] status_i
);

  localparam int unsigned WordIdxW = RegionBits - 2;

  if (NumWords < 1 || NumWords > (1 << WordIdxW)) begin : gen_check_words
    $fatal(1, "amp_csr_status: NumWords must fit in the region");
  end

  logic                                 busy_q;
  logic                                 rsp_valid_q;
  amp_pkg::amp_csr_rsp_t                rsp_q;
  amp_pkg::amp_csr_rsp_t                rsp_d;
  logic                  [WordIdxW-1:0] word_idx;
  logic                                 start;

  // A request is answered once: busy_q stays high from the answer until req_valid drops.
  always_comb begin
    start    = csr.req_valid && !busy_q;
    word_idx = csr.req.addr[RegionBits-1:2];
  end

  always_comb begin
    rsp_d.error = (32'(word_idx) >= NumWords);
    rsp_d.rdata = '0;
    if (!csr.req.write && !rsp_d.error) begin
      rsp_d.rdata = status_i[word_idx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      busy_q      <= csr.req_valid && (busy_q || start);
      rsp_valid_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) rsp_q <= rsp_d;
  end

  assign csr.rsp_valid = rsp_valid_q;
  assign csr.rsp       = rsp_q;

endmodule
