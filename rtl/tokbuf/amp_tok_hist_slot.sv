// amp_tok_hist_slot: one literal/length sub-histogram of the token buffer (one row position).
// Function: an amp_ram_2p of 2**AddrW words of K bins of SubW bits, updated by one operation
//   a cycle: an increment of one bin (op_inc_i, bin op_bin_i of word op_addr_i), or a read
//   of a word (op_inc_i low: the word is shown on word_o and written back as zero, or
//   unchanged with op_keep_i).
//   Every operation is a read-modify-write: read (A stage), add (M stage), write (W stage).
//   The two operations ahead of a read may hit its word before their writes reach the RAM
//   (the one ahead writes a cycle after the read, the one two ahead in the cycle of the read,
//   whose data a macro leaves undefined); their new words are forwarded, the newer first, so
//   the RAM data of such a read is never used. The word is therefore always exact.
// Latency: an operation presented in cycle n is read at the end of n+1, its word (before the
//   update) is on word_o in cycle n+2 (word_valid_o), and the RAM is written at the end of n+3.
// Handshakes: none; one operation a cycle, every cycle. The caller never lets a count pass
//   2**SubW - 1.
module amp_tok_hist_slot #(
    parameter  int unsigned K     = 8,
    parameter  int unsigned SubW  = 12,
    parameter  int unsigned AddrW = 7,
    localparam int unsigned BinW  = $clog2(K),
    localparam int unsigned WordW = K * SubW
) (
    // Clock and synchronous active-low reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Operation
    input  logic             op_valid_i,
    input  logic             op_inc_i,
    input  logic             op_keep_i,
    input  logic [AddrW-1:0] op_addr_i,
    input  logic [ BinW-1:0] op_bin_i,
    // Word of the operation in its M stage (before the update)
    output logic             word_valid_o,
    output logic [WordW-1:0] word_o
);

  if (K < 2 || (1 << BinW) != K) begin : gen_check_k
    $fatal(1, "amp_tok_hist_slot: K must be a power of two of at least 2");
  end
  if (SubW < 1 || AddrW < 1) begin : gen_check_widths
    $fatal(1, "amp_tok_hist_slot: SubW and AddrW must be at least 1");
  end

  // A stage: the operation register drives the RAM read port.
  logic             a_valid_q;
  logic             a_inc_q;
  logic             a_keep_q;
  logic [AddrW-1:0] a_addr_q;
  logic [ BinW-1:0] a_bin_q;
  // M stage: RAM data, forwarding, update.
  logic             m_valid_q;
  logic             m_inc_q;
  logic             m_keep_q;
  logic [AddrW-1:0] m_addr_q;
  logic [ BinW-1:0] m_bin_q;
  logic             m_fwd_w_q;
  logic             m_fwd_d_q;
  // W stage: the write register drives the RAM write port; D holds the word written last.
  logic             w_valid_q;
  logic [AddrW-1:0] w_addr_q;
  logic [WordW-1:0] w_data_q;
  logic [WordW-1:0] d_data_q;
  logic [WordW-1:0] ram_rd_data;

  amp_ram_2p #(
      .Words(1 << AddrW),
      .DataW(WordW)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (a_valid_q),
      .rd_addr_i(a_addr_q),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (w_valid_q),
      .wr_addr_i(w_addr_q),
      .wr_data_i(w_data_q)
  );

  // Forwarding compares, made while the operation reads: the operation now in M will be in W
  // (w_data_q) when this one is in M; the one now in W will have been written, its word in
  // d_data_q.
  logic fwd_w_d;
  logic fwd_d_d;

  always_comb begin
    fwd_w_d = m_valid_q && (m_addr_q == a_addr_q);
    fwd_d_d = w_valid_q && (w_addr_q == a_addr_q);
  end

  // Update: the word before the operation, and the word written back.
  logic [WordW-1:0] base;
  logic [WordW-1:0] upd;

  always_comb begin
    if (m_fwd_w_q) begin
      base = w_data_q;
    end else if (m_fwd_d_q) begin
      base = d_data_q;
    end else begin
      base = ram_rd_data;
    end
    upd = '0;
    if (m_inc_q) begin
      for (int unsigned b = 0; b < K; b++) begin
        upd[b*SubW+:SubW] = base[b*SubW+:SubW] + SubW'(m_bin_q == BinW'(b));
      end
    end else if (m_keep_q) begin
      upd = base;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      m_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      a_valid_q <= op_valid_i;
      m_valid_q <= a_valid_q;
      w_valid_q <= m_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      a_inc_q  <= op_inc_i;
      a_keep_q <= op_keep_i;
      a_addr_q <= op_addr_i;
      a_bin_q  <= op_bin_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      m_inc_q   <= a_inc_q;
      m_keep_q  <= a_keep_q;
      m_addr_q  <= a_addr_q;
      m_bin_q   <= a_bin_q;
      m_fwd_w_q <= fwd_w_d;
      m_fwd_d_q <= fwd_d_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_valid_q) begin
      w_addr_q <= m_addr_q;
      w_data_q <= upd;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_valid_q) d_data_q <= w_data_q;
  end

  assign word_valid_o = m_valid_q;
  assign word_o       = base;

endmodule
