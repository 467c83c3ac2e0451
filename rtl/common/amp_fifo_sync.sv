// amp_fifo_sync: synchronous FIFO with flop storage and first-word fall-through.
// Function: holds up to Depth entries of Width bits; rd_data_o shows the oldest entry whenever
//   rd_valid_o is high. Depth is any value >= 1: pointers wrap by compare, not by modulo.
// Latency: a word written in cycle n is visible on the read port in cycle n+1.
// Handshakes: a write happens when wr_valid_i && wr_ready_o, a read when
//   rd_valid_o && rd_ready_i. wr_ready_o is high when the FIFO is not full, and also when it is
//   full and a read happens in the same cycle, so one write and one read per cycle are
//   sustained at every level (Depth = 1 included). This gives a combinational path
//   rd_ready_i -> wr_ready_o when full; place an amp_reg_slice where that path is too long.
// level_o: entries held, registered.
// Storage: flops, intended for small FIFOs (up to a few hundred bits). Deep FIFOs use
//   amp_fifo_ram, which keeps its entries in an amp_ram_2p.
module amp_fifo_sync #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    // Clock and synchronous active-low reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Write port
    input  logic                       wr_valid_i,
    output logic                       wr_ready_o,
    input  logic [          Width-1:0] wr_data_i,
    // Read port
    output logic                       rd_valid_o,
    input  logic                       rd_ready_i,
    output logic [          Width-1:0] rd_data_o,
    // Status
    output logic [$clog2(Depth+1)-1:0] level_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  if (Depth < 1) begin : gen_check_depth
    $fatal(1, "amp_fifo_sync: Depth must be at least 1");
  end
  if (Width < 1) begin : gen_check_width
    $fatal(1, "amp_fifo_sync: Width must be at least 1");
  end

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  logic full;
  logic wr_fire;
  logic rd_fire;

  // Handshake
  always_comb begin
    full       = (level_q == FullLevel);
    rd_valid_o = (level_q != '0);
    wr_ready_o = !full || rd_ready_i;
    wr_fire    = wr_valid_i && wr_ready_o;
    rd_fire    = rd_valid_o && rd_ready_i;
  end

  // Pointer increment with wrap at Depth - 1
  always_comb begin
    wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
  end

  // Level: up on write only, down on read only, unchanged on both
  always_comb begin
    level_d = level_q;
    if (wr_fire && !rd_fire) begin
      level_d = level_q + 1'b1;
    end else if (rd_fire && !wr_fire) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (wr_fire) begin
      wr_ptr_q <= wr_ptr_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
    end else if (rd_fire) begin
      rd_ptr_q <= rd_ptr_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // Storage. When full, a write and a read in the same cycle address the same entry: the read
  // takes the old word this cycle and the write replaces it at the clock edge.
  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    logic entry_we;
    assign entry_we = wr_fire && (wr_ptr_q == PtrW'(i));
    always_ff @(posedge clk_i) begin
      if (entry_we) mem_q[i] <= wr_data_i;
    end
  end

  if (Depth == 1) begin : gen_rd_single
    logic unused_rd_ptr;
    assign unused_rd_ptr = rd_ptr_q[0];
    assign rd_data_o = mem_q[0];
  end else begin : gen_rd_mux
    assign rd_data_o = mem_q[rd_ptr_q];
  end

  assign level_o = level_q;

endmodule
