// amp_credit_cnt: credit counter for credit-based flow control.
// Function: count_o holds the credits available; it starts at MaxCredits after reset, falls
//   by one on take_i and rises by one on give_i (both in one cycle: unchanged).
// Latency: count_o and avail_o are registered and change in the cycle after take_i/give_i.
// Handshakes: the user takes a credit only while avail_o is high and returns each credit it
//   took exactly once. A take with no credit or a give with all credits present is a protocol
//   error flagged by the bound checker; the counter then saturates instead of wrapping.
module amp_credit_cnt #(
    parameter int unsigned MaxCredits = 8
) (
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Credit consume and return
    input  logic                            take_i,
    input  logic                            give_i,
    // Credit status
    output logic                            avail_o,
    output logic [$clog2(MaxCredits+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(MaxCredits + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(MaxCredits);

  if (MaxCredits < 1) begin : gen_check_max
    $fatal(1, "amp_credit_cnt: MaxCredits must be at least 1");
  end

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              count_inc;
  logic              count_dec;

  always_comb begin
    count_inc = give_i && !take_i && (count_q != FullCount);
    count_dec = take_i && !give_i && (count_q != '0);
  end

  always_comb begin
    count_d = count_q;
    if (count_inc) begin
      count_d = count_q + 1'b1;
    end else if (count_dec) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= FullCount;
    end else begin
      count_q <= count_d;
    end
  end

  assign avail_o = (count_q != '0);
  assign count_o = count_q;

endmodule
