// amp_rst_pipe: reset distribution stage, one per unit, behind an amp_rst_sync.
// Function: rst_no goes low as soon as the raw reset rst_ni goes low, without a clock, and
//   goes high Stages clk_i edges after the synchronized reset sync_rst_ni (the output of the
//   domain's amp_rst_sync) goes high. Each unit takes its reset from its own stage, so the
//   synchronizer's output drives only the first flop of each stage, and each stage's output
//   drives one unit with a full clock period.
// Latency: assertion immediate (with rst_ni); release Stages edges after sync_rst_ni rises.
//   Every stage of a domain has the same Stages, so all units of the domain leave reset in
//   the same cycle.
// Handshakes: none.
// The asynchronous clear is the raw reset, as in amp_rst_sync: a stage is cleared from power
//   up without a clock edge, whatever its initial state. The data input is the synchronized
//   reset, so release is synchronous to clk_i and the first flop does not go metastable.
// Naming: the stage register is pipe_q (not sync_q: it is no synchronizer, and the paths
//   into and out of it are timed at one core period). Its process carries keep, so synthesis
//   does not merge the stages of different units, which have the same inputs.
module amp_rst_pipe #(
    parameter int unsigned Stages = 2
) (
    // Clock of the domain
    input  logic clk_i,
    // Raw asynchronous active-low reset (the same input as the domain's amp_rst_sync)
    input  logic rst_ni,
    // Synchronized active-low reset, from the domain's amp_rst_sync
    input  logic sync_rst_ni,
    // Active-low reset of one unit
    output logic rst_no
);

  if (Stages < 1) begin : gen_check_stages
    $fatal(1, "amp_rst_pipe: Stages must be at least 1");
  end

  logic [Stages-1:0] pipe_q;

  // keep: the stages of two units have the same inputs; without it synthesis merges them
  // into one, which would again drive every unit from one flop.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= Stages'({pipe_q, sync_rst_ni});
    end
  end

  assign rst_no = pipe_q[Stages-1];

endmodule
