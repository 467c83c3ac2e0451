// amp_qm_cnt: per-queue count of completion records written (QDONE_COUNT), in a RAM.
// Function: inc_valid_i adds one to the count of inc_queue_i by a read-modify-write: I0 reads,
//   I1 adds one and writes. The RAM returns the old word on a read of the address written in
//   the same cycle, so I1 takes the value written in the previous cycle (I2) when it is the
//   same queue. init_i writes zero at init_idx_i (reset sweep). The register read port shares
//   the RAM read port: rd_en_i only in a cycle without inc_valid_i.
// Latency: a count is updated two cycles after its increment; rd_data_o in the cycle after
//   rd_en_i (a read may miss an increment still in I1).
// Handshakes: none; one increment per cycle at most.
module amp_qm_cnt #(
    parameter int unsigned NumQueues = 64
) (
    // Clock and synchronous active-low reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Reset sweep
    input  logic                                               init_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] init_idx_i,
    // Increment
    input  logic                                               inc_valid_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] inc_queue_i,
    // Register read
    input  logic                                               rd_en_i,
    input  logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] rd_queue_i,
    output logic [                                       31:0] rd_data_o
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned CntW = 32;

  logic             ram_rd_en;
  logic [QIdxW-1:0] ram_rd_addr;
  logic [ CntW-1:0] ram_rd_data;
  logic             ram_wr_en;
  logic [QIdxW-1:0] ram_wr_addr;
  logic [ CntW-1:0] ram_wr_data;
  logic             inc1_valid_q;
  logic [QIdxW-1:0] inc1_queue_q;
  logic             inc2_valid_q;
  logic [QIdxW-1:0] inc2_queue_q;
  logic [ CntW-1:0] inc2_value_q;
  logic [ CntW-1:0] inc1_base;
  logic [ CntW-1:0] inc1_value;

  always_comb begin
    ram_rd_en   = inc_valid_i || rd_en_i;
    ram_rd_addr = inc_valid_i ? inc_queue_i : rd_queue_i;
    inc1_base   = (inc2_valid_q && (inc2_queue_q == inc1_queue_q)) ? inc2_value_q : ram_rd_data;
    inc1_value  = inc1_base + 1'b1;
    ram_wr_en   = init_i || inc1_valid_q;
    ram_wr_addr = init_i ? init_idx_i : inc1_queue_q;
    ram_wr_data = init_i ? '0 : inc1_value;
    rd_data_o   = ram_rd_data;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inc1_valid_q <= 1'b0;
      inc2_valid_q <= 1'b0;
    end else begin
      inc1_valid_q <= inc_valid_i;
      inc2_valid_q <= inc1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inc_valid_i) inc1_queue_q <= inc_queue_i;
  end

  always_ff @(posedge clk_i) begin
    if (inc1_valid_q) begin
      inc2_queue_q <= inc1_queue_q;
      inc2_value_q <= inc1_value;
    end
  end

  amp_ram_2p #(
      .Words(NumQueues),
      .DataW(CntW)
  ) u_cnt_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

endmodule
