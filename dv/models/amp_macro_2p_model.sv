// amp_macro_2p_model: behavioural model of an ASAP7 one-read one-write fakeregfile macro, for
//   simulation only.
// Function: Depth words of Width bits. Write port: at a rising edge of wclk, wen_in writes the
//   bits of wdata_in selected by wmask_in at waddr_in. Read port: at a rising edge of rclk,
//   ren_in reads raddr_in. Each input is timed to the clock of its port and rdata_out is
//   launched from rclk (the macro's timing view).
// Latency: the read word is on rdata_out after the rclk edge that samples the read, for one
//   cycle.
// Handshakes: none.
// Behaviour that the macro views leave open is made unknown, so that a user depending on it
//   fails in simulation:
//   - read-during-write: a read of the word written at the same edge returns an unknown word
//     (neither the old nor the new one). The model takes rclk and wclk to be one clock, as the
//     RAM wrappers connect them: a read collides when the write inputs at its rclk edge
//     (wen_in, waddr_in) name its word. Sampling those inputs, not wclk, keeps the check free
//     of races between the two clock pins in an event-driven simulator;
//   - after an rclk edge without a read, rdata_out changes to an unknown word (no held output).
//   Contents start unknown. An unknown word is random under Verilator (two-state) and X in a
//   four-state simulator.
module amp_macro_2p_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    // Read port
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(Depth)-1:0] raddr_in,
    output logic [        Width-1:0] rdata_out,
    // Write port
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Depth)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in
);

  localparam int unsigned Chunks = (Width + 31) / 32;

  if (Depth < 2 || Depth != 2 ** $clog2(Depth) || Width < 1) begin : gen_check_shape
    $fatal(1, "amp_macro_2p_model: Depth must be a power of two >= 2, Width >= 1");
  end

  logic [Width-1:0] mem_q      [Depth];
  // rdata_out holds the word of a read made at the last rclk edge.
  logic             rd_fresh_q;
  logic             rd_collide;

  function automatic logic [Width-1:0] unknown_word();
`ifdef VERILATOR
    logic [Width-1:0] word;
    word = '0;
    repeat (Chunks) word = (word << 32) | Width'($urandom);
    return word;
`else
    return 'x;
`endif
  endfunction

  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  assign rd_collide = wen_in && (waddr_in == raddr_in);

  always_ff @(posedge rclk) begin
    if (ren_in && !rd_collide) rdata_out <= mem_q[raddr_in];
    else if (ren_in || rd_fresh_q) rdata_out <= unknown_word();
  end

  always_ff @(posedge rclk) begin
    rd_fresh_q <= ren_in && !rd_collide;
  end

endmodule
