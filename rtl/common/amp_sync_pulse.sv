// amp_sync_pulse: toggle pulse synchronizer.
// Function: each one-cycle src_pulse_i flips a toggle flop in the source domain; the toggle
//   passes an amp_sync_2ff into the destination domain, where each edge of it gives one
//   one-cycle dst_pulse_o.
// Latency: 2 to 3 dst_clk_i cycles after the source pulse (plus one source cycle).
// Handshakes: none. Source pulses must be at least three dst_clk_i cycles plus one
//   src_clk_i cycle apart; closer pulses cancel in pairs. Use amp_sync_handshake or
//   amp_fifo_async where events can come faster.
// Reset: both resets must be asserted together, or a pulse in flight may be lost or doubled.
module amp_sync_pulse (
    // Source domain
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    // Destination domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  logic src_toggle_q;
  logic dst_toggle_sync;
  logic dst_toggle_q;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  amp_sync_2ff #(
      .Width (1),
      .Stages(2)
  ) u_sync_toggle (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle_sync)
  );

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle_sync;
    end
  end

  assign dst_pulse_o = dst_toggle_sync ^ dst_toggle_q;

endmodule
