// amp_zstd_huf_pack: packs the Huffman table unit's entries (amp_zstd_huf_tab, one entry a
//   cycle) into table words of four entries (entry 4 * word + lane in lane order) for the
//   stream decoders' table copies, which have no write mask; doc/units/zstd_tables.rst,
//   "Huffman table storage".
// Function: four partial words (slots), each with its word index, the entries so far and a
//   mask of its lanes written. An entry goes into the slot of its word, or else into a free
//   slot; every entry writes its slot's word as merged so far (lanes not yet written are 0),
//   and a slot whose four lanes are written is freed. Four slots suffice because a symbol's
//   entries are consecutive and aligned to their count (2**(weight-1)): words of weight 3
//   and above are filled by one symbol in four consecutive entries (one partial word), the
//   weight-1 and weight-2 entries each advance one rank pointer (one partial word each), and
//   the word where the weight-1 entries end and the weight-2 entries begin waits for both
//   (one more). A word of a 2-entry table (max_bits 1) stays partial; clear_i (a new build)
//   empties the slots.
// Latency: the word write one cycle after its entry (registered write port).
// Handshakes: in_valid_i one entry; wr_valid_o one word write; no back-pressure.
module amp_zstd_huf_pack
  import amp_zstd_pkg::*;
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // A new table build starts
    input  logic                          clear_i,
    // Entries of the table unit
    input  logic                          in_valid_i,
    input  logic       [    HufAddrW-1:0] in_addr_i,
    input  huf_entry_t                    in_entry_i,
    // Word writes to the table copies
    output logic                          wr_valid_o,
    output logic       [HufWordAddrW-1:0] wr_addr_o,
    output logic       [    HufWordW-1:0] wr_word_o
);

  localparam int unsigned Slots = 4;
  localparam int unsigned EntW = $bits(huf_entry_t);

  if (HufWordLanes != (1 << HufLaneW) || HufWordW != HufWordLanes * EntW) begin : gen_check_word
    $fatal(1, "amp_zstd_huf_pack: a table word must hold 2**HufLaneW entries");
  end

  logic [       Slots-1:0]           slot_v_q;
  logic [HufWordAddrW-1:0]           slot_idx_q [Slots];
  logic [HufWordLanes-1:0]           slot_mask_q[Slots];
  logic [HufWordLanes-1:0][EntW-1:0] slot_data_q[Slots];

  logic [HufWordAddrW-1:0]           in_word;
  logic [    HufLaneW-1:0]           in_lane;
  logic [       Slots-1:0]           hit;
  logic [       Slots-1:0]           free_first;
  logic [       Slots-1:0]           sel;
  logic [HufWordLanes-1:0]           sel_mask;
  logic [HufWordLanes-1:0][EntW-1:0] sel_data;
  logic [HufWordLanes-1:0]           new_mask;
  logic [HufWordLanes-1:0][EntW-1:0] new_data;
  logic                              new_full;

  assign in_word = in_addr_i[HufAddrW-1:HufLaneW];
  assign in_lane = in_addr_i[HufLaneW-1:0];

  // Slot of the entry's word, else the lowest free slot (one-hot)
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      hit[s] = slot_v_q[s] && slot_idx_q[s] == in_word;
    end
    free_first = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_v_q[s]) free_first = Slots'(1) << s;
    end
    sel = (hit != '0) ? hit : free_first;
  end

  // The slot's word with this entry merged
  always_comb begin
    sel_mask = '0;
    sel_data = '0;
    for (int s = 0; s < Slots; s++) begin
      if (hit[s]) begin
        sel_mask = slot_mask_q[s];
        sel_data = slot_data_q[s];
      end
    end
    new_mask          = sel_mask | (HufWordLanes'(1) << in_lane);
    new_data          = sel_data;
    new_data[in_lane] = in_entry_i;
    new_full          = new_mask == '1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_v_q <= '0;
    end else if (clear_i) begin
      slot_v_q <= '0;
    end else if (in_valid_i) begin
      for (int s = 0; s < Slots; s++) begin
        if (sel[s]) slot_v_q[s] <= !new_full;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (in_valid_i && sel[s]) begin
        slot_idx_q[s]  <= in_word;
        slot_mask_q[s] <= new_mask;
        slot_data_q[s] <= new_data;
      end
    end
  end

  // Registered write port of the table copies
  logic                    wr_valid_q;
  logic [HufWordAddrW-1:0] wr_addr_q;
  logic [    HufWordW-1:0] wr_word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      wr_addr_q <= in_word;
      wr_word_q <= new_data;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_addr_o  = wr_addr_q;
  assign wr_word_o  = wr_word_q;

endmodule
