// amp_sync_2ff: multi-flop synchronizer, one independent chain of Stages flops per bit.
// Function: brings d_i from another clock domain into clk_i. Each bit is synchronized on its
//   own, so a multi-bit d_i is only safe when at most one bit changes between samples (a Gray
//   code) or when the bus is quasi-static and is read after a synchronized qualifier.
// Latency: Stages to Stages + 1 clk_i cycles, depending on where the change falls.
// Handshakes: none. q_o resets to zero.
// Hazards: the first flop may go metastable; the later flops give it Stages - 1 cycles to
//   settle. d_i must come straight from a flop of the source domain (no logic in front), and
//   the layout keeps the chain flops next to each other.
// Naming: the chain register is sync_q, a name no other register uses: the timing constraints
//   find the synchronizer flops by it; its process carries keep, so synthesis keeps every
//   chain flop as written.
module amp_sync_2ff #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Stages = 2
) (
    // Destination clock and synchronous active-low reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Asynchronous input and synchronized output
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  if (Width < 1) begin : gen_check_width
    $fatal(1, "amp_sync_2ff: Width must be at least 1");
  end
  if (Stages < 2) begin : gen_check_stages
    $fatal(1, "amp_sync_2ff: Stages must be at least 2");
  end

  logic [Stages-1:0][Width-1:0] sync_q;

  // keep: synthesis must neither merge this chain with another that samples the same signal
  // nor move logic into it (the chain's flops stay the ones the timing constraints name).
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], d_i};
    end
  end

  assign q_o = sync_q[Stages-1];

endmodule
