// Read-DMA requester interface.
//
// A requester asks for a byte range (req_*) and receives it as an in-order byte stream (rsp_*):
// byte 0 of the range is rsp_data[7:0] of the first beat, every beat but the last of a range
// carries DataW/8 bytes, and rsp_last marks the last beat of the range. Several ranges may be
// requested back to back; their streams follow in request order.
//
// An AXI error (SLVERR or DECERR) on any beat of a range ends that range: one beat with rsp_err
// set and rsp_last set is delivered, and the rest of the range is neither delivered nor issued.
// abort (one cycle) cancels every range of the requester; the DMA drains the beats still in
// flight internally and raises idle when none remain. No beat of a cancelled range reaches the
// requester after abort.
//
// Handshakes: req_valid/req_ready and rsp_valid/rsp_ready are AXI-style (valid held until ready,
// payload stable while valid && !ready).
interface amp_rd_if #(
    parameter int unsigned DataW = 256,
    parameter int unsigned AddrW = 48,
    parameter int unsigned LenW  = 32
) (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned BytesW = $clog2(DataBytes + 1);

  // Request.
  logic              req_valid;
  logic              req_ready;
  logic [ AddrW-1:0] req_addr;
  logic [  LenW-1:0] req_len;  // bytes, at least 1

  // Data return.
  logic              rsp_valid;
  logic              rsp_ready;
  logic [ DataW-1:0] rsp_data;
  logic [BytesW-1:0] rsp_bytes;  // valid bytes in this beat, from bit 0 up
  logic              rsp_last;  // last beat of the range
  logic [       1:0] rsp_err;  // amp_axi_resp_e of the failing beat; RespOkay otherwise

  // Cancellation.
  logic              abort;  // one-cycle pulse from the requester
  logic              idle;  // no range of this requester is queued or in flight

  modport requester(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_len,
      input rsp_valid,
      output rsp_ready,
      input rsp_data,
      input rsp_bytes,
      input rsp_last,
      input rsp_err,
      output abort,
      input idle
  );

  modport dma(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_len,
      output rsp_valid,
      input rsp_ready,
      output rsp_data,
      output rsp_bytes,
      output rsp_last,
      output rsp_err,
      input abort,
      output idle
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input req_valid,
      input req_ready,
      input req_addr,
      input req_len,
      input rsp_valid,
      input rsp_ready,
      input rsp_data,
      input rsp_bytes,
      input rsp_last,
      input rsp_err,
      input abort,
      input idle
  );
endinterface
