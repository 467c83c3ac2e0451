// amp_reg_slice: valid/ready pipeline register with a skid buffer.
// Function: registers the data, valid and ready paths of a valid/ready channel. A second
//   (skid) register takes the word that arrives in the cycle the output stalls, because
//   in_ready_o is a register output and so can only fall one cycle later.
// Latency: one cycle from input to output when the output is not stalled.
// Handshakes: input accepted when in_valid_i && in_ready_o; output taken when
//   out_valid_o && out_ready_i. One word per cycle is sustained. in_ready_o, out_valid_o and
//   out_data_o come straight from registers: no combinational path crosses the slice.
module amp_reg_slice #(
    parameter int unsigned Width = 8
) (
    // Clock and synchronous active-low reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Input channel
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    // Output channel
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  if (Width < 1) begin : gen_check_width
    $fatal(1, "amp_reg_slice: Width must be at least 1");
  end

  logic             out_valid_q;
  logic             out_valid_d;
  logic [Width-1:0] out_data_q;
  logic [Width-1:0] out_data_d;
  logic             out_load;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [Width-1:0] skid_data_q;
  logic             skid_load;
  logic             in_fire;

  // The skid register is empty exactly when the input may be accepted.
  always_comb begin
    in_ready_o = !skid_valid_q;
    in_fire    = in_valid_i && in_ready_o;
  end

  // The output register loads whenever it is empty or its word is taken this cycle; it takes
  // the skid word first, so order is kept.
  always_comb begin
    out_load    = !out_valid_q || out_ready_i;
    out_valid_d = skid_valid_q || in_valid_i;
    out_data_d  = skid_valid_q ? skid_data_q : in_data_i;
  end

  // The skid register fills when a word is accepted while the output stalls, and empties when
  // the output register takes its word.
  always_comb begin
    skid_load    = in_fire && !out_load;
    skid_valid_d = skid_valid_q;
    if (skid_load) begin
      skid_valid_d = 1'b1;
    end else if (out_load) begin
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) out_data_q <= out_data_d;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) skid_data_q <= in_data_i;
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

endmodule
