// amp_clk_gate: integrated clock gate.
// Function: clk_o follows clk_i while the enable is high and stays low otherwise. The enable
//   (en_i or test_en_i) is sampled while clk_i is low, so clk_o has no glitch when the enable
//   changes in the high phase. test_en_i forces the clock on for scan.
// Latency: an enable set before a rising edge of clk_i passes that edge.
// Handshakes: none. en_i must be driven from flops clocked by the rising edge of clk_i.
// Implementation: with AMP_ASAP7_CELLS defined, the ASAP7 integrated clock gate cell
//   ICGx1_ASAP7_75t_R; otherwise a behavioural latch and AND gate for simulation and lint.
module amp_clk_gate (
    // Free-running clock
    input  logic clk_i,
    // Functional enable and scan enable
    input  logic en_i,
    input  logic test_en_i,
    // Gated clock
    output logic clk_o
);

`ifdef AMP_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latch;

  // The only intended latch in the design: transparent while clk_i is low, so the enable is
  // held stable for the whole high phase of clk_i.
  always_latch begin
    if (!clk_i) en_latch = en_i || test_en_i;
  end

  assign clk_o = clk_i && en_latch;
`endif

endmodule
