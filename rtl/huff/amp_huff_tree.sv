// amp_huff_tree: Huffman tree of one code by the two-queue method, and its level counts.
// Function: leaves arrive in ascending (freq, sym) order, one or two a cycle, into queue A
//   (a six-entry leaf FIFO); internal nodes form queue B in the order they are made. One node
//   a cycle: the lighter of the fronts of A and B, a leaf on equal weight, twice; the new node
//   weighs their sum. For node j, C[j] counts the B nodes taken before node j was made. Node
//   weights and C[j] go to a node RAM, two nodes a word; the front of B is an eight-entry
//   window of weights refilled from the RAM, from the newest node's register or by the new
//   node itself. Nodes leave B in the order they were made, so the internal nodes of one
//   depth are a contiguous range of it and the level walk takes one cycle a depth: with e_d
//   the internal nodes at depths up to d and n = m - 1, e_0 = 1, e_{d+1} = n - C[n - e_d],
//   and the leaves at depth d + 1 are 2 (e_d - e_{d-1}) - (e_{d+1} - e_d); the node read for
//   depth d + 1 is C[n - e_d], the word just read. Every leaf taken in is also given out on
//   sl_* with its position in sorted order (two leaves: positions idx and idx + 1).
// Latency: a tree of m leaves takes about m - 1 cycles once its leaves are available two a
//   cycle, plus one cycle a depth, two for the walk's first read and two of result hand-over.
// Handshakes: leaf_* valid/ready, one or two leaves a transfer (leaf_two_i), ready from
//   registers only (a transfer needs room for two); a tree's leaves end with leaf_last_i, and
//   the next tree's leaves are taken after its result is accepted; res_* valid/ready; sl_* is
//   a write strobe.
module amp_huff_tree #(
    parameter int unsigned MaxLeaves = 286,
    parameter int unsigned FreqW     = 15,
    parameter int unsigned SymW      = 9,
    parameter int unsigned WeightW   = 16,
    parameter int unsigned NumDepths = 32,
    parameter int unsigned CountW    = 9
) (
    // Clock and synchronous active-low reset
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Sorted leaves of one code, one or two a transfer (leaf 0 first)
    input  logic                             leaf_valid_i,
    output logic                             leaf_ready_o,
    input  logic                             leaf_two_i,
    input  logic [          1:0][ FreqW-1:0] leaf_freq_i,
    input  logic [          1:0][  SymW-1:0] leaf_sym_i,
    input  logic                             leaf_last_i,
    // Sorted leaves given out, positions a[idx] and, with sl_two_o, a[idx + 1]
    output logic                             sl_valid_o,
    output logic                             sl_two_o,
    output logic [   CountW-1:0]             sl_idx_o,
    output logic [          1:0][ FreqW-1:0] sl_freq_o,
    output logic [          1:0][  SymW-1:0] sl_sym_o,
    // Level counts of the finished tree and its leaf count
    output logic                             res_valid_o,
    input  logic                             res_ready_i,
    output logic [NumDepths-1:0][CountW-1:0] res_bits_o,
    output logic [   CountW-1:0]             res_leaves_o,
    // A tree is in progress
    output logic                             busy_o
);

  localparam int unsigned NodeW = $clog2(MaxLeaves);
  localparam int unsigned NumNodes = MaxLeaves - 1;
  localparam int unsigned PairWords = (NumNodes + 1) / 2;
  localparam int unsigned PairAddrW = (PairWords > 1) ? $clog2(PairWords) : 1;
  localparam int unsigned BDepth = MaxLeaves / 2 + 1;  // nodes held in B at most
  localparam int unsigned BCntW = $clog2(BDepth + 1);
  localparam int unsigned DepthW = $clog2(NumDepths);
  // Room for two arrivals on top of the four entries that two picks a cycle can need.
  localparam int unsigned AFifoDepth = 6;
  localparam int unsigned ACntW = $clog2(AFifoDepth + 1);
  localparam int unsigned WinDepth = 8;
  localparam int unsigned WinCntW = $clog2(WinDepth + 1);

  // Assumes at least two leaves per tree and a total weight below 2**WeightW, so that no leaf
  // is deeper than NumDepths - 1 (amp_huff_pkg::NumDepths; doc/compressed_output.rst: at most
  // 16,385 symbols a block).
  if (MaxLeaves < 2 || CountW < $clog2(MaxLeaves + 1)) begin : gen_check_size
    $fatal(1, "amp_huff_tree: MaxLeaves must be at least 2 and fit CountW bits");
  end
  if (WeightW < FreqW) begin : gen_check_weight
    $fatal(1, "amp_huff_tree: WeightW must be at least FreqW");
  end

  typedef enum logic [1:0] {
    StBuild,  // making nodes
    StWalk,   // level walk, one depth a cycle
    StResult  // level counts held until accepted
  } state_e;

  // A node in the node RAM: its weight and C[j].
  typedef struct packed {
    logic [WeightW-1:0] w;
    logic [CountW-1:0]  c;
  } node_t;

  state_e state_q;
  state_e state_d;

  // Queue A: leaf FIFO (weights only), entry 0 is the front.
  logic [AFifoDepth-1:0][WeightW-1:0] a_w_q;
  logic [AFifoDepth-1:0][WeightW-1:0] a_w_d;
  logic [ACntW-1:0] a_cnt_q;
  logic [ACntW-1:0] a_cnt_d;
  logic a_last_q;  // the tree's last leaf is in the FIFO or taken
  logic [CountW-1:0] leaves_q;  // leaves received

  // Queue B: nodes made, nodes taken, and the window of weights at its front (entry 0 is
  // node b_taken_q); fetch_q is the next node to enter the window.
  logic [NodeW-1:0] node_q;
  logic [CountW-1:0] b_taken_q;
  logic [BCntW-1:0] b_cnt_q;
  logic [NodeW-1:0] fetch_q;
  logic [WinDepth-1:0][WeightW-1:0] win_q;
  logic [WinDepth-1:0][WeightW-1:0] win_d;
  logic [WinCntW-1:0] win_cnt_q;
  logic [WinCntW-1:0] win_cnt_d;
  node_t pend_q;  // even node waiting for its odd partner (node_q odd)
  logic [WeightW-1:0] last_w_q;  // weight of the newest node
  // Window read in flight: its node count and whether it starts at an odd node.
  logic rd_pend_q;
  logic [1:0] rd_n_q;
  logic rd_odd_q;

  // Level walk.
  logic [CountW-1:0] n_int_q;
  logic [NodeW-1:0] root_q;
  logic walk_pend_q;
  logic walk_half_q;
  logic [CountW-1:0] e_prev_q;
  logic [CountW-1:0] e_cur_q;
  logic [DepthW-1:0] depth_q;
  logic [NumDepths-1:0][CountW-1:0] bits_q;

  // Step signals.
  logic leaf_fire;
  logic a_known;
  logic [1:0] a_n;
  logic [1:0] b_n;
  logic win_ok;
  logic step;
  logic pick1_leaf;
  logic pick2_leaf;
  logic fa_avail;
  logic fb_avail;
  logic [WeightW-1:0] a0_w;
  logic [WeightW-1:0] a1_w;
  logic [WeightW-1:0] b0_w;
  logic [WeightW-1:0] b1_w;
  logic [WeightW-1:0] fa_w;
  logic [WeightW-1:0] fb_w;
  logic [WeightW-1:0] w1;
  logic [WeightW-1:0] w2;
  logic [WeightW-1:0] w_new;
  logic [1:0] leaves_used;
  logic [1:0] nodes_used;
  logic is_root;
  node_t node_new;

  // Fetch and RAM signals.
  logic [WinCntW-1:0] arr_n;
  logic [WinCntW-1:0] room;
  logic fetch_newest;
  logic fetch_in_ram;
  logic [1:0] rd_n;
  logic byp;
  logic direct;
  logic ram_rd_en;
  logic [PairAddrW-1:0] ram_rd_addr;
  logic [1:0][$bits(node_t)-1:0] ram_rd_data;
  logic ram_wr_en;
  logic [PairAddrW-1:0] ram_wr_addr;
  logic [1:0][$bits(node_t)-1:0] ram_wr_data;
  node_t rd_lo;
  node_t rd_hi;
  logic [CountW-1:0] walk_c;
  logic [CountW-1:0] e_next;
  logic [CountW-1:0] walk_leaves;
  logic walk_end;
  logic walk_issue;

  // Leaf input: the FIFO takes leaves of the current tree only, a transfer when two more fit
  // beside the entries held (counted before this cycle's picks, so ready is a register
  // compare).
  always_comb begin
    leaf_ready_o = (state_q == StBuild) && !a_last_q && (32'(a_cnt_q) + 2 <= AFifoDepth);
    leaf_fire    = leaf_valid_i && leaf_ready_o;
    sl_valid_o   = leaf_fire;
    sl_two_o     = leaf_two_i;
    sl_idx_o     = leaves_q;
    sl_freq_o    = leaf_freq_i;
    sl_sym_o     = leaf_sym_i;
  end

  // Fronts of the two queues. A step waits until the window holds the front nodes of B that
  // a pick may need (two, or all of B when it holds fewer).
  always_comb begin
    a0_w    = a_w_q[0];
    a1_w    = a_w_q[1];
    b0_w    = win_q[0];
    b1_w    = win_q[1];
    a_known = (a_cnt_q >= 2) || a_last_q;
    a_n     = (a_cnt_q >= 2) ? 2'd2 : 2'(a_cnt_q);
    b_n     = (b_cnt_q >= 2) ? 2'd2 : 2'(b_cnt_q);
    win_ok  = (32'(win_cnt_q) >= 32'(b_n));
    step    = (state_q == StBuild) && a_known && win_ok && (({1'b0, a_n} + {1'b0, b_n}) >= 3'd2);
  end

  // Two picks: a leaf when its weight is at most the node's; an empty queue is never taken.
  always_comb begin
    pick1_leaf = (a_n != 2'd0) && ((b_n == 2'd0) || (a0_w <= b0_w));
    if (pick1_leaf) begin
      fa_avail = (a_n == 2'd2);
      fa_w     = a1_w;
      fb_avail = (b_n != 2'd0);
      fb_w     = b0_w;
    end else begin
      fa_avail = (a_n != 2'd0);
      fa_w     = a0_w;
      fb_avail = (b_n == 2'd2);
      fb_w     = b1_w;
    end
    pick2_leaf  = fa_avail && (!fb_avail || (fa_w <= fb_w));
    w1          = pick1_leaf ? a0_w : b0_w;
    w2          = pick2_leaf ? fa_w : fb_w;
    w_new       = w1 + w2;
    leaves_used = 2'(pick1_leaf) + 2'(pick2_leaf);
    nodes_used  = 2'd2 - leaves_used;
    is_root     = a_last_q && (a_cnt_q == ACntW'(leaves_used)) && (b_cnt_q == BCntW'(nodes_used));
    node_new.w  = w_new;
    node_new.c  = b_taken_q;
  end

  // Leaf FIFO: pop the leaves taken, push the arriving leaves behind the rest (at most four
  // are kept when a transfer is taken, so both fit).
  always_comb begin
    logic [ACntW-1:0] kept;
    a_w_d = a_w_q;
    kept  = a_cnt_q;
    if (step) begin
      kept = a_cnt_q - ACntW'(leaves_used);
      for (int unsigned i = 0; i < AFifoDepth; i++) begin
        if (leaves_used == 2'd2) a_w_d[i] = (i + 2 < AFifoDepth) ? a_w_q[i+2] : '0;
        else if (leaves_used == 2'd1) a_w_d[i] = (i + 1 < AFifoDepth) ? a_w_q[i+1] : '0;
      end
    end
    if (leaf_fire) begin
      a_w_d[kept] = WeightW'(leaf_freq_i[0]);
      if (leaf_two_i) a_w_d[kept+1'b1] = WeightW'(leaf_freq_i[1]);
    end
    a_cnt_d = kept + (leaf_fire ? (leaf_two_i ? ACntW'(2) : ACntW'(1)) : '0);
  end

  // Window fetch, in node order: a RAM word (an odd node alone, or an even node and its
  // partner), else the newest node from its register, then the node made this cycle when
  // every older node is in the window. Room is counted without this cycle's picks, so the
  // picks stay off the RAM address.
  always_comb begin
    arr_n        = rd_pend_q ? WinCntW'(rd_n_q) : '0;
    room         = WinCntW'(WinDepth) - win_cnt_q - arr_n;
    // An older node is in the RAM (an even one with its partner, since a newer node exists);
    // the newest node is taken from its register.
    fetch_newest = (NodeW'(fetch_q + 1'b1) == node_q);
    fetch_in_ram = (NodeW'(fetch_q + 1'b1) < node_q);
    rd_n         = '0;
    if ((state_q == StBuild) && fetch_in_ram && room != '0) begin
      rd_n = (!fetch_q[0] && room >= WinCntW'(2)) ? 2'd2 : 2'd1;
    end
    byp = (state_q == StBuild) && fetch_newest && (room != '0);
    // Not with a read issued: its nodes, older than the new one, arrive only next cycle.
    direct = step && (rd_n == '0) && ((fetch_q + NodeW'(byp)) == node_q) &&
             ((32'(room) - 32'(byp)) >= 1);
  end

  // Window: the picked nodes leave the front; fetched nodes join the back in node order.
  always_comb begin
    logic [WinCntW-1:0] cnt;
    win_d = win_q;
    cnt   = win_cnt_q;
    if (step) begin
      cnt = win_cnt_q - WinCntW'(nodes_used);
      for (int unsigned i = 0; i < WinDepth; i++) begin
        if (nodes_used == 2'd2) win_d[i] = (i + 2 < WinDepth) ? win_q[i+2] : '0;
        else if (nodes_used == 2'd1) win_d[i] = (i + 1 < WinDepth) ? win_q[i+1] : '0;
      end
    end
    if (rd_pend_q) begin
      if (rd_odd_q) begin
        win_d[cnt] = rd_hi.w;
        cnt        = cnt + 1'b1;
      end else begin
        win_d[cnt] = rd_lo.w;
        cnt        = cnt + 1'b1;
        if (rd_n_q == 2'd2) begin
          win_d[cnt] = rd_hi.w;
          cnt        = cnt + 1'b1;
        end
      end
    end
    if (byp) begin
      win_d[cnt] = last_w_q;
      cnt        = cnt + 1'b1;
    end
    if (direct) begin
      win_d[cnt] = w_new;
      cnt        = cnt + 1'b1;
    end
    win_cnt_d = cnt;
  end

  // Node RAM: an odd node is written with its waiting even partner; the root also alone.
  always_comb begin
    ram_wr_en      = step && (node_q[0] || is_root);
    ram_wr_addr    = PairAddrW'(node_q >> 1);
    ram_wr_data[0] = node_q[0] ? pend_q : node_new;
    ram_wr_data[1] = node_new;
    rd_lo          = ram_rd_data[0];
    rd_hi          = ram_rd_data[1];
  end

  // Level walk: the node read for this depth, internal nodes at depths up to d + 1, and the
  // leaves at depth d + 1; the read for the next depth is at the C value just read.
  always_comb begin
    walk_c      = walk_half_q ? rd_hi.c : rd_lo.c;
    e_next      = n_int_q - walk_c;
    walk_leaves = ((e_cur_q - e_prev_q) << 1) - (e_next - e_cur_q);
    walk_end    = walk_pend_q && (e_next == e_cur_q);
    walk_issue  = (state_q == StWalk) && (!walk_pend_q || !walk_end);
    if (state_q == StWalk) begin
      ram_rd_en   = walk_issue;
      ram_rd_addr = walk_pend_q ? PairAddrW'(walk_c >> 1) : PairAddrW'(root_q >> 1);
    end else begin
      ram_rd_en   = (rd_n != '0);
      ram_rd_addr = PairAddrW'(fetch_q >> 1);
    end
  end

  amp_ram_2p #(
      .Words(PairWords),
      .DataW(2 * $bits(node_t))
  ) u_node_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StBuild:  if (step && is_root) state_d = StWalk;
      StWalk:   if (walk_end) state_d = StResult;
      StResult: if (res_ready_i) state_d = StBuild;
      default:  state_d = StBuild;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= StBuild;
      a_cnt_q     <= '0;
      a_last_q    <= 1'b0;
      leaves_q    <= '0;
      node_q      <= '0;
      b_taken_q   <= '0;
      b_cnt_q     <= '0;
      fetch_q     <= '0;
      win_cnt_q   <= '0;
      rd_pend_q   <= 1'b0;
      walk_pend_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      a_cnt_q     <= a_cnt_d;
      rd_pend_q   <= (state_q == StBuild) && (rd_n != '0);
      walk_pend_q <= walk_issue;
      if (state_q == StResult && res_ready_i) begin
        a_last_q  <= 1'b0;
        leaves_q  <= '0;
        node_q    <= '0;
        b_taken_q <= '0;
        b_cnt_q   <= '0;
        fetch_q   <= '0;
        win_cnt_q <= '0;
      end else begin
        if (leaf_fire) begin
          leaves_q <= leaves_q + (leaf_two_i ? CountW'(2) : CountW'(1));
          if (leaf_last_i) a_last_q <= 1'b1;
        end
        win_cnt_q <= win_cnt_d;
        fetch_q   <= fetch_q + NodeW'(rd_n) + NodeW'(byp) + NodeW'(direct);
        if (step) begin
          node_q    <= node_q + 1'b1;
          b_taken_q <= b_taken_q + CountW'(nodes_used);
          b_cnt_q   <= b_cnt_q + 1'b1 - BCntW'(nodes_used);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    a_w_q <= a_w_d;
  end

  // The window changes only with a pick, an arrival or a fetch from the registers.
  always_ff @(posedge clk_i) begin
    if (step || rd_pend_q || byp || direct) win_q <= win_d;
  end

  always_ff @(posedge clk_i) begin
    if (rd_n != '0) begin
      rd_n_q   <= rd_n;
      rd_odd_q <= fetch_q[0];
    end
    if (step && !node_q[0]) pend_q <= node_new;
    if (step) last_w_q <= w_new;
    if (walk_issue) walk_half_q <= walk_pend_q ? walk_c[0] : root_q[0];
  end

  // Walk registers: loaded when the root is made, stepped one depth a cycle once the first
  // read is back.
  always_ff @(posedge clk_i) begin
    if (step && is_root) begin
      n_int_q  <= CountW'(node_q) + 1'b1;
      root_q   <= node_q;
      e_prev_q <= '0;
      e_cur_q  <= CountW'(1);
      depth_q  <= '0;
      bits_q   <= '0;
    end else if (state_q == StWalk && walk_pend_q) begin
      bits_q[depth_q+1'b1] <= walk_leaves;
      if (!walk_end) begin
        e_prev_q <= e_cur_q;
        e_cur_q  <= e_next;
        depth_q  <= depth_q + 1'b1;
      end
    end
  end

  assign res_valid_o  = (state_q == StResult);
  assign res_bits_o   = bits_q;
  assign res_leaves_o = leaves_q;
  assign busy_o       = (state_q != StBuild) || (leaves_q != '0);

endmodule
