// amp_qm_msi: per-queue MSI address and data and count of completion records written
//   (QDONE_COUNT), in one RAM word per queue.
// Function: a read-modify-write pipeline on one read and one write port, for three users:
//   inc_valid_i adds one to the queue's count (O0 reads, O1 adds and writes back); a
//   completion-stage MSI read (msi_rd_en_i, data in O1); a register access (reg_rd_en_i in
//   S1, fields in S2 = O1, where the register writes of MSI_ADDR_LO, MSI_ADDR_HI and MSI_DATA
//   are merged into the word and written). Every user writes, if at all, in the cycle after
//   its read, so the word read in O0 can miss only the write of that same cycle, which is
//   forwarded. init_i writes the reset word at init_idx_i (reset sweep).
// Latency: fields on msi_addr_o, msi_data_o and count_o in the cycle after the read; a count
//   is updated in the cycle after its increment.
// Handshakes: one read a cycle; the increment never waits; msi_rd_en_i only in a cycle without
//   inc_valid_i, reg_rd_en_i only in a cycle without either (the users give way in that
//   order). None of them repeats every cycle, so a register access waits a bounded time.
module amp_qm_msi #(
    parameter int unsigned NumQueues = 64
) (
    // Clock and synchronous active-low reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Reset sweep
    input  logic                                               init_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] init_idx_i,
    // Count increment (a record written without error)
    input  logic                                               inc_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] inc_queue_i,
    // MSI read of the completion stage
    input  logic                                               msi_rd_en_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] msi_rd_queue_i,
    // Register access: read in S1, field writes in S2
    input  logic                                               reg_rd_en_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] reg_queue_i,
    input  logic                                               reg_wr_addr_lo_i,
    input  logic                                               reg_wr_addr_hi_i,
    input  logic                                               reg_wr_data_i,
    input  logic [                                       31:0] reg_wr_value_i,
    // Word read in the previous cycle
    output logic [                                       45:0] msi_addr_o,
    output logic [                                       31:0] msi_data_o,
    output logic [                                       31:0] count_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned CntW = 32;

  // Word: MSI address bits 47..2, MSI data, record count.
  typedef struct packed {
    logic [45:0]     addr;
    logic [31:0]     data;
    logic [CntW-1:0] count;
  } msi_word_t;

  logic                  rd_en;
  logic      [QIdxW-1:0] rd_addr;
  msi_word_t             ram_rd_word;
  msi_word_t             o1_word;
  msi_word_t             wr_word;
  logic                  wr_en;
  logic      [QIdxW-1:0] wr_addr;
  logic                  o1_inc_q;
  logic                  o1_reg_q;
  logic      [QIdxW-1:0] o1_queue_q;
  logic                  fwd_valid_q;
  logic      [QIdxW-1:0] fwd_queue_q;
  msi_word_t             fwd_word_q;

  // O0: one read, the increment first.
  always_comb begin
    rd_en   = inc_valid_i || msi_rd_en_i || reg_rd_en_i;
    rd_addr = inc_valid_i ? inc_queue_i : (msi_rd_en_i ? msi_rd_queue_i : reg_queue_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      o1_inc_q <= 1'b0;
      o1_reg_q <= 1'b0;
    end else begin
      o1_inc_q <= inc_valid_i;
      o1_reg_q <= reg_rd_en_i && !inc_valid_i && !msi_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en) o1_queue_q <= rd_addr;
  end

  // O1: the word with the previous cycle's write forwarded, and the op's write.
  always_comb begin
    o1_word = (fwd_valid_q && (fwd_queue_q == o1_queue_q)) ? fwd_word_q : ram_rd_word;
    wr_word = o1_word;
    if (o1_inc_q) wr_word.count = o1_word.count + 1'b1;
    if (o1_reg_q && reg_wr_addr_lo_i) wr_word.addr[29:0] = reg_wr_value_i[31:2];
    if (o1_reg_q && reg_wr_addr_hi_i) wr_word.addr[45:30] = reg_wr_value_i[15:0];
    if (o1_reg_q && reg_wr_data_i) wr_word.data = reg_wr_value_i;
    wr_en   = init_i || o1_inc_q ||
              (o1_reg_q && (reg_wr_addr_lo_i || reg_wr_addr_hi_i || reg_wr_data_i));
    wr_addr = o1_queue_q;
    if (init_i) begin
      wr_word = '0;
      wr_addr = init_idx_i;
    end
    msi_addr_o = o1_word.addr;
    msi_data_o = o1_word.data;
    count_o    = o1_word.count;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      fwd_queue_q <= wr_addr;
      fwd_word_q  <= wr_word;
    end
  end

  amp_ram_2p #(
      .Words(NumQueues),
      .DataW($bits(msi_word_t))
  ) u_msi_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(ram_rd_word),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_word)
  );

endmodule
