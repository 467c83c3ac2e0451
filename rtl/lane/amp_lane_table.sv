// amp_lane_table: hash table of one lane, NB banks of R rows, a bucket per row (stages B, C1).
// Function: a row holds the bucket's epoch and both slots (slot 0 newest, slot 1 older) in one
//   one-read one-write RAM per bank. Each bank registers its request from the owner selection
//   (stage B, beside its RAM) and reads its row from that register. In the next cycle (C1) the
//   row is written with the current epoch, the new slot (position and bytes cut from the
//   lane's window at the owner's offset) as slot 0 and the old slot 0 as slot 1; a request
//   that reads the row written in that cycle takes the written word instead of the RAM's
//   (forwarding), so the RAMs' read-during-write behaviour never matters. A row is empty
//   unless its epoch is the current one; a segment advances the epoch when its first window
//   is in B. After reset, and when the epochs are used up, every row is written empty (R
//   cycles, ready_o low). Debug reads (win) use a RAM's read port in cycles without a request.
// Latency: slot data one cycle after the B register (RAM read latency); a debug answer three
//   cycles after its request is taken when the read port is free (later while windows pass).
// Handshakes: ready_o high: a segment may start (seg_start_i, counted against the epochs).
//   win per amp_dbg_win_if (one read outstanding).
module amp_lane_table #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config),
    localparam int unsigned HE = amp_cfg_pkg::hash_entries(Config),
    localparam int unsigned BankW = $clog2(NB),
    localparam int unsigned RowW = $clog2(HE) - BankW,
    localparam int unsigned Rows = HE / NB,
    localparam int unsigned OffW = $clog2(W),
    localparam int unsigned PosW = amp_pkg::LanePosW,
    localparam int unsigned SlotBytes = W + 1,
    localparam int unsigned SlotW = 1 + PosW + SlotBytes * 8
) (
    // Clock and synchronous active-low reset
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Segment control: the lane holds no window (a sweep may start); the table is ready for
    // a segment; a segment command is taken; the window in stage B is a segment's first
    input  logic                                              idle_i,
    output logic                                              ready_o,
    input  logic                                              seg_start_i,
    input  logic                                              first_i,
    // Bank requests from the owner selection (stage A registers): row and owner offset
    input  logic              [  NB-1:0]                      req_i,
    input  logic              [  NB-1:0][RowW-1:0]            req_row_i,
    input  logic              [  NB-1:0][OffW-1:0]            req_off_i,
    // The requesting window in C1 (with the read data): its position (a multiple of W) and
    // the bytes of windows k .. k+2, 0x00 at or past E
    input  logic              [PosW-1:0]                      win_pos_i,
    input  logic              [ 3*W-1:0][     7:0]            win_bytes_i,
    // Bucket read results in C1: slot 0 and slot 1 as {valid, position, bytes}, valid only
    // for a current row; rd_req_o: the bank was read for a window
    output logic              [  NB-1:0]                      rd_req_o,
    output logic              [  NB-1:0][     1:0][SlotW-1:0] rd_slot_o,
    // Debug window reads of the rows
           amp_dbg_win_if.tgt                                 win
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
  // has passed stage B (epoch_q <= seg_count_q; equal when the lane is idle).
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
      if (first_i) epoch_d = epoch_q + 1'b1;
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
  // Debug reads. Word address = (bank * Rows + row) * RowWords + word (doc/units/
  // match_search_lane.rst, "Debug window"). A taken request waits in dbg_pend_q until the
  // read port is free: no request in B, no write in this cycle (that of the previous cycle's
  // request), no sweep. The read is issued then and the word answered two cycles later.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SlotWords = 1 + (SlotBytes + 3) / 4;
  localparam int unsigned RowWordsUsed = 1 + 2 * SlotWords;
  localparam int unsigned WordSelW = $clog2(RowWordsUsed);
  localparam int unsigned RowWords = 1 << WordSelW;
  localparam int unsigned DbgAddrW = amp_pkg::DbgWinAddrW;
  localparam int unsigned TableWordW = BankW + RowW + WordSelW;
  localparam int unsigned PosPadW = 31 - PosW;

  if (TableWordW > DbgAddrW || PosW > 31) begin : gen_check_dbg
    $fatal(1, "amp_lane_table: the table does not fit the debug window's word address");
  end

  logic                          dbg_pend_q;
  logic                          dbg_issue;
  logic                          dbg_data_q;
  logic                          dbg_rsp_q;
  logic                          dbg_err_q;
  logic [   BankW-1:0]           dbg_bank_q;
  logic [    RowW-1:0]           dbg_row_q;
  logic [WordSelW-1:0]           dbg_word_q;
  logic [        31:0]           dbg_rsp_data_q;
  logic [      NB-1:0]           wr_pend;
  logic                          port_free;
  logic [      NB-1:0]           req_q;
  logic [      NB-1:0][RowW-1:0] row_q;
  logic [      NB-1:0][OffW-1:0] off_q;

  // Nothing reads a RAM's output in the cycle after a debug read (no request was in B), and
  // no write runs beside it, so the debug read never meets a write of the same row.
  always_comb begin
    win.req_ready = !dbg_pend_q && !dbg_data_q && !dbg_rsp_q;
    port_free     = !(|req_q) && !(|wr_pend) && !sweep_q;
    dbg_issue     = dbg_pend_q && port_free && !dbg_err_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dbg_pend_q <= 1'b0;
      dbg_data_q <= 1'b0;
      dbg_rsp_q  <= 1'b0;
    end else begin
      if (win.req_valid && win.req_ready) begin
        dbg_pend_q <= 1'b1;
      end else if (dbg_issue || dbg_err_q) begin
        dbg_pend_q <= 1'b0;
      end
      dbg_data_q <= dbg_issue;
      dbg_rsp_q  <= dbg_data_q || (dbg_pend_q && dbg_err_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (win.req_valid && win.req_ready) begin
      dbg_err_q  <= (win.req_addr >> TableWordW) != '0;
      dbg_bank_q <= win.req_addr[WordSelW+RowW+:BankW];
      dbg_row_q  <= win.req_addr[WordSelW+:RowW];
      dbg_word_q <= win.req_addr[WordSelW-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------
  row_t [NB-1:0] ram_row;

  for (genvar b = 0; b < NB; b++) begin : gen_bank
    // B: the bank's request register, beside its RAM
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        req_q[b] <= 1'b0;
      end else begin
        req_q[b] <= req_i[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i[b]) begin
        row_q[b] <= req_row_i[b];
        off_q[b] <= req_off_i[b];
      end
    end

    // Pending write: the request of the previous cycle, written in this one
    logic            wr_pend_q;
    logic [RowW-1:0] wr_row_q;
    logic [OffW-1:0] wr_off_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wr_pend_q <= 1'b0;
      end else begin
        wr_pend_q <= req_q[b];
      end
    end

    assign wr_pend[b] = wr_pend_q;

    always_ff @(posedge clk_i) begin
      if (req_q[b]) begin
        wr_row_q <= row_q[b];
        wr_off_q <= off_q[b];
      end
    end

    // Read data of the request: the RAM's word, or the word written in the cycle of the
    // read (forwarded); fwd_row_q loads the written word only in the cycle of such a read.
    logic fwd_d;
    logic fwd_q;
    row_t fwd_row_q;
    row_t cur_row;
    row_t wr_row_data;

    assign fwd_d = wr_pend_q && (wr_row_q == row_q[b]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fwd_q <= 1'b0;
      end else if (req_q[b]) begin
        fwd_q <= fwd_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_q[b] && fwd_d) fwd_row_q <= wr_row_data;
    end

    // Current row and the insertion: slot 0 = the owner, slot 1 = the old slot 0 (valid when
    // the row was current).
    logic row_current;

    always_comb begin
      cur_row              = fwd_q ? fwd_row_q : ram_row[b];
      row_current          = (cur_row.epoch == epoch_q);
      wr_row_data.epoch    = epoch_q;
      wr_row_data.s1_valid = row_current;
      wr_row_data.s1       = cur_row.s0;
      wr_row_data.s0       = {win_pos_i[PosW-1:OffW], wr_off_q, win_bytes_i[wr_off_q+:SlotBytes]};
    end

    // RAM ports: the sweep owns the write port while it runs (no request is made then); a
    // debug read takes the read port only in a cycle without a request (dbg_issue).
    logic            ram_rd_en;
    logic [RowW-1:0] ram_rd_addr;
    logic            ram_wr_en;
    logic [RowW-1:0] ram_wr_addr;
    row_t            ram_wr_data;

    always_comb begin
      ram_rd_en   = req_q[b] || (dbg_issue && (dbg_bank_q == BankW'(b)));
      ram_rd_addr = req_q[b] ? row_q[b] : dbg_row_q;
      ram_wr_en   = wr_pend_q || sweep_q;
      ram_wr_addr = sweep_q ? RowW'(sweep_row_q) : wr_row_q;
      ram_wr_data = sweep_q ? '0 : wr_row_data;
    end

    amp_ram_2p #(
        .Words(Rows),
        .DataW(RowBits)
    ) u_row_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd_en),
        .rd_addr_i(ram_rd_addr),
        .rd_data_o(ram_row[b]),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data)
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_req_o[b] <= 1'b0;
      end else begin
        rd_req_o[b] <= req_q[b];
      end
    end

    assign rd_slot_o[b][0] = {row_current, cur_row.s0};
    assign rd_slot_o[b][1] = {row_current && cur_row.s1_valid, cur_row.s1};
  end

  // ---------------------------------------------------------------------------------------
  // Debug answer: the read row of the addressed bank cut into 32-bit words. Word 0: epoch
  // (bits 6:0), slot 1 valid field (8), row current (16: the row's epoch is the table's, which
  // is not 0), the table's epoch (30:24). Then per slot (0, then 1): {slot valid (31),
  // position (PosW-1:0)} and the slot's bytes, four to a word from byte 0 in bits 7:0. Words
  // past these read 0.
  // ---------------------------------------------------------------------------------------
  row_t                            dbg_row;
  logic [RowWords-1:0][      31:0] dbg_words;
  logic [         1:0][EntryW-1:0] dbg_entry;
  logic [         1:0]             dbg_slot_valid;
  logic                            dbg_current;
  logic [        31:0]             dbg_head;

  always_comb begin
    dbg_row           = ram_row[dbg_bank_q];
    dbg_current       = (dbg_row.epoch == epoch_q) && (epoch_q != '0);
    dbg_entry[0]      = dbg_row.s0;
    dbg_entry[1]      = dbg_row.s1;
    dbg_slot_valid[0] = dbg_current;
    dbg_slot_valid[1] = dbg_current && dbg_row.s1_valid;
    dbg_head          = '0;
    dbg_head[6:0]     = dbg_row.epoch;
    dbg_head[8]       = dbg_row.s1_valid;
    dbg_head[16]      = dbg_current;
    dbg_head[30:24]   = epoch_q;
    dbg_words         = '0;
    dbg_words[0]      = dbg_head;
    for (int unsigned s = 0; s < 2; s++) begin
      dbg_words[1+s*SlotWords] = {dbg_slot_valid[s], PosPadW'(0), dbg_entry[s][EntryW-1-:PosW]};
      for (int unsigned j = 0; j < SlotBytes; j++) begin
        dbg_words[2+s*SlotWords+j/4][(j%4)*8+:8] = dbg_entry[s][j*8+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_data_q) dbg_rsp_data_q <= dbg_words[dbg_word_q];
  end

  assign win.rsp_valid = dbg_rsp_q;
  assign win.rsp_err   = dbg_err_q;
  assign win.rsp_data  = dbg_err_q ? '0 : dbg_rsp_data_q;

  // Window positions are multiples of W: the low bits of the base are zero.
  logic unused_pos;
  assign unused_pos = ^win_pos_i[OffW-1:0];

endmodule
