// amp_tok_row_store: row storage of the token buffer: two halves of R rows of W tokens, each
//   half one single-port amp_ram_1p whose word holds a pair of rows (doc/units/token_buffer.rst).
// Function: takes the rows the writer chooses (wr_en_i, in order from row 0 of half 0 at each
//   segment start, the two halves used as one ring), packs each token into 24 bits, assembles
//   rows 2p and 2p+1 into pair p and writes the pair in the cycle after its second row, or
//   after a block's last row when that row is the first of its pair (the next block then
//   starts at pair p+1). Reads the pairs in order, unpacks them and delivers one row a
//   cycle on row_*. A write and a read of one half in the same cycle are not possible on one
//   port: the write goes first and the read waits a cycle; since a pair is written at most once
//   every two cycles and a pair read delivers two rows, both sides keep one row a cycle.
// Latency: a pair completed in cycle n (its last row chosen) is written at the end of n+1 and
//   its first row is on row_valid_o at the earliest in n+4.
// Handshakes: wr_en_i only while wr_ready_o (state only: a pair slot is free for a row that
//   starts a pair); row_* is AXI-style. seg_start_i only while empty_o.
module amp_tok_row_store #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W      = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW = $clog2(W + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Segment start: pointers back to row 0 of half 0
    input  logic                           seg_start_i,
    // Row chosen by the writer
    output logic                           wr_ready_o,
    input  logic                           wr_en_i,
    input  amp_pkg::amp_tok_t [     W-1:0] wr_tok_i,
    input  logic              [CountW-1:0] wr_count_i,
    input  logic                           wr_blk_end_i,
    input  logic                           wr_seg_end_i,
    // Row of the previous cycle's choice (write register view), for the histograms
    output logic              [       1:0] reg_valid_o,
    output amp_pkg::amp_tok_t [     W-1:0] reg_tok_o,
    output logic              [CountW-1:0] reg_count_o,
    output logic                           reg_blk_end_o,
    // Rows to the encoder
    output logic                           row_valid_o,
    input  logic                           row_ready_i,
    output amp_pkg::amp_tok_t [     W-1:0] row_tok_o,
    output logic              [CountW-1:0] row_count_o,
    output logic                           row_blk_end_o,
    output logic                           row_seg_end_o,
    // No row held (written or in flight)
    output logic                           empty_o
);

  import amp_pkg::*;

  localparam int unsigned TB = amp_cfg_pkg::tok_buf_tokens(Config);
  localparam int unsigned Rows = TB / W;
  localparam int unsigned RowAW = $clog2(Rows);
  localparam int unsigned Pairs = Rows / 2;
  localparam int unsigned PairAW = RowAW - 1;
  localparam int unsigned PtrW = RowAW + 1;
  localparam int unsigned SlotW = $clog2(Rows + 1);
  // Packed token: match flag, 8 bits of length or literal, 15 bits of distance.
  localparam int unsigned PackLenW = 8;
  localparam int unsigned PackDistW = 15;
  localparam int unsigned PackW = 1 + PackLenW + PackDistW;
  localparam int unsigned RowW = W * PackW + CountW + 2;
  localparam int unsigned PairW = 2 * RowW;
  // The RAM word is padded to a multiple of the widest macro's width: the wrapper picks the
  // macro shape of least area, and at such a width the 256 x 256 macro ties with the narrow
  // ones and wins on count (8 macros a server half instead of 48 of 256 x 34). The padding
  // bits are constant and cost no flop.
  localparam int unsigned MacroW = 256;
  localparam int unsigned RamW = ((PairW + MacroW - 1) / MacroW) * MacroW;
  localparam int unsigned BufDepth = 3;
  localparam int unsigned BufLevelW = $clog2(BufDepth + 1);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_tok_row_store: unknown Config");
  end
  if ((TB % W) != 0 || (1 << RowAW) != Rows || Rows < 4) begin : gen_check_rows
    $fatal(1, "amp_tok_row_store: TB / W must be a power of two of at least 4");
  end
  if (MatchLenMax - 3 >= (1 << PackLenW) + 3 || TokDistW != PackDistW + 1) begin : gen_check_pack
    $fatal(1, "amp_tok_row_store: token fields do not pack into 24 bits");
  end

  // Packed token. A length of 256 to 258 is stored as its low 8 bits (0 to 2, never a valid
  // length), a distance of 32768 as 0 (never a valid distance): packing is wiring only.
  typedef struct packed {
    logic                 is_match;
    logic [PackLenW-1:0]  len_lit;
    logic [PackDistW-1:0] distance;
  } amp_ptok_t;

  typedef struct packed {
    logic              seg_end;
    logic              blk_end;
    logic [CountW-1:0] count;
    amp_ptok_t [W-1:0] tok;
  } amp_prow_t;

  typedef struct packed {
    amp_prow_t hi;
    amp_prow_t lo;
  } amp_pair_t;

  function automatic amp_ptok_t tok_pack(input amp_tok_t t);
    amp_ptok_t p;
    p.is_match = t.is_match;
    p.len_lit  = t.len_lit[PackLenW-1:0];
    p.distance = t.distance[PackDistW-1:0];
    return p;
  endfunction

  function automatic amp_tok_t tok_unpack(input amp_ptok_t p);
    amp_tok_t t;
    t.is_match = p.is_match;
    t.len_lit  = {p.is_match && (p.len_lit < PackLenW'(3)), p.len_lit};
    t.distance = p.is_match ? {p.distance == '0, p.distance} : '0;
    return t;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write side. wr_ptr_q is the next row ({half, row}); a row that starts a pair (even row)
  // takes a pair slot, which the read of that pair frees. The pair register is loaded a half
  // at a time and drives the RAM write port directly: a pair completed in cycle n is written
  // at the end of n+1, the edge at which an even row chosen in n+1 loads the low half again.
  // ---------------------------------------------------------------------------------------------
  logic      [  PtrW-1:0] wr_ptr_q;
  logic      [ SlotW-1:0] slot_cnt_q;
  logic      [ SlotW-1:0] pair_cnt_q;
  amp_pair_t              pair_q;
  logic                   reg_hi_q;
  logic      [       1:0] reg_valid_q;
  amp_prow_t              wr_prow;
  logic                   wr_odd;
  logic                   pair_done;
  logic                   pair_half;
  logic      [PairAW-1:0] pair_addr;

  always_comb begin
    wr_odd     = wr_ptr_q[0];
    wr_ready_o = wr_odd || (slot_cnt_q != SlotW'(Pairs * 2));
    for (int unsigned i = 0; i < W; i++) wr_prow.tok[i] = tok_pack(wr_tok_i[i]);
    wr_prow.count   = wr_count_i;
    wr_prow.blk_end = wr_blk_end_i;
    wr_prow.seg_end = wr_seg_end_i;
    pair_done       = wr_en_i && (wr_odd || wr_blk_end_i);
    pair_half       = wr_ptr_q[RowAW];
    pair_addr       = wr_ptr_q[RowAW-1:1];
  end

  always_ff @(posedge clk_i) begin
    if (wr_en_i && !wr_odd) pair_q.lo <= wr_prow;
  end

  always_ff @(posedge clk_i) begin
    if (wr_en_i && wr_odd) pair_q.hi <= wr_prow;
  end

  always_ff @(posedge clk_i) begin
    if (wr_en_i) reg_hi_q <= wr_odd;
  end

  // Write register view of the last chosen row, unpacked for the histogram unit.
  amp_prow_t reg_prow;
  logic      unused_reg_seg_end;

  assign unused_reg_seg_end = reg_prow.seg_end;

  always_comb begin
    reg_prow      = reg_hi_q ? pair_q.hi : pair_q.lo;
    reg_valid_o   = reg_valid_q;
    reg_count_o   = reg_prow.count;
    reg_blk_end_o = reg_prow.blk_end;
    for (int unsigned i = 0; i < W; i++) reg_tok_o[i] = tok_unpack(reg_prow.tok[i]);
  end

  // ---------------------------------------------------------------------------------------------
  // Port choice, made one cycle before the access so that the RAM ports see registers only: a
  // completed pair writes its half; a read of the other half goes in the same cycle, a read of
  // the same half waits. A pair is readable from the cycle after its completion (counted in
  // pair_cnt_q), which reads it at the earliest one cycle after its write.
  // ---------------------------------------------------------------------------------------------
  logic [     PtrW-2:0]             rd_ptr_q;
  logic                             rd_issue;
  logic [          1:0]             port_req_q;
  logic [          1:0]             port_we_q;
  logic [          1:0][PairAW-1:0] port_addr_q;
  logic                             rd_data_valid_q;
  logic                             rd_data_half_q;
  logic [          1:0][  RamW-1:0] ram_rdata;
  logic [BufLevelW-1:0]             buf_level;
  logic [  BufLevelW:0]             buf_used;
  logic                             port_rd;
  logic [     RamW-1:0]             ram_wdata;

  always_comb begin
    port_rd = (port_req_q & ~port_we_q) != '0;
    buf_used = (BufLevelW + 1)'(buf_level) + (BufLevelW + 1)'(port_rd) +
        (BufLevelW + 1)'(rd_data_valid_q);
    rd_issue = (pair_cnt_q != '0) && (buf_used < (BufLevelW + 1)'(BufDepth)) &&
        !(pair_done && (pair_half == rd_ptr_q[PairAW]));
    ram_wdata = RamW'(pair_q);
  end

  for (genvar h = 0; h < 2; h++) begin : gen_half
    amp_ram_1p #(
        .Words(Pairs),
        .DataW(RamW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (port_req_q[h]),
        .we_i   (port_we_q[h]),
        .addr_i (port_addr_q[h]),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[h])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        port_req_q[h] <= 1'b0;
        port_we_q[h]  <= 1'b0;
      end else begin
        port_req_q[h] <= (pair_done && pair_half == 1'(h)) ||
            (rd_issue && rd_ptr_q[PairAW] == 1'(h));
        port_we_q[h] <= pair_done && pair_half == 1'(h);
      end
    end

    always_ff @(posedge clk_i) begin
      if (pair_done && pair_half == 1'(h)) begin
        port_addr_q[h] <= pair_addr;
      end else if (rd_issue && rd_ptr_q[PairAW] == 1'(h)) begin
        port_addr_q[h] <= rd_ptr_q[PairAW-1:0];
      end
    end
  end

  // Pointers and counts. No row is held at a segment start, so both counts are zero then.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      slot_cnt_q      <= '0;
      pair_cnt_q      <= '0;
      reg_valid_q     <= '0;
      rd_data_valid_q <= 1'b0;
    end else begin
      reg_valid_q[0]  <= wr_en_i && !wr_ptr_q[RowAW];
      reg_valid_q[1]  <= wr_en_i && wr_ptr_q[RowAW];
      rd_data_valid_q <= port_rd;
      if (seg_start_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        // A block's last row that starts a pair ends the pair: the next block starts at the
        // next pair (the pair's high row is never written nor read).
        if (wr_en_i) wr_ptr_q <= wr_ptr_q + ((wr_blk_end_i && !wr_odd) ? PtrW'(2) : PtrW'(1));
        if (rd_issue) rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      slot_cnt_q <= slot_cnt_q + SlotW'(wr_en_i && !wr_odd) - SlotW'(rd_issue);
      pair_cnt_q <= pair_cnt_q + SlotW'(pair_done) - SlotW'(rd_issue);
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_rd) rd_data_half_q <= port_req_q[1] && !port_we_q[1];
  end

  // ---------------------------------------------------------------------------------------------
  // Read side: a FIFO of pairs with room for the two reads in flight and one pair more, so one
  // pair every two cycles flows without the encoder's ready in the read choice. A pair holds
  // one row when its low row ends a block (the high half is then not a row).
  // ---------------------------------------------------------------------------------------------
  amp_pair_t out_pair;
  amp_prow_t out_prow;
  logic      out_hi_q;
  logic      out_pop;
  logic      buf_valid;
  logic      unused_buf_ready;
  logic      unused_pad;

  amp_fifo_sync #(
      .Width(PairW),
      .Depth(BufDepth)
  ) u_out_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(rd_data_valid_q),
      .wr_ready_o(unused_buf_ready),
      .wr_data_i (ram_rdata[rd_data_half_q][PairW-1:0]),
      .rd_valid_o(buf_valid),
      .rd_ready_i(out_pop),
      .rd_data_o (out_pair),
      .level_o   (buf_level)
  );

  if (RamW > PairW) begin : gen_pad
    assign unused_pad = ^{ram_rdata[0][RamW-1:PairW], ram_rdata[1][RamW-1:PairW]};
  end else begin : gen_no_pad
    assign unused_pad = 1'b0;
  end

  always_comb begin
    out_prow      = out_hi_q ? out_pair.hi : out_pair.lo;
    out_pop       = buf_valid && row_ready_i && (out_hi_q || out_pair.lo.blk_end);
    row_valid_o   = buf_valid;
    row_count_o   = out_prow.count;
    row_blk_end_o = out_prow.blk_end;
    row_seg_end_o = out_prow.seg_end;
    for (int unsigned i = 0; i < W; i++) row_tok_o[i] = tok_unpack(out_prow.tok[i]);
    empty_o = (slot_cnt_q == '0) && !port_rd && !rd_data_valid_q && !buf_valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_hi_q <= 1'b0;
    end else if (buf_valid && row_ready_i) begin
      out_hi_q <= !out_pop;
    end
  end

endmodule
