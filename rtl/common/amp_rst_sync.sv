// amp_rst_sync: reset synchronizer with asynchronous assertion and synchronous deassertion.
// Function: rst_no goes low as soon as the raw reset rst_ni goes low, without a clock, and
//   goes high Stages clk_i cycles after rst_ni goes high, aligned to clk_i. Every other cell
//   of the design resets synchronously from a reset made by this cell.
// Latency: assertion immediate; deassertion after Stages rising edges of clk_i.
// Handshakes: none.
// This is the only cell with an asynchronous reset: the chain must clear while clk_i may be
//   stopped, and its release must be synchronous so that all flops leave reset in one cycle.
//   The first flop can go metastable on release; the later flops resolve it.
// Naming: the chain register is sync_q, a name no other register uses: the timing constraints
//   find the synchronizer flops by it; its process carries keep, so synthesis keeps every
//   chain flop as written.
module amp_rst_sync #(
    parameter int unsigned Stages = 2
) (
    // Clock of the domain that receives the reset
    input  logic clk_i,
    // Raw asynchronous active-low reset
    input  logic rst_ni,
    // Synchronized active-low reset
    output logic rst_no
);

  if (Stages < 2) begin : gen_check_stages
    $fatal(1, "amp_rst_sync: Stages must be at least 2");
  end

  logic [Stages-1:0] sync_q;

  // keep: synthesis must neither merge this chain with another that samples the same signal
  // nor move logic into it (the chain's flops stay the ones the timing constraints name).
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

endmodule
