// amp_lane_table: hash table of one lane, NB banks of R rows, a bucket per row (stage T).
// Function: a row holds the bucket's epoch and both slots (slot 0 newest, slot 1 older) in one
//   one-read one-write RAM per bank. A row is empty unless its epoch is the current one; a
//   segment advances the epoch when its first window leaves stage T (the previous segment's
//   last windows may still be ahead of it). A bank request reads its row; in the next cycle
//   the row is written with the current epoch, the new slot (position and bytes cut from the
//   lane's window at the owner's offset) as slot 0 and the old slot 0 as slot 1. A request
//   that reads the row written in that cycle takes the written word instead of the RAM's
//   (forwarding), so the RAMs' read-during-write behaviour never matters. After reset, and
//   when the epochs are used up, the table writes every row empty (R cycles, ready_o low).
// Latency: slot data are valid one cycle after the request (RAM read latency); they hold while
//   adv_i is low.
// Handshakes: ready_o high: a segment may start (seg_start_i, counted against the epochs).
//   Reads load only when adv_i is high; the write of a request issues in the cycle after it.
module amp_lane_table #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config),
    localparam int unsigned HE = amp_cfg_pkg::hash_entries(Config),
    localparam int unsigned BankW = $clog2(NB),
    localparam int unsigned RowW = $clog2(HE) - BankW,
    localparam int unsigned Rows = HE / NB,
    localparam int unsigned OffW = $clog2(W),
    localparam int unsigned PosW = 20,
    localparam int unsigned SlotBytes = W + 1,
    localparam int unsigned SlotW = 1 + PosW + SlotBytes * 8
) (
    // Clock and synchronous active-low reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Lane-wide pipeline enable
    input  logic                                 adv_i,
    // Segment control: the lane holds no window (a sweep may start); the table is ready for
    // a segment; a segment command is taken; the window in stage T is a segment's first
    input  logic                                 idle_i,
    output logic                                 ready_o,
    input  logic                                 seg_start_i,
    input  logic                                 first_i,
    // Bank requests from the owner selection: row and owner offset in the window
    input  logic [  NB-1:0]                      req_i,
    input  logic [  NB-1:0][RowW-1:0]            req_row_i,
    input  logic [  NB-1:0][OffW-1:0]            req_off_i,
    // The requesting window one cycle later (with the read data): its position (a multiple
    // of W) and the bytes of windows k .. k+2, 0x00 at or past E
    input  logic [PosW-1:0]                      win_pos_i,
    input  logic [ 3*W-1:0][     7:0]            win_bytes_i,
    // Bucket read results, one cycle after the request: slot 0 and slot 1 as
    // {valid, position, bytes}, valid only for a current row
    output logic [  NB-1:0]                      rd_req_o,
    output logic [  NB-1:0][     1:0][SlotW-1:0] rd_slot_o
);

  // Row layout: {epoch, slot 1 valid, slot 1 position and bytes, slot 0 position and bytes}.
  // Slot 0 of a current row is always valid. Epoch 0 is never current (a swept row).
  localparam int unsigned EpochW = 7;
  localparam int unsigned EntryW = PosW + SlotBytes * 8;
  localparam int unsigned RowBits = EpochW + 1 + 2 * EntryW;
  localparam logic [EpochW-1:0] EpochLast = '1;
  localparam int unsigned SweepW = $clog2(Rows);

  if (Rows < 2 || (Rows & (Rows - 1)) != 0) begin : gen_check_rows
    $fatal(1, "amp_lane_table: HE / NB must be a power of two of at least 2");
  end

  typedef struct packed {
    logic [EpochW-1:0] epoch;
    logic              s1_valid;
    logic [EntryW-1:0] s1;
    logic [EntryW-1:0] s0;
  } row_t;

  if ($bits(row_t) != RowBits) begin : gen_check_row
    $fatal(1, "amp_lane_table: row layout width mismatch");
  end

  // ---------------------------------------------------------------------------------------
  // Epoch and sweep. The sweep runs after reset and whenever the last epoch has been used
  // and the lane is idle; it writes every row of every bank empty, one row a cycle.
  // seg_count_q counts the segments taken since the sweep, epoch_q those whose first window
  // has passed stage T (epoch_q <= seg_count_q; equal when the lane is idle).
  // ---------------------------------------------------------------------------------------
  logic [EpochW-1:0] epoch_q;
  logic [EpochW-1:0] epoch_d;
  logic [EpochW-1:0] seg_count_q;
  logic [EpochW-1:0] seg_count_d;
  logic              sweep_q;
  logic              sweep_d;
  logic [SweepW-1:0] sweep_row_q;
  logic [SweepW-1:0] sweep_row_d;
  logic              sweep_end;

  always_comb begin
    sweep_end   = sweep_q && (sweep_row_q == SweepW'(Rows - 1));
    sweep_d     = sweep_q ? !sweep_end : (idle_i && (seg_count_q == EpochLast));
    sweep_row_d = sweep_q ? sweep_row_q + 1'b1 : '0;
    epoch_d     = epoch_q;
    seg_count_d = seg_count_q;
    if (sweep_end) begin
      epoch_d     = '0;
      seg_count_d = '0;
    end else begin
      if (adv_i && first_i) epoch_d = epoch_q + 1'b1;
      if (seg_start_i) seg_count_d = seg_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      seg_count_q <= '0;
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else begin
      epoch_q     <= epoch_d;
      seg_count_q <= seg_count_d;
      sweep_q     <= sweep_d;
      sweep_row_q <= sweep_row_d;
    end
  end

  assign ready_o = !sweep_q && (seg_count_q != EpochLast);

  // ---------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < NB; b++) begin : gen_bank
    logic access;

    assign access = adv_i && req_i[b];

    // Pending write: the request of the previous cycle, written in this one
    logic            wr_pend_q;
    logic [RowW-1:0] wr_row_q;
    logic [OffW-1:0] wr_off_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wr_pend_q <= 1'b0;
      end else begin
        wr_pend_q <= access;
      end
    end

    always_ff @(posedge clk_i) begin
      if (access) begin
        wr_row_q <= req_row_i[b];
        wr_off_q <= req_off_i[b];
      end
    end

    // Read data of the request: the RAM's word, or the word written in the cycle of the
    // read (forwarded). fwd_q loads with the read and holds while adv_i is low, as the RAM
    // data do; fwd_row_q loads the written word only in the cycle of such a read.
    logic fwd_d;
    logic fwd_q;
    row_t fwd_row_q;
    row_t ram_row;
    row_t cur_row;
    row_t wr_row_data;

    assign fwd_d = wr_pend_q && (wr_row_q == req_row_i[b]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fwd_q <= 1'b0;
      end else if (access) begin
        fwd_q <= fwd_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (access && fwd_d) fwd_row_q <= wr_row_data;
    end

    // Current row and the insertion: slot 0 = the owner, slot 1 = the old slot 0 (valid when
    // the row was current).
    logic row_current;

    always_comb begin
      cur_row              = fwd_q ? fwd_row_q : ram_row;
      row_current          = (cur_row.epoch == epoch_q);
      wr_row_data.epoch    = epoch_q;
      wr_row_data.s1_valid = row_current;
      wr_row_data.s1       = cur_row.s0;
      wr_row_data.s0       = {win_pos_i[PosW-1:OffW], wr_off_q, win_bytes_i[wr_off_q+:SlotBytes]};
    end

    // RAM port: the sweep owns the write port while it runs (no request is made then)
    logic            ram_wr_en;
    logic [RowW-1:0] ram_wr_addr;
    row_t            ram_wr_data;

    always_comb begin
      ram_wr_en   = wr_pend_q || sweep_q;
      ram_wr_addr = sweep_q ? RowW'(sweep_row_q) : wr_row_q;
      ram_wr_data = sweep_q ? '0 : wr_row_data;
    end

    amp_ram_2p #(
        .Words(Rows),
        .DataW(RowBits)
    ) u_row_ram (
        .clk_i    (clk_i),
        .rd_en_i  (access),
        .rd_addr_i(req_row_i[b]),
        .rd_data_o(ram_row),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data)
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_req_o[b] <= 1'b0;
      end else if (adv_i) begin
        rd_req_o[b] <= req_i[b];
      end
    end

    assign rd_slot_o[b][0] = {row_current, cur_row.s0};
    assign rd_slot_o[b][1] = {row_current && cur_row.s1_valid, cur_row.s1};
  end

  // Window positions are multiples of W: the low bits of the base are zero.
  logic unused_pos;
  assign unused_pos = ^win_pos_i[OffW-1:0];

endmodule
