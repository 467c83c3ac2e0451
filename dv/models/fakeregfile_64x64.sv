// fakeregfile_64x64: simulation model of the ASAP7 macro fakeregfile_64x64 (64 words of 64 bits, one
//   read port and one write port), with the pins of its LEF and Liberty views. Read inputs are
//   timed to the rising edge of rclk, write inputs to that of wclk; rdata_out is launched from
//   rclk. Behaviour, including read-during-write, in amp_macro_2p_model.
// Latency: read word on rdata_out after the rclk edge that samples the read, for one cycle.
// Handshakes: none. Simulation only: synthesis and layout take the macro's LEF and Liberty.
module fakeregfile_64x64 (
    // Read port
    input  logic        rclk,       // read clock
    input  logic        ren_in,     // read enable
    input  logic [ 5:0] raddr_in,   // read address
    output logic [63:0] rdata_out,  // read data
    // Write port
    input  logic        wclk,       // write clock
    input  logic        wen_in,     // write enable
    input  logic [ 5:0] waddr_in,   // write address
    input  logic [63:0] wdata_in,   // write data
    input  logic [63:0] wmask_in    // write mask, one bit per data bit
);

  amp_macro_2p_model #(
      .Depth(64),
      .Width(64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
