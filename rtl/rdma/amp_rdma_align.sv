// amp_rdma_align: replay ring, realigner and response register of one read-DMA requester.
// Function: every reorder-buffer read granted for the requester has a slot in a RingDepth-entry
//   ring of beat records (RAM address, range record, last beat of the burst), written at the
//   grant of a new beat. The beat lands two cycles later, rotated right by the range's byte
//   offset on the shared read path. A landing beat in the ring's head slot is taken when the
//   realigner can take it: its slot is freed and, at the last beat of a burst, the burst's ID
//   released. One it cannot take is dropped and the ring replays from its head: the slots are
//   offered again in order (the head only once the response register is empty) before any new
//   beat; beats landing in other slots than the head are dropped. The beats stay in the
//   reorder buffer until taken, so only the held beat and the response register hold data.
//   The realigner merges each rotated beat with the previous one, so byte 0 of the range
//   leaves at bit 0; a range without spill ends with one beat from the held beat alone (the
//   grant of its last input beat leaves one cycle without an offer). An error beat leaves as
//   one beat with rsp_err, rsp_last and no bytes.
// Latency: grant n, RAM read n+1, landing n+2, response register loaded at the end of n+2
//   (visible n+3). A slot is free again 3 cycles after its grant: RingDepth = 4 keeps one beat
//   a cycle.
// Handshakes: rd_grant_i only while rd_req_o; rsp_* AXI-style from registers. flush_i (a
//   registered abort state) clears the response register and the held state, drops landing
//   beats and frees the ring one slot a cycle, releasing the IDs of its bursts.
module amp_rdma_align #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned DataBytes = DataW / 8,
    localparam int unsigned OffW = $clog2(DataBytes),
    localparam int unsigned TailW = OffW + 1,
    localparam int unsigned BytesW = $clog2(DataBytes + 1),
    localparam int unsigned MaxOut = amp_cfg_pkg::max_rd_outstanding(Config),
    localparam int unsigned IdxW = $clog2(MaxOut),
    localparam int unsigned BurstLenW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats),
    localparam int unsigned RobAddrW = IdxW + BurstLenW,
    localparam int unsigned SlotW = 2
) (
    // Clock and synchronous active-low reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Abort in progress
    input  logic                flush_i,
    // New beat of the order logic: allowed, offered, granted, and its record
    output logic                new_ok_o,
    input  logic                new_req_i,
    output logic                new_grant_o,
    input  logic [RobAddrW-1:0] new_addr_i,
    input  logic                new_first_i,
    input  logic                new_last_i,
    input  logic [         1:0] new_err_i,
    input  logic [    OffW-1:0] new_off_i,
    input  logic [   TailW-1:0] new_tail_i,
    input  logic                new_spill_i,
    input  logic                new_eob_i,
    // Offer to the reorder-buffer read arbiter: a new beat or a replayed slot, with its record
    output logic                rd_req_o,
    input  logic                rd_grant_i,
    output logic [RobAddrW-1:0] rd_addr_o,
    output logic                rd_first_o,
    output logic                rd_last_o,
    output logic [         1:0] rd_err_o,
    output logic [    OffW-1:0] rd_off_o,
    output logic [   TailW-1:0] rd_tail_o,
    output logic                rd_spill_o,
    output logic                rd_eob_o,
    output logic [   SlotW-1:0] rd_slot_o,
    // Landing beat, two cycles after its grant: rotated data, slot and record
    input  logic                land_valid_i,
    input  logic [   SlotW-1:0] land_slot_i,
    input  logic [    IdxW-1:0] land_id_i,
    input  logic                land_first_i,
    input  logic                land_last_i,
    input  logic [         1:0] land_err_i,
    input  logic [    OffW-1:0] land_off_i,
    input  logic [   TailW-1:0] land_tail_i,
    input  logic                land_spill_i,
    input  logic                land_eob_i,
    input  logic [   DataW-1:0] land_data_i,
    // ID release: a burst's last beat taken, or its slot freed by the flush; rel_hold_o (from
    // registers) is high in every cycle a release may happen
    output logic                rel_o,
    output logic [    IdxW-1:0] rel_id_o,
    output logic                rel_hold_o,
    // Response to the requester
    output logic                rsp_valid_o,
    input  logic                rsp_ready_i,
    output logic [   DataW-1:0] rsp_data_o,
    output logic [  BytesW-1:0] rsp_bytes_o,
    output logic                rsp_last_o,
    output logic [         1:0] rsp_err_o,
    // No slot in use, nothing held or waiting in the response register
    output logic                empty_o
);

  localparam int unsigned RingDepth = 1 << SlotW;
  localparam int unsigned PtrW = SlotW + 1;

  typedef struct packed {
    logic [RobAddrW-1:0] addr;
    logic                first;
    logic                last;
    logic [1:0]          err;
    logic [OffW-1:0]     off;
    logic [TailW-1:0]    tail;
    logic                spill;
    logic                eob;
  } beat_rec_t;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_rdma_align: unknown Config");
  end
  if (RingDepth < 3) begin : gen_check_ring
    $fatal(1, "amp_rdma_align: the ring must cover the 3-cycle slot reuse");
  end

  // Replay ring
  beat_rec_t                 ring_q           [RingDepth];
  beat_rec_t                 new_rec;
  beat_rec_t                 replay_rec;
  beat_rec_t                 offer_rec;
  logic                      head_eob;
  logic      [     IdxW-1:0] head_id;
  logic                      offer_tail;
  logic      [     PtrW-1:0] head_q;
  logic      [     PtrW-1:0] tail_q;
  logic      [     PtrW-1:0] replay_q;
  logic      [     PtrW-1:0] replay_d;
  logic      [     PtrW-1:0] used;
  logic                      ring_empty;
  logic                      replaying;
  logic                      replay_req;
  logic                      gap_q;
  logic                      head_adv;
  logic                      reject;
  logic                      drain;

  // Realigner
  logic                      in_valid;
  logic      [    DataW-1:0] rot;
  logic      [DataBytes-1:0] low_bytes;
  logic      [    DataW-1:0] low_bits;
  logic      [    DataW-1:0] merged;
  logic      [    DataW-1:0] held_q;
  logic                      held_en;
  logic                      tailbeat_q;
  logic                      tailbeat_d;
  logic      [    TailW-1:0] tailbeat_bytes_q;
  logic                      o_free;
  logic                      pop;
  logic                      o_load;
  logic                      o_valid_q;
  logic                      o_valid_d;
  logic      [    DataW-1:0] o_data_d;
  logic      [    DataW-1:0] o_data_q;
  logic      [   BytesW-1:0] o_bytes_d;
  logic      [   BytesW-1:0] o_bytes_q;
  logic                      o_last_d;
  logic                      o_last_q;
  logic      [          1:0] o_err_d;
  logic      [          1:0] o_err_q;

  always_comb begin
    new_rec.addr  = new_addr_i;
    new_rec.first = new_first_i;
    new_rec.last  = new_last_i;
    new_rec.err   = new_err_i;
    new_rec.off   = new_off_i;
    new_rec.tail  = new_tail_i;
    new_rec.spill = new_spill_i;
    new_rec.eob   = new_eob_i;
  end

  // Offers. A new beat only with a free slot, no slot to replay and no tail-beat gap. A replay
  // starts at the head only once the response register is empty and no tail beat is due, so
  // the head's landing is taken; the slots after it follow one a cycle.
  always_comb begin
    used = tail_q - head_q;
    ring_empty = (used == '0);
    replaying = (replay_q != tail_q);
    replay_rec = ring_q[replay_q[SlotW-1:0]];
    head_eob = ring_q[head_q[SlotW-1:0]].eob;
    head_id = ring_q[head_q[SlotW-1:0]].addr[RobAddrW-1-:IdxW];
    new_ok_o = (used != PtrW'(RingDepth)) && !replaying && !gap_q && !flush_i;
    replay_req = replaying && !gap_q && !flush_i &&
                 ((replay_q != head_q) || (!o_valid_q && !tailbeat_q));
    rd_req_o = replay_req || new_req_i;
    new_grant_o = rd_grant_i && !replaying;
    offer_rec = replaying ? replay_rec : new_rec;
    rd_addr_o = offer_rec.addr;
    rd_first_o = offer_rec.first;
    rd_last_o = offer_rec.last;
    rd_err_o = offer_rec.err;
    rd_off_o = offer_rec.off;
    rd_tail_o = offer_rec.tail;
    rd_spill_o = offer_rec.spill;
    rd_eob_o = offer_rec.eob;
    rd_slot_o = replay_q[SlotW-1:0];
    // The granted beat is followed by the tail beat from the held beat alone (the last beat of
    // an unaligned range without spill, after its first beat): no offer in the next cycle
    offer_tail  = offer_rec.last && !offer_rec.first && (offer_rec.off != '0) &&
                  !offer_rec.spill && (offer_rec.err == amp_pkg::RespOkay);
  end

  // Ring pointers. The replay pointer equals the tail except while slots wait to be offered
  // again; a dropped head landing moves it back to the head (it wins over a grant in the same
  // cycle: that grant's beat lands in a slot after the head and is dropped, then replayed).
  always_comb begin
    in_valid = land_valid_i && !flush_i && !ring_empty && (land_slot_i == head_q[SlotW-1:0]);
    reject   = in_valid && !pop;
    drain    = flush_i && !ring_empty;
    head_adv = pop || drain;
    replay_d = replay_q;
    if (flush_i) begin
      replay_d = tail_q;
    end else if (reject) begin
      replay_d = head_q;
    end else if (rd_grant_i) begin
      replay_d = replay_q + PtrW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      replay_q <= '0;
      gap_q    <= 1'b0;
    end else begin
      if (head_adv) head_q <= head_q + PtrW'(1);
      if (new_grant_o) tail_q <= tail_q + PtrW'(1);
      replay_q <= replay_d;
      gap_q    <= rd_grant_i && offer_tail;
    end
  end

  for (genvar i = 0; i < RingDepth; i++) begin : gen_slot
    always_ff @(posedge clk_i) begin
      if (new_grant_o && (tail_q[SlotW-1:0] == SlotW'(i))) ring_q[i] <= new_rec;
    end
  end

  // ID release: the last beat of a burst taken, or the head slot freed by the flush. A drop of
  // the order logic waits while rel_hold_o is high (it is computed from registers only).
  always_comb begin
    rel_o = (pop && land_eob_i) || (drain && head_eob);
    rel_id_o = drain ? head_id : land_id_i;
    rel_hold_o = (land_valid_i && land_eob_i && (land_slot_i == head_q[SlotW-1:0])) ||
                 (drain && head_eob);
  end

  // Merge: bytes 0 .. DB-off-1 from the held rotated beat, the rest from this one (rotated on
  // the shared read path, amp_rdma).
  always_comb begin
    rot       = land_data_i;
    low_bytes = {DataBytes{1'b1}} >> land_off_i;
    for (int unsigned b = 0; b < DataBytes; b++) begin
      low_bits[8*b+:8] = {8{low_bytes[b]}};
    end
    merged = (held_q & low_bits) | (rot & ~low_bits);
  end

  // Response register and the realigner's sequencing
  always_comb begin
    o_free     = !o_valid_q || rsp_ready_i;
    o_load     = 1'b0;
    pop        = 1'b0;
    held_en    = 1'b0;
    tailbeat_d = tailbeat_q;
    o_data_d   = rot;
    o_bytes_d  = BytesW'(DataBytes);
    o_last_d   = 1'b0;
    o_err_d    = amp_pkg::RespOkay;
    if (flush_i) begin
      tailbeat_d = 1'b0;
    end else if (tailbeat_q) begin
      // Last beat of a range without spill: from the held beat alone; no input taken
      if (o_free) begin
        o_load     = 1'b1;
        o_data_d   = held_q;
        o_bytes_d  = BytesW'(tailbeat_bytes_q);
        o_last_d   = 1'b1;
        tailbeat_d = 1'b0;
      end
    end else if (in_valid) begin
      if (land_err_i != amp_pkg::RespOkay) begin
        // Error beat: ends the range, no bytes
        if (o_free) begin
          o_load    = 1'b1;
          pop       = 1'b1;
          o_bytes_d = '0;
          o_last_d  = 1'b1;
          o_err_d   = land_err_i;
        end
      end else if (land_off_i == '0) begin
        // Aligned range: beats pass through
        if (o_free) begin
          o_load    = 1'b1;
          pop       = 1'b1;
          o_bytes_d = land_last_i ? BytesW'(land_tail_i) : BytesW'(DataBytes);
          o_last_d  = land_last_i;
        end
      end else if (land_first_i && !land_last_i) begin
        // First beat of an unaligned range: held only
        pop     = 1'b1;
        held_en = 1'b1;
      end else if (land_first_i) begin
        // Single-beat range
        if (o_free) begin
          o_load    = 1'b1;
          pop       = 1'b1;
          o_bytes_d = BytesW'(land_tail_i);
          o_last_d  = 1'b1;
        end
      end else if (o_free) begin
        // Later beat: one merged output; the last beat may leave a tail beat to follow
        o_load     = 1'b1;
        pop        = 1'b1;
        held_en    = 1'b1;
        o_data_d   = merged;
        o_last_d   = land_last_i && land_spill_i;
        o_bytes_d  = o_last_d ? BytesW'(land_tail_i) : BytesW'(DataBytes);
        tailbeat_d = land_last_i && !land_spill_i;
      end
    end
  end

  always_comb begin
    o_valid_d = o_valid_q;
    if (flush_i) begin
      o_valid_d = 1'b0;
    end else if (o_load) begin
      o_valid_d = 1'b1;
    end else if (rsp_ready_i) begin
      o_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tailbeat_q <= 1'b0;
      o_valid_q  <= 1'b0;
    end else begin
      tailbeat_q <= tailbeat_d;
      o_valid_q  <= o_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_en) held_q <= rot;
  end

  always_ff @(posedge clk_i) begin
    if (held_en) tailbeat_bytes_q <= land_tail_i;
  end

  always_ff @(posedge clk_i) begin
    if (o_load) begin
      o_data_q  <= o_data_d;
      o_bytes_q <= o_bytes_d;
      o_last_q  <= o_last_d;
      o_err_q   <= o_err_d;
    end
  end

  // The abort state is registered, so in the cycle after the pulse the response register may
  // still hold a beat of the aborted range: it is not offered.
  assign rsp_valid_o = o_valid_q && !flush_i;
  assign rsp_data_o  = o_data_q;
  assign rsp_bytes_o = o_bytes_q;
  assign rsp_last_o  = o_last_q;
  assign rsp_err_o   = o_err_q;
  assign empty_o     = ring_empty && !o_valid_q && !tailbeat_q;

endmodule
