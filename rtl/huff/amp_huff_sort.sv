// amp_huff_sort: insertion sorter of Huffman leaves, one key a cycle in and one a cycle out.
// Function: keys (freq, sym) enter in ascending sym order, grouped in segments (one code each)
//   that a close command ends. A segment leaves, once closed, in ascending (freq, sym) order.
//   Cells 0..Cells-1 hold the keys in that order; each key is broadcast to all cells, and
//   each cell compares it with its own key. Since keys arrive in ascending sym order, a new
//   key goes after every held key of equal freq, so the compare is freq_new < freq_cell, and
//   its results over the cells form a thermometer (sorted cells): a cell takes its left
//   neighbour where its left neighbour's compare is set, the new key where only its own is,
//   and keeps its key otherwise. No priority search, no carry chain across cells.
//   Draining shifts every cell one place toward cell 0. The segment number of each cell (two
//   bits, counting closes) keeps the keys of closed segments ahead of the open segment's
//   keys, so closed segments drain while the next is inserted (insertion and drain in the same
//   cycle). At most three segments are held (two closed, one open), so segment numbers never
//   alias: keys of a new segment wait until the segment three back is drained. Insertion
//   also waits while the last cell is full.
// Latency: a closed segment's first key is at the output in the cycle after its close.
// Handshakes: in_* and out_* are valid/ready. in_close_i marks a close command (no key).
//   out_last_o marks the last key of a segment. in_ready_o does not depend on out_ready_i.
module amp_huff_sort #(
    parameter int unsigned Cells = 316,
    parameter int unsigned FreqW = 15,
    parameter int unsigned SymW  = 9
) (
    // Clock and synchronous active-low reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Keys and segment closes, one a cycle
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic             in_close_i,
    input  logic [FreqW-1:0] in_freq_i,
    input  logic [ SymW-1:0] in_sym_i,
    // Sorted keys of closed segments
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [FreqW-1:0] out_freq_o,
    output logic [ SymW-1:0] out_sym_o,
    output logic             out_last_o,
    // Keys held
    output logic             busy_o
);

  localparam int unsigned CntW = $clog2(Cells + 1);

  if (Cells < 2) begin : gen_check_cells
    $fatal(1, "amp_huff_sort: Cells must be at least 2");
  end

  typedef struct packed {
    logic [FreqW-1:0] freq;
    logic [SymW-1:0]  sym;
  } key_t;

  // Cell state: valid and segment bit are control (reset), the key is data.
  logic [Cells-1:0]      cell_valid_q;
  logic [Cells-1:0]      cell_valid_d;
  logic [Cells-1:0][1:0] cell_seg_q;
  logic [Cells-1:0][1:0] cell_seg_d;
  key_t [Cells-1:0]      cell_key_q;
  key_t [Cells-1:0]      cell_key_d;
  logic [Cells-1:0]      cell_we;

  // Segment bookkeeping: the open segment's bit and key count, the closed segments' counts.
  logic [      1:0]      open_seg_q;
  logic [ CntW-1:0]      open_cnt_q;
  logic [      1:0]      closed_num_q;
  logic [      1:0]      closed_num_d;
  logic [ CntW-1:0]      closed_cnt_q [3];
  logic [ CntW-1:0]      closed_cnt_d [3];

  logic                  ins_fire;
  logic                  close_fire;
  logic                  drain_fire;
  logic                  drain_end;
  logic [Cells-1:0]      cond;
  logic [  Cells:0]      cond_ext;
  key_t                  new_key;

  // Handshakes. Keys and closes wait while three closed segments are held (the oldest one
  // would share the open segment's number); a key also waits for a free last cell.
  always_comb begin
    in_ready_o  = (closed_num_q != 2'd3) && (in_close_i || !cell_valid_q[Cells-1]);
    ins_fire    = in_valid_i && in_ready_o && !in_close_i;
    close_fire  = in_valid_i && in_ready_o && in_close_i;
    out_valid_o = (closed_num_q != 2'd0);
    drain_fire  = out_valid_o && out_ready_i;
    drain_end   = drain_fire && (closed_cnt_q[0] == CntW'(1));
    out_freq_o  = cell_key_q[0].freq;
    out_sym_o   = cell_key_q[0].sym;
    out_last_o  = (closed_cnt_q[0] == CntW'(1));
    busy_o      = (closed_num_q != 2'd0) || (open_cnt_q != '0);
  end

  // Compare of the new key against every cell: set where the new key belongs before the cell.
  // Cells of the older (draining) segment never move behind a new key.
  always_comb begin
    new_key.freq = in_freq_i;
    new_key.sym  = in_sym_i;
    for (int unsigned i = 0; i < Cells; i++) begin
      cond[i] = !cell_valid_q[i] ||
                ((cell_seg_q[i] == open_seg_q) && (in_freq_i < cell_key_q[i].freq));
    end
    cond_ext = {1'b1, cond};
  end

  // Next cell contents. Insert only: shift right from the insertion point. Drain only: shift
  // left. Both: shift left below the insertion point, the new key at it, hold above it.
  always_comb begin
    for (int unsigned i = 0; i < Cells; i++) begin
      cell_valid_d[i] = cell_valid_q[i];
      cell_seg_d[i]   = cell_seg_q[i];
      cell_key_d[i]   = cell_key_q[i];
      cell_we[i]      = 1'b0;
      if (ins_fire && !drain_fire) begin
        cell_we[i] = cond[i];
        if (i > 0 && cond[(i>0)?i-1 : 0]) begin
          cell_valid_d[i] = cell_valid_q[(i>0)?i-1 : 0];
          cell_seg_d[i]   = cell_seg_q[(i>0)?i-1 : 0];
          cell_key_d[i]   = cell_key_q[(i>0)?i-1 : 0];
        end else begin
          cell_valid_d[i] = 1'b1;
          cell_seg_d[i]   = open_seg_q;
          cell_key_d[i]   = new_key;
        end
      end else if (drain_fire) begin
        cell_we[i] = 1'b1;
        if (ins_fire && cond_ext[i+1]) begin
          cell_we[i]      = !cond[i];
          cell_valid_d[i] = 1'b1;
          cell_seg_d[i]   = open_seg_q;
          cell_key_d[i]   = new_key;
        end else if (i + 1 < Cells) begin
          cell_valid_d[i] = cell_valid_q[(i+1<Cells)?i+1 : i];
          cell_seg_d[i]   = cell_seg_q[(i+1<Cells)?i+1 : i];
          cell_key_d[i]   = cell_key_q[(i+1<Cells)?i+1 : i];
        end else begin
          cell_valid_d[i] = 1'b0;
        end
      end
    end
  end

  // Closed-segment counts: a three-entry queue, head decremented by each drained key.
  always_comb begin
    closed_num_d = closed_num_q;
    closed_cnt_d = closed_cnt_q;
    if (drain_fire) closed_cnt_d[0] = closed_cnt_q[0] - 1'b1;
    if (drain_end) begin
      closed_cnt_d[0] = closed_cnt_q[1];
      closed_cnt_d[1] = closed_cnt_q[2];
      closed_num_d    = closed_num_d - 1'b1;
    end
    if (close_fire) begin
      closed_cnt_d[closed_num_d] = open_cnt_q;
      closed_num_d               = closed_num_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cell_valid_q <= '0;
      cell_seg_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < Cells; i++) begin
        if (cell_we[i]) begin
          cell_valid_q[i] <= cell_valid_d[i];
          cell_seg_q[i]   <= cell_seg_d[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Cells; i++) begin
      if (cell_we[i]) cell_key_q[i] <= cell_key_d[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_seg_q   <= '0;
      open_cnt_q   <= '0;
      closed_num_q <= '0;
      closed_cnt_q <= '{default: '0};
    end else begin
      if (close_fire) begin
        open_seg_q <= open_seg_q + 1'b1;
        open_cnt_q <= '0;
      end else if (ins_fire) begin
        open_cnt_q <= open_cnt_q + 1'b1;
      end
      closed_num_q <= closed_num_d;
      closed_cnt_q <= closed_cnt_d;
    end
  end

endmodule
