// amp_macro_1p_model: behavioural model of an ASAP7 one-port fakeram7 macro, for simulation only.
// Function: Depth words of Width bits behind one read/write port. Every input is timed to the
//   rising edge of clk and rd_out is launched from it (the macro's timing view). At a rising
//   edge, ce_in && we_in writes wd_in at addr_in; ce_in && !we_in reads addr_in.
// Latency: the read word is on rd_out after the edge that samples the read, for one cycle.
// Handshakes: none.
// Behaviour that the macro views leave open is made unknown, so that a user depending on it
//   fails in simulation: after an edge with a write or without an access, rd_out changes to
//   an unknown word (no write-through, no held output). Contents start unknown. An unknown
//   word is random under Verilator (two-state) and X in a four-state simulator.
module amp_macro_1p_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    // Clock
    input  logic                     clk,
    // Access port
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Depth)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out
);

  localparam int unsigned Chunks = (Width + 31) / 32;

  if (Depth < 2 || Depth != 2 ** $clog2(Depth) || Width < 1) begin : gen_check_shape
    $fatal(1, "amp_macro_1p_model: Depth must be a power of two >= 2, Width >= 1");
  end

  logic [Width-1:0] mem_q      [Depth];
  // rd_out holds the word of a read made at the last edge.
  logic             rd_fresh_q;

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

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem_q[addr_in];
    else if (rd_fresh_q) rd_out <= unknown_word();
  end

  always_ff @(posedge clk) begin
    rd_fresh_q <= ce_in && !we_in;
  end

endmodule
