// amp_huff_builder: the Huffman table builder shared by all compression lanes.
// Function: for each block histogram from a lane's token buffer, builds the dynamic
//   literal/length, distance and code-length codes, the exact stored, fixed and dynamic block
//   costs, the coding (dynamic, or the cheapest under huff = auto) and, for a dynamic block,
//   the code table and the header bits after BTYPE (doc/compressed_output.rst, "Dynamic
//   codes" and "Block cost and the auto choice"). Five stages, each serving one request while
//   the others serve others: S1 arbiter, read-out and run sorter (amp_huff_readout,
//   amp_huff_runsort); S2 tree and level counts (amp_huff_tree); S3 length limit and lengths
//   (amp_huff_lengths); S4 code table, run-length coding, code-length code and costs
//   (amp_huff_codes); S5 result beats (amp_huff_out). Sorted leaves pass from S1 to S2 two
//   a word through a RAM FIFO; further on, request records wait in two-entry FIFOs (S4 takes
//   S3's from its output registers) and per-symbol data in two-slot buffers; a stage starts a
//   request only when the next buffer has a free slot. Requests pass every stage in arrival
//   order, so each lane's results leave in the order of its histograms.
// Latency and throughput: doc/units/huffman_builder.rst.
// Handshakes: amp_hist_if and amp_htab_if, AXI-style valid/ready.
module amp_huff_builder
  import amp_huff_pkg::*;
#(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned K        = amp_cfg_pkg::hist_bins_per_beat(Config)
) (
    // Clock and synchronous active-low reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // Histogram read-out from each lane's token buffer
           amp_hist_if.dst hist  [NumLanes],
    // Code-table result to each lane's encoder
           amp_htab_if.src htab  [NumLanes],
    // A request is being received or is in the pipeline
    output logic           busy_o
);

  localparam int unsigned NumWords = (NumBins + K - 1) / K;
  localparam int unsigned WordW = $clog2(NumWords);
  localparam int unsigned EntryW = CodeW + LenW;
  // Sorted-leaf RAM: leaf pairs, a slot of LitBins / 2 literal/length and (NumBins - LitBins)
  // / 2 distance pairs per request.
  localparam int unsigned SlLitPairs = LitBins / 2;
  localparam int unsigned SlSlotPairs = SlLitPairs + (NumBins - LitBins) / 2;
  localparam int unsigned SlAddrW = $clog2(2 * SlSlotPairs);
  localparam int unsigned LeafW = FreqW + BinW;
  // Leaf pairs between the merger and the tree: a whole request's pairs and more, so the
  // merger runs ahead into the next request while the tree finishes one.
  localparam int unsigned PairDepth = 256;
  localparam int unsigned PairW = 2 + 2 * LeafW;
  localparam int unsigned PairLevelW = $clog2(PairDepth + 1);
  localparam int unsigned CodeAddrW = $clog2(2 * NumLanes * NumWords);
  localparam int unsigned RleAddrW = $clog2(2 * NumLanes * RleWords);
  localparam int unsigned HdrAddrW = $clog2(2 * NumLanes * HdrWords);
  localparam int unsigned KeyW = 1 + FreqW + BinW;
  localparam int unsigned LaneIdxW = (NumLanes > 1) ? $clog2(NumLanes) : 1;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_huff_builder: unknown Config %0d", Config);
  end
  if ((LitBins % 2) != 0 || ((NumBins - LitBins) % 2) != 0) begin : gen_check_pairs
    $fatal(1, "amp_huff_builder: the sorted-leaf pairs need even code sizes");
  end
  if (NumLanes > (1 << LaneW)) begin : gen_check_lanes
    $fatal(1, "amp_huff_builder: at most %0d lanes", 1 << LaneW);
  end

  // ---------------------------------------------------------------------------------------
  // Lane interfaces as arrays
  // ---------------------------------------------------------------------------------------
  logic                    [NumLanes-1:0]                        hist_valid;
  logic                    [NumLanes-1:0]                        hist_ready;
  logic                    [NumLanes-1:0][     K-1:0][FreqW-1:0] hist_freq;
  logic                    [NumLanes-1:0]                        hist_last;
  amp_pkg::amp_huff_e      [NumLanes-1:0]                        hist_mode;
  logic                    [NumLanes-1:0]                        hist_blk_first;
  logic                    [NumLanes-1:0][BytesW-1:0]            hist_blk_bytes;
  logic                    [NumLanes-1:0]                        htab_ready;
  logic                    [NumLanes-1:0]                        htab_valid;

  amp_pkg::amp_htab_kind_e [NumLanes-1:0]                        out_kind;
  amp_pkg::amp_huff_e      [NumLanes-1:0]                        out_choice;
  logic                    [NumLanes-1:0][ CostW-1:0]            out_cost;
  logic                    [NumLanes-1:0][     K-1:0][CodeW-1:0] out_code_rev;
  logic                    [NumLanes-1:0][     K-1:0][ LenW-1:0] out_code_len;
  logic                    [NumLanes-1:0][      31:0]            out_hdr_bits;
  logic                    [NumLanes-1:0][       5:0]            out_hdr_nbits;
  logic                    [NumLanes-1:0]                        out_last;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    assign hist_valid[l]     = hist[l].valid;
    assign hist[l].ready     = hist_ready[l];
    assign hist_freq[l]      = hist[l].freq;
    assign hist_last[l]      = hist[l].last;
    assign hist_mode[l]      = hist[l].mode;
    assign hist_blk_first[l] = hist[l].blk_first;
    assign hist_blk_bytes[l] = hist[l].blk_bytes;

    assign htab[l].valid     = htab_valid[l];
    assign htab_ready[l]     = htab[l].ready;
    assign htab[l].kind      = out_kind[l];
    assign htab[l].choice    = out_choice[l];
    assign htab[l].cost      = out_cost[l];
    assign htab[l].code_rev  = out_code_rev[l];
    assign htab[l].code_len  = out_code_len[l];
    assign htab[l].hdr_bits  = out_hdr_bits[l];
    assign htab[l].hdr_nbits = out_hdr_nbits[l];
    assign htab[l].last      = out_last[l];
  end

  // ---------------------------------------------------------------------------------------
  // S1: read-out and sorter
  // ---------------------------------------------------------------------------------------
  logic                      key_valid;
  logic                      key_ready;
  logic                      key_close;
  logic          [FreqW-1:0] key_freq;
  logic          [ BinW-1:0] key_sym;
  logic                      ks_valid;
  logic                      ks_ready;
  logic          [ KeyW-1:0] ks_data;
  logic                      s1_req_valid;
  logic                      s1_req_ready;
  amp_huff_req_t             s1_req;
  logic                      readout_busy;
  logic                      leaf_valid;
  logic                      leaf_ready;
  logic          [FreqW-1:0] leaf_freq;
  logic          [ BinW-1:0] leaf_sym;
  logic                      leaf_last;
  logic                      sort_busy;
  logic                      m1_valid;
  logic                      m1_ready;
  amp_huff_req_t             m1_req;
  logic          [      1:0] m1_level;

  amp_huff_readout #(
      .NumLanes(NumLanes),
      .K       (K)
  ) u_readout (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hist_valid_i    (hist_valid),
      .hist_ready_o    (hist_ready),
      .hist_freq_i     (hist_freq),
      .hist_last_i     (hist_last),
      .hist_mode_i     (hist_mode),
      .hist_blk_first_i(hist_blk_first),
      .hist_blk_bytes_i(hist_blk_bytes),
      .key_valid_o     (key_valid),
      .key_ready_i     (key_ready),
      .key_close_o     (key_close),
      .key_freq_o      (key_freq),
      .key_sym_o       (key_sym),
      .req_valid_o     (s1_req_valid),
      .req_ready_i     (s1_req_ready),
      .req_o           (s1_req),
      .busy_o          (readout_busy)
  );

  // The key is registered before its broadcast to the sorter cells.
  amp_reg_slice #(
      .Width(KeyW)
  ) u_key_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (key_valid),
      .in_ready_o (key_ready),
      .in_data_i  ({key_close, key_freq, key_sym}),
      .out_valid_o(ks_valid),
      .out_ready_i(ks_ready),
      .out_data_o (ks_data)
  );

  amp_huff_runsort #(
      .MaxLit  (LitBins),
      .MaxDist (NumBins - LitBins),
      .RunKeys (RunKeys),
      .RunCells(RunCells),
      .FreqW   (FreqW),
      .SymW    (BinW),
      .CountW  (CountW)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ks_valid),
      .in_ready_o (ks_ready),
      .in_close_i (ks_data[KeyW-1]),
      .in_freq_i  (ks_data[KeyW-2:BinW]),
      .in_sym_i   (ks_data[BinW-1:0]),
      .out_valid_o(leaf_valid),
      .out_ready_i(leaf_ready),
      .out_freq_o (leaf_freq),
      .out_sym_o  (leaf_sym),
      .out_last_o (leaf_last),
      .busy_o     (sort_busy)
  );

  amp_fifo_sync #(
      .Width($bits(amp_huff_req_t)),
      .Depth(2)
  ) u_m1 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(s1_req_valid),
      .wr_ready_o(s1_req_ready),
      .wr_data_i (s1_req),
      .rd_valid_o(m1_valid),
      .rd_ready_i(m1_ready),
      .rd_data_o (m1_req),
      .level_o   (m1_level)
  );

  // ---------------------------------------------------------------------------------------
  // S2: trees of the two codes, sorted leaves into the leaf RAM
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    amp_huff_bits_t    bits;
    logic [CountW-1:0] m;
  } m2l_t;

  typedef struct packed {
    amp_huff_req_t     req;
    amp_huff_bits_t    bits;
    logic [CountW-1:0] m;
  } m2d_t;

  logic tree_leaf_valid;
  logic tree_leaf_ready;
  logic sl_wr;
  logic sl_wr_two;
  logic [CountW-1:0] sl_wr_idx;
  logic [1:0][FreqW-1:0] sl_wr_freq;
  logic [1:0][BinW-1:0] sl_wr_sym;
  logic hold_valid_q;  // leaf 0 of a pair, waiting for leaf 1
  logic [FreqW-1:0] hold_freq_q;
  logic [BinW-1:0] hold_sym_q;
  logic pf_wr_valid;
  logic pf_wr_ready;
  logic [PairW-1:0] pf_wr_data;
  logic pf_valid;
  logic pf_ready;
  logic [PairW-1:0] pf_data;
  logic [PairLevelW-1:0] pf_level;
  logic pf_last;
  logic pf_two;
  logic [1:0][FreqW-1:0] pf_freq;
  logic [1:0][BinW-1:0] pf_sym;
  logic tree_res_valid;
  logic tree_res_ready;
  amp_huff_bits_t tree_bits;
  logic [CountW-1:0] tree_leaves;
  logic tree_busy;
  logic s2_code_q;  // tree in progress: 0 literal/length, 1 distance
  logic s2_slot_q;
  logic leaf_hold;
  logic m2l_wr_valid;
  logic m2l_wr_ready;
  m2l_t m2l_wr_data;
  logic m2l_valid;
  m2l_t m2l_data;
  logic [1:0] m2l_level;
  logic m2d_wr_valid;
  logic m2d_wr_ready;
  m2d_t m2d_wr_data;
  logic m2d_valid;
  m2d_t m2d_data;
  logic [1:0] m2d_level;
  logic m2_ready;
  logic [SlAddrW-1:0] sl_wr_addr;

  // Leaf pairs: the merger's leaves, two a word (a code's last word may hold one), into a
  // RAM FIFO that holds more than a request, so the merger goes on with the next request
  // while the tree, which takes up to two leaves a cycle, is still on this one.
  always_comb begin
    pf_wr_valid = leaf_valid && (hold_valid_q || leaf_last);
    leaf_ready = pf_wr_ready || (!hold_valid_q && !leaf_last);
    pf_wr_data  = hold_valid_q ? {leaf_last, 1'b1, leaf_freq, leaf_sym, hold_freq_q, hold_sym_q}
                               : {leaf_last, 1'b0, {LeafW{1'b0}}, leaf_freq, leaf_sym};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (leaf_valid && leaf_ready) begin
      hold_valid_q <= !hold_valid_q && !leaf_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (leaf_valid && leaf_ready && !hold_valid_q) begin
      hold_freq_q <= leaf_freq;
      hold_sym_q  <= leaf_sym;
    end
  end

  amp_fifo_ram #(
      .Width(PairW),
      .Depth(PairDepth)
  ) u_pair_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(pf_wr_valid),
      .wr_ready_o(pf_wr_ready),
      .wr_data_i (pf_wr_data),
      .rd_valid_o(pf_valid),
      .rd_ready_i(pf_ready),
      .rd_data_o (pf_data),
      .level_o   (pf_level)
  );

  assign {pf_last, pf_two, pf_freq[1], pf_sym[1], pf_freq[0], pf_sym[0]} = pf_data;

  // A request's leaves enter only while its leaf-RAM slot is free: the lengths stage has
  // released the request two back (two literal/length results held means it has not).
  assign leaf_hold = !s2_code_q && (m2l_level == 2'd2);
  assign tree_leaf_valid = pf_valid && !leaf_hold;
  assign pf_ready = tree_leaf_ready && !leaf_hold;

  amp_huff_tree #(
      .MaxLeaves(LitBins),
      .FreqW    (FreqW),
      .SymW     (BinW),
      .WeightW  (FreqW + 1),
      .NumDepths(NumDepths),
      .CountW   (CountW)
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .leaf_valid_i(tree_leaf_valid),
      .leaf_ready_o(tree_leaf_ready),
      .leaf_two_i  (pf_two),
      .leaf_freq_i (pf_freq),
      .leaf_sym_i  (pf_sym),
      .leaf_last_i (pf_last),
      .sl_valid_o  (sl_wr),
      .sl_two_o    (sl_wr_two),
      .sl_idx_o    (sl_wr_idx),
      .sl_freq_o   (sl_wr_freq),
      .sl_sym_o    (sl_wr_sym),
      .res_valid_o (tree_res_valid),
      .res_ready_i (tree_res_ready),
      .res_bits_o  (tree_bits),
      .res_leaves_o(tree_leaves),
      .busy_o      (tree_busy)
  );

  // The literal/length result goes on at once (the lengths stage starts on it); the distance
  // result completes the record.
  always_comb begin
    m2l_wr_valid     = tree_res_valid && !s2_code_q;
    m2l_wr_data.bits = tree_bits;
    m2l_wr_data.m    = tree_leaves;
    m2d_wr_valid     = tree_res_valid && s2_code_q && m1_valid;
    m2d_wr_data.req  = m1_req;
    m2d_wr_data.bits = tree_bits;
    m2d_wr_data.m    = tree_leaves;
    tree_res_ready   = s2_code_q ? (m1_valid && m2d_wr_ready) : m2l_wr_ready;
    m1_ready         = m2d_wr_valid && m2d_wr_ready;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_code_q <= 1'b0;
      s2_slot_q <= 1'b0;
    end else if (tree_res_valid && tree_res_ready) begin
      s2_code_q <= !s2_code_q;
      if (s2_code_q) s2_slot_q <= !s2_slot_q;
    end
  end

  amp_fifo_sync #(
      .Width($bits(m2l_t)),
      .Depth(2)
  ) u_m2l (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(m2l_wr_valid),
      .wr_ready_o(m2l_wr_ready),
      .wr_data_i (m2l_wr_data),
      .rd_valid_o(m2l_valid),
      .rd_ready_i(m2_ready),
      .rd_data_o (m2l_data),
      .level_o   (m2l_level)
  );

  amp_fifo_sync #(
      .Width($bits(m2d_t)),
      .Depth(2)
  ) u_m2d (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(m2d_wr_valid),
      .wr_ready_o(m2d_wr_ready),
      .wr_data_i (m2d_wr_data),
      .rd_valid_o(m2d_valid),
      .rd_ready_i(m2_ready),
      .rd_data_o (m2d_data),
      .level_o   (m2d_level)
  );

  // Sorted-leaf RAM: two request slots, each with the literal/length leaf pairs at 0 and the
  // distance leaf pairs at SlLitPairs. Every pair the tree takes but a code's last starts at
  // an even position, so a pair is one word (leaf 0 in the low half); a code's last single
  // leaf leaves the high half unused.
  function automatic logic [SlAddrW-1:0] sl_addr(input logic slot, input logic is_dist,
                                                 input logic [CountW-1:0] idx);
    return (slot ? SlAddrW'(SlSlotPairs) : '0) + (is_dist ? SlAddrW'(SlLitPairs) : '0) +
           SlAddrW'(idx >> 1);
  endfunction

  logic                         sl_rd_en;
  logic                         sl_rd_dist;
  logic [CountW-1:0]            sl_rd_idx;
  logic [       1:0][LeafW-1:0] sl_rd_pair;
  logic                         sl_rd_half_q;
  logic [ LeafW-1:0]            sl_rd_data;
  logic                         s3_slot_q;
  logic                         unused_sl_two;

  assign sl_wr_addr    = sl_addr(s2_slot_q, s2_code_q, sl_wr_idx);
  assign unused_sl_two = sl_wr_two;

  amp_ram_2p #(
      .Words(2 * SlSlotPairs),
      .DataW(2 * LeafW)
  ) u_sl_ram (
      .clk_i    (clk_i),
      .rd_en_i  (sl_rd_en),
      .rd_addr_i(sl_addr(s3_slot_q, sl_rd_dist, sl_rd_idx)),
      .rd_data_o(sl_rd_pair),
      .wr_en_i  (sl_wr),
      .wr_addr_i(sl_wr_addr),
      .wr_data_i({sl_wr_freq[1], sl_wr_sym[1], sl_wr_freq[0], sl_wr_sym[0]})
  );

  // The half of the pair word that the lengths stage asked for, chosen after the read.
  always_ff @(posedge clk_i) begin
    if (sl_rd_en) sl_rd_half_q <= sl_rd_idx[0];
  end

  assign sl_rd_data = sl_rd_pair[sl_rd_half_q];

  // ---------------------------------------------------------------------------------------
  // S3: length limit and lengths into the length buffer
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    amp_huff_req_t req;
    logic [CostW-1:0] data_cost;
    logic [1:0][MaxLen:1][CodeW-1:0] next_code;
  } s3_out_t;

  logic               s3_lit_valid;
  logic               s3_dist_valid;
  logic               s3_in_ready;
  logic               len_we;
  logic    [BinW-1:0] len_bin;
  logic    [LenW-1:0] len_val;
  logic               s3_out_valid;
  logic               s3_out_ready;
  s3_out_t            s3_out;
  logic               s3_busy;

  // Length-buffer slots: the lengths stage writes request k + 1's slot while the code stage
  // reads request k's. The code stage takes a request from the lengths stage's output
  // registers when its part A starts on it, so the lengths stage holds k + 1 there until part
  // A has handed k on (releasing its slot) and started k + 1, and starts k + 2, which reuses
  // k's slot, only after that: no record FIFO and no level check are needed.
  assign s3_lit_valid  = m2l_valid;
  assign s3_dist_valid = m2d_valid;
  assign m2_ready      = s3_in_ready;

  amp_huff_lengths u_lengths (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_lit_valid_i (s3_lit_valid),
      .in_bits_lit_i  (m2l_data.bits),
      .in_m_lit_i     (m2l_data.m),
      .in_dist_valid_i(s3_dist_valid),
      .in_req_i       (m2d_data.req),
      .in_bits_dist_i (m2d_data.bits),
      .in_m_dist_i    (m2d_data.m),
      .in_ready_o     (s3_in_ready),
      .sl_rd_en_o     (sl_rd_en),
      .sl_rd_dist_o   (sl_rd_dist),
      .sl_rd_idx_o    (sl_rd_idx),
      .sl_rd_sym_i    (sl_rd_data[BinW-1:0]),
      .sl_rd_freq_i   (sl_rd_data[FreqW+BinW-1:BinW]),
      .len_we_o       (len_we),
      .len_bin_o      (len_bin),
      .len_val_o      (len_val),
      .out_valid_o    (s3_out_valid),
      .out_ready_i    (s3_out_ready),
      .out_req_o      (s3_out.req),
      .out_data_cost_o(s3_out.data_cost),
      .out_next_code_o(s3_out.next_code),
      .busy_o         (s3_busy)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) s3_slot_q <= 1'b0;
    else if (s3_out_valid && s3_out_ready) s3_slot_q <= !s3_slot_q;
  end

  // Length buffer: two slots of NumWords words of K lengths (flops). A slot is cleared when
  // the code stage releases it, so lengths of symbols not taken read as zero.
  logic [      1:0][NumWords-1:0][K-1:0][LenW-1:0] len_buf_q;
  logic                                            s4_slot_q;
  logic [WordW-1:0]                                len_rd_word;
  logic [    K-1:0][    LenW-1:0]                  len_rd_data;
  logic                                            s4_release;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      len_buf_q <= '0;
    end else begin
      if (s4_release) len_buf_q[s4_slot_q] <= '0;
      if (len_we)
        len_buf_q[s3_slot_q][len_bin[BinW-1:$clog2(K)]][len_bin[$clog2(K)-1:0]] <= len_val;
    end
  end

  assign len_rd_data = (32'(len_rd_word) < NumWords) ? len_buf_q[s4_slot_q][len_rd_word] : '0;

  // ---------------------------------------------------------------------------------------
  // S4: code table, run-length symbols, code-length code, costs and choice
  // ---------------------------------------------------------------------------------------
  logic                                           s4_in_valid;
  logic                                           s4_in_ready;
  logic                                           code_we;
  logic          [      WordW-1:0]                code_wr_word;
  logic          [          K-1:0][   EntryW-1:0] code_wr_data;
  logic                                           rle_we;
  logic          [   RleWordW-1:0]                rle_wr_word;
  logic          [RleWordSyms-1:0][RleEntryW-1:0] rle_wr_data;
  logic                                           s4_out_valid;
  logic                                           s4_out_ready;
  amp_huff_res_t                                  s4_out;
  logic                                           s4_busy;
  logic          [   LaneIdxW-1:0]                s4_lane;
  logic          [      LaneW-1:0]                s4_a_lane_full;
  logic          [   LaneIdxW-1:0]                s4_b_lane;
  logic          [      LaneW-1:0]                s4_b_lane_full;
  logic                                           s4_a_done;
  logic                                           s4_b_valid;
  logic          [   LaneIdxW-1:0]                next_lane;
  logic          [   NumLanes-1:0]                res_wr_ready;
  logic          [   NumLanes-1:0]                res_valid;
  logic          [   NumLanes-1:0]                res_ready;
  amp_huff_rec_t [   NumLanes-1:0]                res_data;
  logic                                           pk_valid;
  logic                                           pk_ready;
  amp_huff_rec_t                                  pk_rec;
  logic                                           pk_busy;
  logic          [   LaneIdxW-1:0]                pk_lane;
  logic                                           pk_rle_rd_en;
  logic                                           pk_rle_rd_slot;
  logic          [   RleWordW-1:0]                pk_rle_rd_word;
  logic                                           hdr_we;
  logic                                           hdr_wr_slot;
  logic          [HdrWordIdxW-1:0]                hdr_wr_word;
  logic          [   HdrWordW-1:0]                hdr_wr_data;
  logic          [RleWordSyms-1:0][RleEntryW-1:0] rle_rd_data;
  logic          [   NumLanes-1:0][          1:0] res_level;
  logic          [   NumLanes-1:0]                wr_slot_q;  // code/run-length slot S4 writes
  logic          [   NumLanes-1:0]                rd_slot_q;  // slot the lane's output reads

  // A request starts only while its lane has a free result slot. Each lane has two: the
  // result being sent and the next one (a lane may send a histogram before its previous
  // result has left), counting a result of the lane in part B of the stage (which holds it
  // until the packer has packed it); a lane's token buffer closes no third block before its
  // encoder takes the first, so at the top a lane never waits for a slot.
  assign next_lane = LaneIdxW'(s3_out.req.lane);
  assign pk_lane = LaneIdxW'(s4_out.lane);
  assign s4_in_valid = s3_out_valid && (32'(res_level[next_lane]) +
                                        32'(s4_b_valid && (s4_b_lane == next_lane)) < 2);
  assign s3_out_ready = s4_in_ready;
  assign s4_release = s4_a_done;

  amp_huff_codes #(
      .NumLanes(NumLanes),
      .K       (K)
  ) u_codes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (s4_in_valid),
      .in_ready_o    (s4_in_ready),
      .in_req_i      (s3_out.req),
      .in_data_cost_i(s3_out.data_cost),
      .in_next_code_i(s3_out.next_code),
      .len_rd_word_o (len_rd_word),
      .len_rd_data_i (len_rd_data),
      .code_we_o     (code_we),
      .code_addr_o   (code_wr_word),
      .code_data_o   (code_wr_data),
      .rle_we_o      (rle_we),
      .rle_word_o    (rle_wr_word),
      .rle_data_o    (rle_wr_data),
      .a_lane_o      (s4_a_lane_full),
      .a_done_o      (s4_a_done),
      .b_valid_o     (s4_b_valid),
      .b_lane_o      (s4_b_lane_full),
      .out_valid_o   (s4_out_valid),
      .out_ready_i   (s4_out_ready),
      .out_res_o     (s4_out),
      .busy_o        (s4_busy)
  );

  // Part A of S4 writes the RAMs for the request it registered at its start; part B holds
  // the request before it.
  assign s4_lane   = LaneIdxW'(s4_a_lane_full);
  assign s4_b_lane = LaneIdxW'(s4_b_lane_full);
  // A configuration with fewer than four lanes leaves the upper lane bits unused.
  logic unused_b_lane;
  assign unused_b_lane = (^s4_b_lane_full) ^ (^s4_a_lane_full);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) s4_slot_q <= 1'b0;
    else if (s4_a_done) s4_slot_q <= !s4_slot_q;
  end

  // Result slots of each lane: S4 writes one while the lane's output stage reads the other.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
    end else begin
      if (s4_a_done) wr_slot_q[s4_lane] <= !wr_slot_q[s4_lane];
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (res_valid[l] && res_ready[l]) rd_slot_q[l] <= !rd_slot_q[l];
      end
    end
  end

  // Header packer, shared by the lanes: the header bits of each dynamic result into its
  // lane's header slot, then a short record to the lane.
  amp_huff_pack #(
      .NumLanes(NumLanes)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (s4_out_valid),
      .in_ready_o   (s4_out_ready),
      .in_res_i     (s4_out),
      .rle_rd_en_o  (pk_rle_rd_en),
      .rle_rd_slot_o(pk_rle_rd_slot),
      .rle_rd_word_o(pk_rle_rd_word),
      .rle_rd_data_i(rle_rd_data),
      .hdr_wr_en_o  (hdr_we),
      .hdr_wr_slot_o(hdr_wr_slot),
      .hdr_wr_word_o(hdr_wr_word),
      .hdr_wr_data_o(hdr_wr_data),
      .out_valid_o  (pk_valid),
      .out_ready_i  (pk_ready),
      .out_rec_o    (pk_rec),
      .busy_o       (pk_busy)
  );

  assign pk_ready = res_wr_ready[LaneIdxW'(pk_rec.lane)];

  for (genvar l = 0; l < NumLanes; l++) begin : gen_res
    amp_fifo_sync #(
        .Width($bits(amp_huff_rec_t)),
        .Depth(2)
    ) u_res (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .wr_valid_i(pk_valid && (LaneIdxW'(pk_rec.lane) == LaneIdxW'(l))),
        .wr_ready_o(res_wr_ready[l]),
        .wr_data_i (pk_rec),
        .rd_valid_o(res_valid[l]),
        .rd_ready_i(res_ready[l]),
        .rd_data_o (res_data[l]),
        .level_o   (res_level[l])
    );
  end

  // Code and run-length RAMs: a region per lane and slot, at (2 lane + slot) times the
  // region size (a constant multiply).
  function automatic logic [CodeAddrW-1:0] code_addr(
      input logic [LaneIdxW-1:0] lane, input logic slot, input logic [WordW-1:0] word);
    return CodeAddrW'({lane, slot}) * CodeAddrW'(NumWords) + CodeAddrW'(word);
  endfunction

  function automatic logic [RleAddrW-1:0] rle_addr(
      input logic [LaneIdxW-1:0] lane, input logic slot, input logic [RleWordW-1:0] word);
    return RleAddrW'({lane, slot}) * RleAddrW'(RleWords) + RleAddrW'(word);
  endfunction

  function automatic logic [HdrAddrW-1:0] hdr_addr(
      input logic [LaneIdxW-1:0] lane, input logic slot, input logic [HdrWordIdxW-1:0] word);
    return HdrAddrW'({lane, slot}) * HdrAddrW'(HdrWords) + HdrAddrW'(word);
  endfunction

  logic [NumLanes-1:0]                  code_rd_req;
  logic [NumLanes-1:0]                  code_rd_gnt;
  logic [LaneIdxW-1:0]                  code_rd_lane;
  logic                                 code_rd_any;
  logic [NumLanes-1:0][      WordW-1:0] code_rd_word;
  logic [       K-1:0][     EntryW-1:0] code_rd_data;
  logic [NumLanes-1:0]                  hdr_rd_req;
  logic [NumLanes-1:0]                  hdr_rd_gnt;
  logic [LaneIdxW-1:0]                  hdr_rd_lane;
  logic                                 hdr_rd_any;
  logic [NumLanes-1:0][HdrWordIdxW-1:0] hdr_rd_word;
  logic [HdrWordW-1:0]                  hdr_rd_data;
  logic [NumLanes-1:0]                  s5_busy;

  // One read a cycle per RAM, round robin over the lanes' output stages.
  amp_arb_rr #(
      .N(NumLanes)
  ) u_code_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (code_rd_req),
      .grant_o      (code_rd_gnt),
      .grant_idx_o  (code_rd_lane),
      .grant_valid_o(code_rd_any),
      .accept_i     (code_rd_any)
  );

  amp_arb_rr #(
      .N(NumLanes)
  ) u_hdr_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (hdr_rd_req),
      .grant_o      (hdr_rd_gnt),
      .grant_idx_o  (hdr_rd_lane),
      .grant_valid_o(hdr_rd_any),
      .accept_i     (hdr_rd_any)
  );

  amp_ram_2p #(
      .Words(2 * NumLanes * NumWords),
      .DataW(K * EntryW)
  ) u_code_ram (
      .clk_i    (clk_i),
      .rd_en_i  (code_rd_any),
      .rd_addr_i(code_addr(code_rd_lane, rd_slot_q[code_rd_lane], code_rd_word[code_rd_lane])),
      .rd_data_o(code_rd_data),
      .wr_en_i  (code_we),
      .wr_addr_i(code_addr(s4_lane, wr_slot_q[s4_lane], code_wr_word)),
      .wr_data_i(code_wr_data)
  );

  amp_ram_2p #(
      .Words(2 * NumLanes * RleWords),
      .DataW(RleWordSyms * RleEntryW)
  ) u_rle_ram (
      .clk_i    (clk_i),
      .rd_en_i  (pk_rle_rd_en),
      .rd_addr_i(rle_addr(pk_lane, pk_rle_rd_slot, pk_rle_rd_word)),
      .rd_data_o(rle_rd_data),
      .wr_en_i  (rle_we),
      .wr_addr_i(rle_addr(s4_lane, wr_slot_q[s4_lane], rle_wr_word)),
      .wr_data_i(rle_wr_data)
  );

  // Header RAM: written by the packer, read by the lanes' output stages.
  amp_ram_2p #(
      .Words(2 * NumLanes * HdrWords),
      .DataW(HdrWordW)
  ) u_hdr_ram (
      .clk_i    (clk_i),
      .rd_en_i  (hdr_rd_any),
      .rd_addr_i(hdr_addr(hdr_rd_lane, rd_slot_q[hdr_rd_lane], hdr_rd_word[hdr_rd_lane])),
      .rd_data_o(hdr_rd_data),
      .wr_en_i  (hdr_we),
      .wr_addr_i(hdr_addr(pk_lane, hdr_wr_slot, hdr_wr_word)),
      .wr_data_i(hdr_wr_data)
  );

  // ---------------------------------------------------------------------------------------
  // S5: result beats, one output stage per lane
  // ---------------------------------------------------------------------------------------
  for (genvar l = 0; l < NumLanes; l++) begin : gen_out
    amp_huff_out #(
        .K(K)
    ) u_out (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_valid_i     (res_valid[l]),
        .in_ready_o     (res_ready[l]),
        .in_res_i       (res_data[l]),
        .code_rd_en_o   (code_rd_req[l]),
        .code_rd_gnt_i  (code_rd_gnt[l]),
        .code_rd_addr_o (code_rd_word[l]),
        .code_rd_data_i (code_rd_data),
        .hdr_rd_en_o    (hdr_rd_req[l]),
        .hdr_rd_gnt_i   (hdr_rd_gnt[l]),
        .hdr_rd_word_o  (hdr_rd_word[l]),
        .hdr_rd_data_i  (hdr_rd_data),
        .out_valid_o    (htab_valid[l]),
        .out_ready_i    (htab_ready[l]),
        .out_kind_o     (out_kind[l]),
        .out_choice_o   (out_choice[l]),
        .out_cost_o     (out_cost[l]),
        .out_code_rev_o (out_code_rev[l]),
        .out_code_len_o (out_code_len[l]),
        .out_hdr_bits_o (out_hdr_bits[l]),
        .out_hdr_nbits_o(out_hdr_nbits[l]),
        .out_last_o     (out_last[l]),
        .busy_o         (s5_busy[l])
    );
  end

  assign busy_o = readout_busy || ks_valid || sort_busy || hold_valid_q || (pf_level != '0) ||
                  (m1_level != '0) || tree_busy ||
                  (m2l_level != '0) || (m2d_level != '0) || s3_busy ||
                  s4_busy || (s4_out_valid) || pk_busy || (res_valid != '0) || (s5_busy != '0);

endmodule
