// amp_rdma_order: request-order read-out of one requester's bursts from the reorder buffer.
// Function: follows the requester's issued bursts in issue order (its list in amp_rdma_list;
//   its share of the reorder buffer is the IDs it holds, capped in amp_rdma_rob). Offers the
//   head burst's next
//   beat for a reorder-buffer read once the beat has arrived and the realigner can take a new
//   beat (land_ok_i), with the beat's record (first and last beat of the range, error,
//   offset, tail, spill, last beat of the burst). The first error beat of a burst ends its
//   range: the remaining bursts of that range (same sequence number) are dropped unread and
//   the splitter is told to stop the range. flush_i drops every burst, one a cycle.
// Latency: a beat counted as received in cycle n may be offered in cycle n (the count is a
//   register written in cycle n-1).
// Handshakes: rd_req_o is an offer; rd_grant_i takes it (only while rd_req_o is high). The
//   burst leaves the list (head_pop_o) at the grant of its last beat; its ID is released by
//   the realigner
//   once that beat is taken. pop_o marks a dropped burst as finished for the ID release (its
//   ID on pop_id_o); a drop waits while drop_hold_i (the realigner releases an ID this cycle).
module amp_rdma_order #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataBytes = amp_cfg_pkg::axi_data_w(Config) / 8,
    localparam int unsigned OffW = $clog2(DataBytes),
    localparam int unsigned TailW = OffW + 1,
    localparam int unsigned MaxOut = amp_cfg_pkg::max_rd_outstanding(Config),
    localparam int unsigned IdxW = $clog2(MaxOut),
    localparam int unsigned BurstBeats = amp_cfg_pkg::AxiMaxBurstBeats,
    localparam int unsigned BurstLenW = $clog2(BurstBeats),
    localparam int unsigned CntW = $clog2(BurstBeats + 1),
    localparam int unsigned RobAddrW = IdxW + BurstLenW,
    localparam int unsigned SeqW = 4
) (
    // Clock and synchronous active-low reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Abort in progress: drop every burst
    input  logic                 flush_i,
    // Oldest burst of the requester (amp_rdma_list), and its removal
    input  logic                 head_valid_i,
    input  logic [     IdxW-1:0] head_id_i,
    input  logic [BurstLenW-1:0] head_nbm1_i,
    input  logic [     SeqW-1:0] head_seq_i,
    input  logic                 head_last_i,
    output logic                 head_pop_o,
    // Range records from the splitter
    input  logic                 rng_valid_i,
    output logic                 rng_ready_o,
    input  logic [     OffW-1:0] rng_off_i,
    input  logic [    TailW-1:0] rng_tail_i,
    input  logic                 rng_spill_i,
    // Per-ID state of the reorder buffer
    input  logic [     CntW-1:0] rcv_cnt_i   [MaxOut],
    input  logic [          1:0] err_resp_i  [MaxOut],
    input  logic [BurstLenW-1:0] err_beat_i  [MaxOut],
    // Landing credit of the requester's realigner
    input  logic                 land_ok_i,
    // Reorder-buffer read offer and the beat's record
    output logic                 rd_req_o,
    input  logic                 rd_grant_i,
    output logic [ RobAddrW-1:0] rd_addr_o,
    output logic                 beat_first_o,
    output logic                 beat_last_o,
    output logic [          1:0] beat_err_o,
    output logic [     OffW-1:0] beat_off_o,
    output logic [    TailW-1:0] beat_tail_o,
    output logic                 beat_spill_o,
    output logic                 beat_eob_o,
    // Burst dropped unread, and the hold of drops while the realigner releases an ID
    input  logic                 drop_hold_i,
    output logic                 pop_o,
    output logic [     IdxW-1:0] pop_id_o,
    // Read error: stop the splitter's range
    output logic                 cancel_o,
    output logic [     SeqW-1:0] cancel_seq_o,
    // No burst queued
    output logic                 empty_o
);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_rdma_order: unknown Config");
  end

  logic                 bf_rd_valid;
  logic                 bf_rd_ready;
  logic [     IdxW-1:0] head_id;
  logic [BurstLenW-1:0] head_nbm1;
  logic [     SeqW-1:0] head_seq;
  logic                 head_last;

  logic [BurstLenW-1:0] beat_q;
  logic [BurstLenW-1:0] beat_d;
  logic                 beat_en;
  logic                 rstart_q;
  logic                 rstart_d;
  logic                 skip_q;
  logic                 skip_d;
  logic [     SeqW-1:0] skip_seq_q;
  logic                 skip_seq_en;

  logic [     CntW-1:0] head_rcv;
  logic                 head_err;
  logic                 present;
  logic                 drop_want;
  logic                 drop_head;
  logic                 beat_is_last;
  logic                 end_burst;
  logic                 range_end;


  always_comb begin
    bf_rd_valid = head_valid_i;
    head_id     = head_id_i;
    head_nbm1   = head_nbm1_i;
    head_seq    = head_seq_i;
    head_last   = head_last_i;
  end

  // Head beat state: received yet, and whether it is the burst's first error beat
  always_comb begin
    head_rcv = rcv_cnt_i[head_id];
    present = (head_rcv > CntW'(beat_q));
    head_err = (err_resp_i[head_id] != amp_pkg::RespOkay) &&
               (err_resp_i[head_id] != amp_pkg::RespExokay) &&
               (err_beat_i[head_id] == beat_q);
  end

  // Bursts dropped unread: every burst during an abort, and the rest of an errored range.
  // A drop shares the requester's ID release port with the realigner, which goes first.
  always_comb begin
    drop_want = bf_rd_valid && (flush_i || (skip_q && (head_seq == skip_seq_q)));
    drop_head = drop_want && !drop_hold_i;
    rd_req_o  = bf_rd_valid && !drop_want && present && land_ok_i && rng_valid_i;
  end

  // Progress of a granted beat
  always_comb begin
    beat_is_last = (beat_q == head_nbm1);
    end_burst    = rd_grant_i && (beat_is_last || head_err);
    range_end    = rd_grant_i && ((beat_is_last && head_last) || head_err);
    bf_rd_ready  = end_burst || drop_head;
    rng_ready_o  = range_end;
    head_pop_o   = bf_rd_ready && bf_rd_valid;
    pop_o        = drop_head;
    pop_id_o     = head_id;
  end

  always_comb begin
    beat_en = rd_grant_i || drop_head;
    beat_d  = (end_burst || drop_head) ? '0 : beat_q + BurstLenW'(1);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat_en) begin
      beat_q <= beat_d;
    end
  end

  // Range start: the next granted beat is the first of its range
  always_comb begin
    rstart_d = rstart_q;
    if (flush_i || range_end) begin
      rstart_d = 1'b1;
    end else if (rd_grant_i) begin
      rstart_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rstart_q <= 1'b1;
    end else begin
      rstart_q <= rstart_d;
    end
  end

  // Skip state: set by an error beat, cleared by a head burst of another range
  always_comb begin
    skip_seq_en  = rd_grant_i && head_err;
    cancel_o     = skip_seq_en;
    cancel_seq_o = head_seq;
    skip_d       = skip_q;
    if (flush_i) begin
      skip_d = 1'b0;
    end else if (skip_seq_en) begin
      skip_d = 1'b1;
    end else if (skip_q && bf_rd_valid && (head_seq != skip_seq_q)) begin
      skip_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else begin
      skip_q <= skip_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skip_seq_en) skip_seq_q <= head_seq;
  end

  // Beat record for the realigner
  always_comb begin
    rd_addr_o    = {head_id, beat_q};
    beat_first_o = rstart_q;
    beat_last_o  = (beat_is_last && head_last) || head_err;
    beat_err_o   = head_err ? err_resp_i[head_id] : amp_pkg::RespOkay;
    beat_off_o   = rng_off_i;
    beat_tail_o  = rng_tail_i;
    beat_spill_o = rng_spill_i;
    beat_eob_o   = beat_is_last || head_err;
  end

  assign empty_o = !bf_rd_valid;

endmodule
