// amp_enc_merge: one level of the bit-field merge tree of the encoder.
// Function: joins pairs of bit fields: out[i] = in[2i] | in[2i+1] << len(in[2i]), with the sum
//   of the lengths. Bits of a field above its length are zero, so the result keeps that
//   property. The level's input is Num fields of InW bits; its output Num/2 fields of 2*InW.
// Latency: 1 cycle of adv_i. Handshakes: none; the stage loads when adv_i is high.
module amp_enc_merge #(
    parameter int unsigned Num  = 8,
    parameter int unsigned InW  = 32,
    parameter int unsigned LenW = amp_enc_pkg::GrpLenW
) (
    // Clock and synchronous active-low reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Pipeline enable
    input  logic                        adv_i,
    // Input fields
    input  logic                        in_valid_i,
    input  logic [  Num-1:0][  InW-1:0] in_field_i,
    input  logic [  Num-1:0][ LenW-1:0] in_len_i,
    input  logic                        in_align_i,
    input  logic                        in_flush_i,
    // Merged fields
    output logic                        out_valid_o,
    output logic [Num/2-1:0][2*InW-1:0] out_field_o,
    output logic [Num/2-1:0][ LenW-1:0] out_len_o,
    output logic                        out_align_o,
    output logic                        out_flush_o
);

  if (Num < 2 || (Num % 2) != 0) begin : gen_check_num
    $fatal(1, "amp_enc_merge: Num must be even and at least 2");
  end
  if ((1 << LenW) <= 2 * InW) begin : gen_check_len
    $fatal(1, "amp_enc_merge: LenW too narrow for 2 * InW bits");
  end

  logic [Num/2-1:0][2*InW-1:0] field_d;
  logic [Num/2-1:0][ LenW-1:0] len_d;

  always_comb begin
    for (int unsigned i = 0; i < Num / 2; i++) begin
      field_d[i] = (2 * InW)'(in_field_i[2*i]) | ((2 * InW)'(in_field_i[2*i+1]) << in_len_i[2*i]);
      len_d[i]   = in_len_i[2*i] + in_len_i[2*i+1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (adv_i) begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      out_field_o <= field_d;
      out_len_o   <= len_d;
      out_align_o <= in_align_i;
      out_flush_o <= in_flush_i;
    end
  end

endmodule
