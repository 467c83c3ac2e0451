// amp_dbg_win_none: debug-window target of a storage that has no read port: every read is
//   answered as past the end of the target (rsp_err), so DBG_WIN_DATA answers SLVERR.
// Latency: the answer one cycle after the request is taken.
// Handshakes: amp_dbg_win_if (one read outstanding; req_ready while no answer is pending).
module amp_dbg_win_none (
    // Clock and synchronous active-low reset
    input logic              clk_i,
    input logic              rst_ni,
    // Window reads
          amp_dbg_win_if.tgt win
);

  logic rsp_pending_q;
  logic unused_addr;

  // Every address is past the end: the address is not needed.
  assign unused_addr   = ^win.req_addr;

  assign win.req_ready = !rsp_pending_q;
  assign win.rsp_valid = rsp_pending_q;
  assign win.rsp_err   = 1'b1;
  assign win.rsp_data  = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_pending_q <= 1'b0;
    end else begin
      rsp_pending_q <= win.req_valid && win.req_ready;
    end
  end

endmodule
