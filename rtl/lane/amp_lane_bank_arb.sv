// amp_lane_bank_arb: per-bank owner selection, shared reads and bank-indexed steering (stage A).
// Function: for each bank, the lowest hashed position of the window with that bank owns it.
//   Another hashed position of the bank whose row equals the owner's row shares the owner's
//   read (it looks up the same bucket and does not insert); the other hashed positions of the
//   bank are dropped and counted. Each bank's request (row and the owner's offset in the
//   window; the table cuts the owner's bytes from the lane's window) is a W:1 multiplexer
//   selected by the bank's owner one-hot, so no position-to-bank crossbar exists. Each
//   position keeps its bank number and a look-up flag (owner or sharer) for the compare.
// Latency: one cycle. Handshakes: none; the request and drop registers load every cycle (no
//   request and no drop without a window), the others with a window.
module amp_lane_bank_arb #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config),
    localparam int unsigned HE = amp_cfg_pkg::hash_entries(Config),
    localparam int unsigned BankW = $clog2(NB),
    localparam int unsigned RowW = $clog2(HE) - BankW,
    localparam int unsigned DropW = $clog2(W + 1),
    localparam int unsigned OffW = $clog2(W)
) (
    // Clock and synchronous active-low reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Hashed window: hash results
    input  logic                        job_valid_i,
    input  logic [    W-1:0]            hashed_i,
    input  logic [    W-1:0][BankW-1:0] bank_i,
    input  logic [    W-1:0][ RowW-1:0] row_i,
    // Bank requests (registered): row and the owner's offset in the window
    output logic [   NB-1:0]            req_o,
    output logic [   NB-1:0][ RowW-1:0] req_row_o,
    output logic [   NB-1:0][ OffW-1:0] req_off_o,
    // Per position: look-up flag (owner or sharer) and bank (registered), for the compare
    output logic [    W-1:0]            lookup_o,
    output logic [    W-1:0][BankW-1:0] lookup_bank_o,
    // Positions dropped in this window (registered, 0 when no window)
    output logic [DropW-1:0]            drop_count_o
);

  // Owner one-hot per bank: position p owns bank b when it hashes to b and no lower hashed
  // position does.
  logic [NB-1:0][W-1:0] hit;
  logic [NB-1:0][W-1:0] owner;
  logic [NB-1:0]        taken;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      taken[b] = 1'b0;
      for (int unsigned p = 0; p < W; p++) begin
        hit[b][p]   = job_valid_i && hashed_i[p] && (bank_i[p] == BankW'(b));
        owner[b][p] = hit[b][p] && !taken[b];
        taken[b]    = taken[b] || hit[b][p];
      end
    end
  end

  // Bank-indexed steering: AND-OR of the positions' fields under each bank's owner one-hot
  logic [NB-1:0][RowW-1:0] row_d;
  logic [NB-1:0][OffW-1:0] off_d;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      row_d[b] = '0;
      off_d[b] = '0;
      for (int unsigned p = 0; p < W; p++) begin
        if (owner[b][p]) begin
          row_d[b] = row_d[b] | row_i[p];
          off_d[b] = off_d[b] | OffW'(p);
        end
      end
    end
  end

  // Per position: owner flag, shared read (same bank and row as the bank's owner) and drop
  // count. A sharer's row is compared with the owner's row as steered to its bank.
  logic [    W-1:0] own_d;
  logic [    W-1:0] share_d;
  logic [    W-1:0] lookup_d;
  logic [    W-1:0] drop_d;
  logic [DropW-1:0] drop_count_d;

  always_comb begin
    own_d = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      own_d = own_d | owner[b];
    end
    for (int unsigned p = 0; p < W; p++) begin
      share_d[p] = job_valid_i && hashed_i[p] && !own_d[p] && (row_d[bank_i[p]] == row_i[p]);
    end
    lookup_d     = own_d | share_d;
    drop_d       = (job_valid_i ? hashed_i : '0) & ~lookup_d;
    drop_count_d = '0;
    for (int unsigned p = 0; p < W; p++) begin
      drop_count_d = drop_count_d + DropW'(drop_d[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_o        <= '0;
      drop_count_o <= '0;
    end else begin
      req_o        <= taken;
      drop_count_o <= drop_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      req_row_o     <= row_d;
      req_off_o     <= off_d;
      lookup_o      <= lookup_d;
      lookup_bank_o <= bank_i;
    end
  end

endmodule
