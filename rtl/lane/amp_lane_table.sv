// amp_lane_table: hash table of one lane, NB banks of R rows, each bank two ways (stage T).
// Function: a bucket's slots live in two one-read one-write RAMs (ways) of a bank; the flops
//   live[r] (row written in this segment) and newest[r] (way holding slot 0) complete it. A
//   bank request reads both ways at its row; the new slot {1, pos, bytes} is written into the
//   older way (and valid 0 into the other way when the row was not live) in the next cycle,
//   from a write register. A request that reads the row whose write is in that register takes
//   the register's word instead of the RAM's (forwarding), so the RAMs' read-during-write
//   behaviour never matters. clear_i empties the table in one cycle (all live bits cleared).
// Latency: way data and slot order are valid one cycle after the request (RAM read latency);
//   they hold while adv_i is low.
// Handshakes: none; reads and registers load only when adv_i is high; a registered write
//   always issues in the cycle after its request.
module amp_lane_table #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config),
    localparam int unsigned HE = amp_cfg_pkg::hash_entries(Config),
    localparam int unsigned BankW = $clog2(NB),
    localparam int unsigned RowW = $clog2(HE) - BankW,
    localparam int unsigned Rows = HE / NB,
    localparam int unsigned PosW = 20,
    localparam int unsigned SlotBytes = 2 * W + 1,
    localparam int unsigned SlotW = 1 + PosW + SlotBytes * 8
) (
    // Clock and synchronous active-low reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Lane-wide pipeline enable
    input  logic                                    adv_i,
    // Segment start: empty the table
    input  logic                                    clear_i,
    // Bank requests from the owner selection
    input  logic [NB-1:0]                           req_i,
    input  logic [NB-1:0][     RowW-1:0]            req_row_i,
    input  logic [NB-1:0][     PosW-1:0]            req_pos_i,
    input  logic [NB-1:0][SlotBytes-1:0][      7:0] req_bytes_i,
    // Bucket read results, one cycle later: ways as stored, slot order
    output logic [NB-1:0]                           rd_req_o,
    output logic [NB-1:0]                           rd_live_o,
    output logic [NB-1:0]                           rd_newest_o,
    output logic [NB-1:0][          1:0][SlotW-1:0] rd_way_o
);

  if (Rows < 2 || (Rows & (Rows - 1)) != 0) begin : gen_check_rows
    $fatal(1, "amp_lane_table: HE / NB must be a power of two of at least 2");
  end

  for (genvar b = 0; b < NB; b++) begin : gen_bank
    logic [ Rows-1:0] live_q;
    logic [ Rows-1:0] newest_q;
    logic             access;
    logic             row_live;
    logic             row_newest;
    logic             new_way;
    logic [SlotW-1:0] slot_new;

    // Row state of the requested row; the way to overwrite is the one not holding slot 0,
    // way 1 for a row not yet live (its other way is then written invalid).
    always_comb begin
      access     = adv_i && req_i[b];
      row_live   = live_q[req_row_i[b]];
      row_newest = newest_q[req_row_i[b]];
      new_way    = row_live ? !row_newest : 1'b1;
      slot_new   = {1'b1, req_pos_i[b], req_bytes_i[b]};
    end

    // Live bits: control state, reset and cleared at each segment start. Newest-way bits:
    // meaningful only for live rows, so not reset. Both change in the cycle of the request,
    // so the next request of the row sees them at once.
    logic [Rows-1:0] live_d;
    logic [Rows-1:0] newest_d;
    logic [Rows-1:0] row_onehot;

    always_comb begin
      row_onehot = Rows'(1) << req_row_i[b];
      live_d     = clear_i ? '0 : (live_q | (access ? row_onehot : '0));
      newest_d   = (newest_q & ~row_onehot) | (new_way ? row_onehot : '0);
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        live_q <= '0;
      end else begin
        live_q <= live_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (access) newest_q <= newest_d;
    end

    // Write register: the request's insertion, written one cycle later. wr_way_q[w] says that
    // way w is written: the new way, and the other way too when the row was not live.
    logic [      1:0] wr_way_q;
    logic [      1:0] wr_way_d;
    logic             wr_new_way_q;
    logic [ RowW-1:0] wr_row_q;
    logic [SlotW-1:0] wr_slot_q;

    always_comb begin
      for (int unsigned w = 0; w < 2; w++) begin
        wr_way_d[w] = access && ((new_way == w[0]) || !row_live);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wr_way_q <= '0;
      end else begin
        wr_way_q <= wr_way_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (access) begin
        wr_new_way_q <= new_way;
        wr_row_q     <= req_row_i[b];
        wr_slot_q    <= slot_new;
      end
    end

    // Forwarding: a request that reads the row being written in this cycle takes the write
    // register's word for each written way (the RAM's read of that way is discarded). The
    // forwarded slot loads with the request and holds while adv_i is low, like the RAM data.
    logic [      1:0]            fwd_d;
    logic [      1:0]            fwd_q;
    logic                        fwd_new_way_q;
    logic [SlotW-1:0]            fwd_slot_q;
    logic [      1:0][SlotW-1:0] wr_word;
    logic [      1:0][SlotW-1:0] ram_rdata;

    always_comb begin
      for (int unsigned w = 0; w < 2; w++) begin
        wr_word[w] = (wr_new_way_q == w[0]) ? wr_slot_q : '0;
        fwd_d[w]   = wr_way_q[w] && (wr_row_q == req_row_i[b]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fwd_q <= '0;
      end else if (access) begin
        fwd_q <= fwd_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (access) begin
        fwd_new_way_q <= wr_new_way_q;
        fwd_slot_q    <= wr_slot_q;
      end
    end

    for (genvar w = 0; w < 2; w++) begin : gen_way
      amp_ram_2p #(
          .Words(Rows),
          .DataW(SlotW)
      ) u_way_ram (
          .clk_i    (clk_i),
          .rd_en_i  (access),
          .rd_addr_i(req_row_i[b]),
          .rd_data_o(ram_rdata[w]),
          .wr_en_i  (wr_way_q[w]),
          .wr_addr_i(wr_row_q),
          .wr_data_i(wr_word[w])
      );

      // A forwarded way holds the new slot, or valid 0 (first insertion of the row)
      always_comb begin
        if (!fwd_q[w]) begin
          rd_way_o[b][w] = ram_rdata[w];
        end else begin
          rd_way_o[b][w] = (fwd_new_way_q == w[0]) ? fwd_slot_q : '0;
        end
      end
    end

    // Fields that travel beside the read data
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_req_o[b] <= 1'b0;
      end else if (adv_i) begin
        rd_req_o[b] <= req_i[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (adv_i) begin
        rd_live_o[b]   <= row_live;
        rd_newest_o[b] <= row_live && row_newest;
      end
    end
  end

endmodule
