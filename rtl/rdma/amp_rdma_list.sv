// amp_rdma_list: issue order of every requester's bursts, as one linked list a requester
//   through the IDs of the read DMA.
// Function: at the AR grant the burst's record (beats - 1, range sequence number, last burst of
//   the range) is written at its ID, and the ID is linked behind the requester's last burst.
//   Each requester sees its oldest burst (head): valid, ID and record; a pop moves the head to
//   the next ID of the list. A burst stays in the list from its grant until its order logic
//   has finished with it, so no requester has more entries than the IDs it holds and the
//   per-ID storage (MaxOut entries) replaces a burst FIFO of IdCap entries a requester.
// Latency: a burst pushed in cycle n is the head (when the list was empty) from n+1; a pop in
//   cycle n shows the next burst from n+1. The link to a pushed ID is written in n+1 and
//   bypassed to a pop in that cycle.
// Handshakes: push_i one-hot (the AR grant), at most one a cycle, with an ID not in any list;
//   pop_i[r] only while head_valid_o[r].
module amp_rdma_list #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    parameter int unsigned NumReq = amp_cfg_pkg::num_rd_requesters(Config),
    localparam int unsigned MaxOut = amp_cfg_pkg::max_rd_outstanding(Config),
    localparam int unsigned IdxW = $clog2(MaxOut),
    localparam int unsigned BurstLenW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats),
    localparam int unsigned SeqW = 4
) (
    // Clock and synchronous active-low reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Burst granted (AR issue): one-hot requester, ID and record
    input  logic [   NumReq-1:0] push_i,
    input  logic [     IdxW-1:0] push_id_i,
    input  logic [BurstLenW-1:0] push_nbm1_i,
    input  logic [     SeqW-1:0] push_seq_i,
    input  logic                 push_last_i,
    // Oldest burst of each requester, and its removal
    output logic [   NumReq-1:0] head_valid_o,
    output logic [     IdxW-1:0] head_id_o   [NumReq],
    output logic [BurstLenW-1:0] head_nbm1_o [NumReq],
    output logic [     SeqW-1:0] head_seq_o  [NumReq],
    output logic [   NumReq-1:0] head_last_o,
    input  logic [   NumReq-1:0] pop_i
);

  localparam int unsigned RecW = BurstLenW + SeqW + 1;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_rdma_list: unknown Config");
  end
  if (NumReq < 1 || (1 << IdxW) != MaxOut) begin : gen_check_ids
    $fatal(1, "amp_rdma_list: max_rd_outstanding must be a power of two");
  end

  // Per-ID state: the burst record and the next ID of the same requester's list
  logic [  RecW-1:0] rec_q       [MaxOut];
  logic [  IdxW-1:0] next_q      [MaxOut];
  // Per-requester state: list not empty, first and last ID
  logic [NumReq-1:0] valid_q;
  logic [  IdxW-1:0] head_q      [NumReq];
  logic [  IdxW-1:0] tail_q      [NumReq];

  logic              push_any;
  logic              link;
  logic [  IdxW-1:0] link_id;
  logic              link_q;
  logic [  IdxW-1:0] link_id_q;
  logic [  IdxW-1:0] link_next_q;

  // The pushing requester's last ID gets the new ID as its next (one push a cycle, so one
  // write of the next pointers), selected by the one-hot grant and registered: the write
  // happens in the next cycle, off the grant's path, and a pop in that cycle takes the new ID
  // from the link register. A list emptied by a pop in the push cycle takes the pushed ID as
  // its head instead; its popped ID stays held (its last beat is still to be taken), so the
  // late write never reaches an ID in use by another list.
  always_comb begin
    push_any = |push_i;
    link     = |(push_i & valid_q);
    link_id  = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      link_id = link_id | (tail_q[r] & {IdxW{push_i[r]}});
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_q <= 1'b0;
    end else begin
      link_q <= link;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link) begin
      link_id_q   <= link_id;
      link_next_q <= push_id_i;
    end
  end

  for (genvar i = 0; i < MaxOut; i++) begin : gen_id
    always_ff @(posedge clk_i) begin
      if (push_any && (push_id_i == IdxW'(i))) begin
        rec_q[i] <= {push_nbm1_i, push_seq_i, push_last_i};
      end
    end

    always_ff @(posedge clk_i) begin
      if (link_q && (link_id_q == IdxW'(i))) next_q[i] <= link_next_q;
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    logic            single;
    logic [IdxW-1:0] next_id;
    logic            valid_d;
    logic            head_en;
    logic [IdxW-1:0] head_d;
    logic [RecW-1:0] head_rec;

    // Next state: a push into an empty list (or one emptied by this cycle's pop) becomes the
    // head; a pop otherwise moves the head to the next ID.
    always_comb begin
      single  = (head_q[r] == tail_q[r]);
      valid_d = valid_q[r];
      head_en = 1'b0;
      next_id = (link_q && (link_id_q == head_q[r])) ? link_next_q : next_q[head_q[r]];
      head_d  = next_id;
      if (push_i[r] && (!valid_q[r] || (pop_i[r] && single))) begin
        valid_d = 1'b1;
        head_en = 1'b1;
        head_d  = push_id_i;
      end else if (pop_i[r]) begin
        valid_d = !single;
        head_en = !single;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_q[r] <= 1'b0;
      end else begin
        valid_q[r] <= valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_en) head_q[r] <= head_d;
    end

    always_ff @(posedge clk_i) begin
      if (push_i[r]) tail_q[r] <= push_id_i;
    end

    always_comb begin
      head_rec        = rec_q[head_q[r]];
      head_valid_o[r] = valid_q[r];
      head_id_o[r]    = head_q[r];
      head_nbm1_o[r]  = head_rec[RecW-1-:BurstLenW];
      head_seq_o[r]   = head_rec[SeqW:1];
      head_last_o[r]  = head_rec[0];
    end
  end

endmodule
