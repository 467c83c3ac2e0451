// amp_huff_tree: Huffman tree of one code by the two-queue method, and its level counts.
// Function: leaves arrive in ascending (freq, sym) order (queue A, a four-entry leaf FIFO);
//   internal nodes are appended to queue B (a register array) in the order they are made. One
//   node a cycle: the lighter of the fronts of A and B, a leaf on equal weight, twice; the
//   new node weighs their sum. For node j, C[j] counts the B nodes taken before node j was
//   made. Nodes leave B in the order they were made, so the reverse order of making is
//   breadth first and the internal nodes of one depth are a contiguous range in it; the level
//   walk then takes one cycle a depth: with e_d the internal nodes at depths up to d and
//   n = m - 1 internal nodes, e_0 = 1, e_{d+1} = n - C[n - e_d], and the leaves at depth d + 1
//   are 2 (e_d - e_{d-1}) - (e_{d+1} - e_d). The walk ends when e_{d+1} = e_d.
//   Every leaf taken in is also given out on sl_* with its position in the sorted order.
// Latency: a tree of m leaves takes about m - 1 cycles after its leaves arrive, plus one
//   cycle a depth and two cycles of result hand-over.
// Handshakes: leaf_* valid/ready (a tree's leaves end with leaf_last_i; the next tree's leaves
//   are taken after its result is accepted); res_* valid/ready; sl_* is a write strobe.
// Assumes at least two leaves per tree and a total weight below 2**WeightW with no leaf deeper
//   than NumDepths - 1 (doc/compressed_output.rst: at most 16,385 symbols a block).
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
    // Sorted leaves of one code
    input  logic                             leaf_valid_i,
    output logic                             leaf_ready_o,
    input  logic [    FreqW-1:0]             leaf_freq_i,
    input  logic [     SymW-1:0]             leaf_sym_i,
    input  logic                             leaf_last_i,
    // Sorted leaves given out, position a[idx]
    output logic                             sl_valid_o,
    output logic [   CountW-1:0]             sl_idx_o,
    output logic [    FreqW-1:0]             sl_freq_o,
    output logic [     SymW-1:0]             sl_sym_o,
    // Level counts of the finished tree and its leaf count
    output logic                             res_valid_o,
    input  logic                             res_ready_i,
    output logic [NumDepths-1:0][CountW-1:0] res_bits_o,
    output logic [   CountW-1:0]             res_leaves_o,
    // A tree is in progress
    output logic                             busy_o
);

  localparam int unsigned NodeW = $clog2(MaxLeaves);
  localparam int unsigned BDepth = MaxLeaves / 2 + 1;
  localparam int unsigned BPtrW = $clog2(BDepth);
  localparam int unsigned BCntW = $clog2(BDepth + 1);
  localparam int unsigned DepthW = $clog2(NumDepths);
  localparam int unsigned AFifoDepth = 4;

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

  state_e state_q;
  state_e state_d;

  // Queue A: leaf FIFO (weights only), entry 0 is the front.
  logic [AFifoDepth-1:0][WeightW-1:0] a_w_q;
  logic [AFifoDepth-1:0][WeightW-1:0] a_w_d;
  logic [$clog2(AFifoDepth+1)-1:0] a_cnt_q;
  logic [$clog2(AFifoDepth+1)-1:0] a_cnt_d;
  logic a_last_q;  // the tree's last leaf is in the FIFO or taken
  logic [CountW-1:0] leaves_q;  // leaves received

  // Queue B: node weights, circular.
  logic [WeightW-1:0] b_w_q[BDepth];
  logic [BPtrW-1:0] b_rd_q;
  logic [BPtrW-1:0] b_wr_q;
  logic [BCntW-1:0] b_cnt_q;
  logic [BPtrW-1:0] b_rd_next;
  logic [BPtrW-1:0] b_rd_plus2;
  logic [BPtrW-1:0] b_wr_next;

  // Nodes made and B nodes taken before each.
  logic [CountW-1:0] c_q[MaxLeaves-1];
  logic [NodeW-1:0] node_q;
  logic [CountW-1:0] b_taken_q;

  // Level walk.
  logic [CountW-1:0] n_int_q;
  logic [CountW-1:0] e_prev_q;
  logic [CountW-1:0] e_cur_q;
  logic [DepthW-1:0] depth_q;
  logic [NumDepths-1:0][CountW-1:0] bits_q;

  // Step signals.
  logic leaf_fire;
  logic a_known;
  logic [1:0] a_n;
  logic [1:0] b_n;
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
  logic [1:0] leaves_used;
  logic [1:0] nodes_used;
  logic is_root;
  logic [CountW-1:0] walk_addr;
  logic [CountW-1:0] walk_c;
  logic [CountW-1:0] e_next;
  logic [CountW-1:0] walk_leaves;
  logic walk_end;

  function automatic logic [BPtrW-1:0] b_inc(input logic [BPtrW-1:0] ptr);
    return (ptr == BPtrW'(BDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Leaf input: the FIFO takes leaves of the current tree only.
  always_comb begin
    leaf_ready_o = (state_q == StBuild) && !a_last_q && (32'(a_cnt_q) < AFifoDepth);
    leaf_fire    = leaf_valid_i && leaf_ready_o;
    sl_valid_o   = leaf_fire;
    sl_idx_o     = leaves_q;
    sl_freq_o    = leaf_freq_i;
    sl_sym_o     = leaf_sym_i;
  end

  // Fronts of the two queues.
  always_comb begin
    a0_w       = a_w_q[0];
    a1_w       = a_w_q[1];
    b_rd_next  = b_inc(b_rd_q);
    b_rd_plus2 = b_inc(b_rd_next);
    b_wr_next  = b_inc(b_wr_q);
    b0_w       = b_w_q[b_rd_q];
    b1_w       = b_w_q[b_rd_next];
    a_known    = (a_cnt_q >= 2) || a_last_q;
    a_n        = (a_cnt_q >= 2) ? 2'd2 : 2'(a_cnt_q);
    b_n        = (b_cnt_q >= 2) ? 2'd2 : 2'(b_cnt_q);
    step       = (state_q == StBuild) && a_known && (({1'b0, a_n} + {1'b0, b_n}) >= 3'd2);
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
    leaves_used = 2'(pick1_leaf) + 2'(pick2_leaf);
    nodes_used  = 2'd2 - leaves_used;
    is_root     = a_last_q && (a_cnt_q == 3'(leaves_used)) && (b_cnt_q == BCntW'(nodes_used));
  end

  // Leaf FIFO: pop the leaves taken, push the arriving leaf behind the rest.
  always_comb begin
    logic [$clog2(AFifoDepth+1)-1:0] kept;
    a_w_d = a_w_q;
    kept  = a_cnt_q;
    if (step) begin
      kept = a_cnt_q - 3'(leaves_used);
      for (int unsigned i = 0; i < AFifoDepth; i++) begin
        if (leaves_used == 2'd2) a_w_d[i] = (i + 2 < AFifoDepth) ? a_w_q[i+2] : '0;
        else if (leaves_used == 2'd1) a_w_d[i] = (i + 1 < AFifoDepth) ? a_w_q[i+1] : '0;
      end
    end
    if (leaf_fire) a_w_d[kept[1:0]] = WeightW'(leaf_freq_i);
    a_cnt_d = kept + 3'(leaf_fire);
  end

  // Level walk: internal nodes at depths up to d + 1, and the leaves at depth d + 1.
  always_comb begin
    walk_addr   = n_int_q - e_cur_q;
    walk_c      = c_q[walk_addr[NodeW-1:0]];
    e_next      = n_int_q - walk_c;
    walk_leaves = ((e_cur_q - e_prev_q) << 1) - (e_next - e_cur_q);
    walk_end    = (e_next == e_cur_q);
  end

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
      state_q   <= StBuild;
      a_cnt_q   <= '0;
      a_last_q  <= 1'b0;
      leaves_q  <= '0;
      b_rd_q    <= '0;
      b_wr_q    <= '0;
      b_cnt_q   <= '0;
      node_q    <= '0;
      b_taken_q <= '0;
    end else begin
      state_q <= state_d;
      a_cnt_q <= a_cnt_d;
      if (state_q == StResult && res_ready_i) begin
        a_last_q  <= 1'b0;
        leaves_q  <= '0;
        b_rd_q    <= '0;
        b_wr_q    <= '0;
        b_cnt_q   <= '0;
        node_q    <= '0;
        b_taken_q <= '0;
      end else begin
        if (leaf_fire) begin
          leaves_q <= leaves_q + 1'b1;
          if (leaf_last_i) a_last_q <= 1'b1;
        end
        if (step) begin
          node_q    <= node_q + 1'b1;
          b_taken_q <= b_taken_q + CountW'(nodes_used);
          b_wr_q    <= b_wr_next;
          b_cnt_q   <= b_cnt_q + 1'b1 - BCntW'(nodes_used);
          if (nodes_used == 2'd1) b_rd_q <= b_rd_next;
          else if (nodes_used == 2'd2) b_rd_q <= b_rd_plus2;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    a_w_q <= a_w_d;
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      b_w_q[b_wr_q] <= w1 + w2;
      c_q[node_q]   <= b_taken_q;
    end
  end

  // Walk registers: loaded when the root is made, stepped one depth a cycle.
  always_ff @(posedge clk_i) begin
    if (step && is_root) begin
      n_int_q  <= CountW'(node_q) + 1'b1;
      e_prev_q <= '0;
      e_cur_q  <= CountW'(1);
      depth_q  <= '0;
      bits_q   <= '0;
    end else if (state_q == StWalk) begin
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
