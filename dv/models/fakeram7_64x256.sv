// fakeram7_64x256: simulation model of the ASAP7 macro fakeram7_64x256 (64 words of 256 bits, one
//   read/write port), with the pins of its LEF and Liberty views. Every input is timed to the
//   rising edge of clk; rd_out is launched from it. Behaviour in amp_macro_1p_model.
// Latency: read word on rd_out after the edge that samples the read, for one cycle.
// Handshakes: none. Simulation only: synthesis and layout take the macro's LEF and Liberty.
module fakeram7_64x256 (
    // Clock
    input  logic         clk,      // clock
    // Access port
    input  logic         ce_in,    // access enable
    input  logic         we_in,    // write (with ce_in); read otherwise
    input  logic [  5:0] addr_in,  // word address
    input  logic [255:0] wd_in,    // write data
    output logic [255:0] rd_out    // read data
);

  amp_macro_1p_model #(
      .Depth(64),
      .Width(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
