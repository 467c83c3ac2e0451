// amp_zstd_blk_ram: the block RAM and the literal RAM of amp_zstd_blk, with their port
//   arbiters; doc/units/zstd_decoder.rst, "Compressed blocks" (storage, port sharing).
// Function: the block RAM is written by the copy-in (cap_we_i at cap_addr_i) and otherwise
//   read by fixed priority over Req requesters (index 0 first: the backward windows, then the
//   forward window, then the executor); no read is granted during the copy-in. The literal
//   RAM is written by the stream decoders (fixed priority, stream 0 first) and otherwise read
//   at lit_rd_addr_i when lit_rd_req_i.
// Latency: a grant in the request's cycle (combinational); the read word on blk_rdata_o in
//   the next cycle, with rvalid_o set for the requester granted; the literal RAM's read word
//   on lit_rdata_o in the cycle after lit_rd_req_i.
// Handshakes: req/gnt per requester (a requester holds its request and address until
//   granted); no ready on the writes of the copy-in (they take the port first).
module amp_zstd_blk_ram
  import amp_zstd_blk_pkg::*;
#(
    parameter int unsigned Req     = 6,
    parameter int unsigned Streams = 4
) (
    // Clock, synchronous active-low reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Block RAM: copy-in writes
    input  logic                copy_i,
    input  logic                cap_we_i,
    input  logic [BlkWordW-1:0] cap_addr_i,
    input  logic [BlkDataW-1:0] cap_data_i,
    // Block RAM: reads
    input  logic [     Req-1:0] rd_req_i,
    input  logic [BlkWordW-1:0] rd_addr_i    [    Req],
    output logic [     Req-1:0] rd_gnt_o,
    output logic [     Req-1:0] rd_rvalid_o,
    output logic [BlkDataW-1:0] blk_rdata_o,
    // Literal RAM: stream decoders' writes
    input  logic [ Streams-1:0] lit_wr_req_i,
    input  logic [BlkWordW-1:0] lit_wr_addr_i[Streams],
    input  logic [BlkDataW-1:0] lit_wr_data_i[Streams],
    output logic [ Streams-1:0] lit_wr_gnt_o,
    // Literal RAM: executor's reads
    input  logic                lit_rd_req_i,
    input  logic [BlkWordW-1:0] lit_rd_addr_i,
    output logic [BlkDataW-1:0] lit_rdata_o
);

  logic                bram_req;
  logic [BlkWordW-1:0] bram_addr;
  logic                lram_req;
  logic                lram_we;
  logic [BlkWordW-1:0] lram_addr;
  logic [BlkDataW-1:0] lram_wdata;

  // Block RAM: the copy-in writes; reads by fixed priority, the data to the granted requester
  // in the next cycle
  always_comb begin
    rd_gnt_o = '0;
    for (int i = 0; i < Req; i++) begin
      if (rd_req_i[i] && rd_gnt_o == '0 && !copy_i) rd_gnt_o[i] = 1'b1;
    end
    bram_addr = cap_addr_i;
    for (int i = 0; i < Req; i++) begin
      if (rd_gnt_o[i]) bram_addr = rd_addr_i[i];
    end
    bram_req = cap_we_i || (rd_gnt_o != '0);
  end

  amp_ram_1p #(
      .Words(BlkWords),
      .DataW(BlkDataW)
  ) u_block_ram (
      .clk_i  (clk_i),
      .req_i  (bram_req),
      .we_i   (cap_we_i),
      .addr_i (bram_addr),
      .wdata_i(cap_data_i),
      .rdata_o(blk_rdata_o)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_rvalid_o <= '0;
    end else begin
      rd_rvalid_o <= rd_gnt_o;
    end
  end

  // Literal RAM: stream decoders' writes by fixed priority, else the executor's reads
  always_comb begin
    lit_wr_gnt_o = '0;
    for (int i = 0; i < Streams; i++) begin
      if (lit_wr_req_i[i] && lit_wr_gnt_o == '0) lit_wr_gnt_o[i] = 1'b1;
    end
    lram_we    = (lit_wr_gnt_o != '0);
    lram_addr  = lit_rd_addr_i;
    lram_wdata = lit_wr_data_i[0];
    for (int i = 0; i < Streams; i++) begin
      if (lit_wr_gnt_o[i]) begin
        lram_addr  = lit_wr_addr_i[i];
        lram_wdata = lit_wr_data_i[i];
      end
    end
    lram_req = lram_we || lit_rd_req_i;
  end

  amp_ram_1p #(
      .Words(BlkWords),
      .DataW(BlkDataW)
  ) u_lit_ram (
      .clk_i  (clk_i),
      .req_i  (lram_req),
      .we_i   (lram_we),
      .addr_i (lram_addr),
      .wdata_i(lram_wdata),
      .rdata_o(lit_rdata_o)
  );

endmodule
