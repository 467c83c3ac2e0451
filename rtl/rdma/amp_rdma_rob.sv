// amp_rdma_rob: reorder buffer, per-ID state and ID free list of the read DMA.
// Function: registers the R channel (rready is always high), writes each beat into the RAM at
//   {rid, beats received so far for rid} and keeps per ID: busy, beats received, RLAST seen,
//   order logic done, owner, and the burst's first error (RRESP and beat index). Offers the
//   lowest free ID; releases one finished ID a cycle (RLAST seen and order logic done). Counts
//   the IDs each requester holds and applies the ID rule: a requester holds at most IdCap IDs;
//   one with a burst waiting (wait_i) and fewer than IdMin IDs is short; while a requester is
//   short only short requesters may take an ID, else any below IdCap may take any free ID (no
//   ID is held back for a requester with no burst waiting). The rule's flags are registered
//   from the counts' next values, so alloc_ok_o is an AND-OR of those registers and wait_i.
// Latency: R beat registered in cycle n, written in n+1 and counted from n+2.
// Handshakes: alloc_i only when the granted requester's alloc_ok_o is high; pop_i once per
//   burst; rd_en_i reads the RAM (data in the next cycle).
module amp_rdma_rob #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    parameter int unsigned NumReq = amp_cfg_pkg::num_rd_requesters(Config),
    localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned IdW = amp_cfg_pkg::AxiIdW,
    localparam int unsigned MaxOut = amp_cfg_pkg::max_rd_outstanding(Config),
    localparam int unsigned IdxW = $clog2(MaxOut),
    localparam int unsigned BurstBeats = amp_cfg_pkg::AxiMaxBurstBeats,
    localparam int unsigned BurstLenW = $clog2(BurstBeats),
    localparam int unsigned CntW = $clog2(BurstBeats + 1),
    localparam int unsigned RobAddrW = IdxW + BurstLenW,
    localparam int unsigned ReqIdxW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    // Clock and synchronous active-low reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // AXI R channel
    input  logic                 rvalid_i,
    input  logic [      IdW-1:0] rid_i,
    input  logic [    DataW-1:0] rdata_i,
    input  logic [          1:0] rresp_i,
    input  logic                 rlast_i,
    // ID allocation at the AR grant
    input  logic                 alloc_i,
    input  logic [  ReqIdxW-1:0] alloc_req_i,
    // Requesters with a burst waiting for an ID (the guarantee counts only these)
    input  logic [   NumReq-1:0] wait_i,
    output logic [     IdxW-1:0] alloc_id_o,
    output logic [   NumReq-1:0] alloc_ok_o,
    // Bursts finished by the order logic of each requester
    input  logic [   NumReq-1:0] pop_i,
    input  logic [     IdxW-1:0] pop_id_i   [NumReq],
    // Per-ID state for the order logic
    output logic [     CntW-1:0] rcv_cnt_o  [MaxOut],
    output logic [          1:0] err_resp_o [MaxOut],
    output logic [BurstLenW-1:0] err_beat_o [MaxOut],
    // RAM read port
    input  logic                 rd_en_i,
    input  logic [ RobAddrW-1:0] rd_addr_i,
    output logic [    DataW-1:0] rd_data_o,
    // Requesters that hold no ID
    output logic [   NumReq-1:0] held_zero_o
);

  localparam int unsigned HeldW = $clog2(MaxOut + 1);
  // IDs one requester may hold (its share of the reorder buffer: 8 beats an ID), and IDs each
  // is guaranteed: MaxOut / (2 NumReq), 1 to 4.
  localparam int unsigned IdCap = MaxOut / 2;
  localparam int unsigned IdMinRaw = MaxOut / (2 * NumReq);
  localparam int unsigned IdMin = (IdMinRaw < 1) ? 1 : ((IdMinRaw > 4) ? 4 : IdMinRaw);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_rdma_rob: unknown Config");
  end
  if (MaxOut > (1 << IdW) || (1 << IdxW) != MaxOut) begin : gen_check_ids
    $fatal(1, "amp_rdma_rob: max_rd_outstanding must be a power of two within the ID space");
  end
  if (NumReq * IdMin > MaxOut || IdMin > IdCap) begin : gen_check_req
    $fatal(1, "amp_rdma_rob: the guaranteed IDs of all requesters exceed the IDs");
  end

  // Lowest set bit of a vector, one-hot (bit i set when vec[i] and no lower bit is set).
  function automatic logic [MaxOut-1:0] lowest_one(input logic [MaxOut-1:0] vec);
    logic [MaxOut-1:0] below;
    below = vec << 1;
    for (int unsigned shift = 1; shift < MaxOut; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  function automatic logic [IdxW-1:0] onehot_idx(input logic [MaxOut-1:0] vec);
    logic [IdxW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < MaxOut; i++) begin
      if (vec[i]) idx = idx | IdxW'(i);
    end
    return idx;
  endfunction

  // R input register
  logic                 r_valid_q;
  logic [     IdxW-1:0] r_id_q;
  logic [    DataW-1:0] r_data_q;
  logic [          1:0] r_resp_q;
  logic                 r_last_q;
  logic [BurstLenW-1:0] r_beat;
  logic                 unused_rid_high;

  // Per-ID state
  logic [   MaxOut-1:0] busy_q;
  logic [   MaxOut-1:0] rcv_done_q;
  logic [   MaxOut-1:0] rd_done_q;
  logic [     CntW-1:0] rcv_cnt_q       [MaxOut];
  logic [          1:0] err_resp_q      [MaxOut];
  logic [BurstLenW-1:0] err_beat_q      [MaxOut];
  logic [  ReqIdxW-1:0] owner_q         [MaxOut];

  logic [   MaxOut-1:0] alloc_vec;
  logic [   MaxOut-1:0] free_pick;
  logic [   MaxOut-1:0] rel_cand;
  logic [   MaxOut-1:0] rel_vec;
  logic                 rel_any;
  logic [     IdxW-1:0] rel_id;
  logic [  ReqIdxW-1:0] rel_owner;
  logic [   MaxOut-1:0] pop_vec;
  logic [   MaxOut-1:0] r_vec;

  logic [    HeldW-1:0] free_cnt_q;
  logic [    HeldW-1:0] free_cnt_d;
  logic [    HeldW-1:0] held_q          [NumReq];
  logic                 free_any_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= rvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i) begin
      r_id_q   <= rid_i[IdxW-1:0];
      r_data_q <= rdata_i;
      r_resp_q <= rresp_i;
      r_last_q <= rlast_i;
    end
  end

  if (IdW > IdxW) begin : gen_rid_high
    assign unused_rid_high = |rid_i[IdW-1:IdxW];
  end else begin : gen_rid_full
    assign unused_rid_high = 1'b0;
  end

  always_comb begin
    r_beat = rcv_cnt_q[r_id_q][BurstLenW-1:0];
  end

  amp_ram_2p #(
      .Words(MaxOut * BurstBeats),
      .DataW(DataW)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o),
      .wr_en_i  (r_valid_q),
      .wr_addr_i({r_id_q, r_beat}),
      .wr_data_i(r_data_q)
  );

  // Allocation: lowest free ID; release: lowest ID with RLAST seen and the order logic done
  always_comb begin
    free_pick  = lowest_one(~busy_q);
    alloc_id_o = onehot_idx(free_pick);
    alloc_vec  = alloc_i ? free_pick : '0;
    rel_cand   = busy_q & rcv_done_q & rd_done_q;
    rel_vec    = lowest_one(rel_cand);
    rel_any    = |rel_cand;
    rel_id     = onehot_idx(rel_vec);
    rel_owner  = owner_q[rel_id];
  end

  // Per-ID event vectors: bursts finished by any requester, and the beat written now
  always_comb begin
    pop_vec = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (pop_i[r]) pop_vec[pop_id_i[r]] = 1'b1;
    end
    r_vec = '0;
    if (r_valid_q) r_vec[r_id_q] = 1'b1;
  end

  for (genvar i = 0; i < MaxOut; i++) begin : gen_id
    logic            err_set;
    logic [CntW-1:0] rcv_cnt_d;

    always_comb begin
      err_set   = r_vec[i] && (r_resp_q != amp_pkg::RespOkay) &&
                  (r_resp_q != amp_pkg::RespExokay) && (err_resp_q[i] == amp_pkg::RespOkay);
      rcv_cnt_d = alloc_vec[i] ? '0 : rcv_cnt_q[i] + CntW'(1);
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        busy_q[i] <= 1'b0;
      end else if (alloc_vec[i] || rel_vec[i]) begin
        busy_q[i] <= alloc_vec[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rcv_done_q[i] <= 1'b0;
      end else if (alloc_vec[i] || (r_vec[i] && r_last_q)) begin
        rcv_done_q[i] <= !alloc_vec[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_done_q[i] <= 1'b0;
      end else if (alloc_vec[i] || pop_vec[i]) begin
        rd_done_q[i] <= !alloc_vec[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rcv_cnt_q[i] <= '0;
      end else if (alloc_vec[i] || r_vec[i]) begin
        rcv_cnt_q[i] <= rcv_cnt_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        err_resp_q[i] <= amp_pkg::RespOkay;
      end else if (alloc_vec[i] || err_set) begin
        err_resp_q[i] <= alloc_vec[i] ? amp_pkg::RespOkay : r_resp_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (err_set) err_beat_q[i] <= rcv_cnt_q[i][BurstLenW-1:0];
    end

    always_ff @(posedge clk_i) begin
      if (alloc_vec[i]) owner_q[i] <= alloc_req_i;
    end

    assign rcv_cnt_o[i]  = rcv_cnt_q[i];
    assign err_resp_o[i] = err_resp_q[i];
    assign err_beat_o[i] = err_beat_q[i];
  end

  // ID rule flags: an ID free; per requester fewer than IdMin and fewer than IdCap IDs held.
  // Each is registered from the next value of its count, taken as a one-step change of the
  // present count selected by the grant and the release of the cycle, so the compares run in
  // parallel with the AR arbitration and only a select follows the grant.
  logic              free_any_d;
  logic [NumReq-1:0] below_min_q;
  logic [NumReq-1:0] below_cap_q;
  logic [NumReq-1:0] short_req;
  logic              any_short;

  always_comb begin
    free_any_d = free_any_q;
    if (alloc_i && !rel_any) begin
      free_any_d = (free_cnt_q > HeldW'(1));
    end else if (rel_any && !alloc_i) begin
      free_any_d = 1'b1;
    end
  end

  // Free IDs and IDs held per requester
  always_comb begin
    free_cnt_d = free_cnt_q;
    if (alloc_i && !rel_any) begin
      free_cnt_d = free_cnt_q - HeldW'(1);
    end else if (rel_any && !alloc_i) begin
      free_cnt_d = free_cnt_q + HeldW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_cnt_q <= HeldW'(MaxOut);
      free_any_q <= 1'b1;
    end else begin
      free_cnt_q <= free_cnt_d;
      free_any_q <= free_any_d;
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : gen_held
    logic             held_inc;
    logic             held_dec;
    logic [HeldW-1:0] held_d;
    logic             min_q;
    logic             cap_q;
    logic             min_d;
    logic             cap_d;

    always_comb begin
      held_inc = alloc_i && (alloc_req_i == ReqIdxW'(r));
      held_dec = rel_any && (rel_owner == ReqIdxW'(r));
      held_d   = held_q[r];
      if (held_inc && !held_dec) begin
        held_d = held_q[r] + HeldW'(1);
      end else if (held_dec && !held_inc) begin
        held_d = held_q[r] - HeldW'(1);
      end
    end

    always_comb begin
      min_d = min_q;
      cap_d = cap_q;
      if (held_inc && !held_dec) begin
        min_d = (held_q[r] + HeldW'(1) < HeldW'(IdMin));
        cap_d = (held_q[r] + HeldW'(1) < HeldW'(IdCap));
      end else if (held_dec && !held_inc) begin
        min_d = (held_q[r] <= HeldW'(IdMin));
        cap_d = (held_q[r] <= HeldW'(IdCap));
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q[r] <= '0;
        min_q     <= 1'b1;
        cap_q     <= 1'b1;
      end else begin
        held_q[r] <= held_d;
        min_q     <= min_d;
        cap_q     <= cap_d;
      end
    end

    assign below_min_q[r] = min_q;
    assign below_cap_q[r] = cap_q;
    assign held_zero_o[r] = (held_q[r] == '0);
  end

  // ID rule. A short requester (a burst waiting, fewer than IdMin IDs) may take any free ID;
  // while one is short, the others wait, so every ID taken from the cycle a requester becomes
  // short, free then or released later, goes to a short requester, and the round robin grants
  // each short requester within NumReq - 1 grants to others. While none is short, a requester
  // below IdCap takes any free ID: no ID is held back for requesters with no burst waiting.
  always_comb begin
    short_req = wait_i & below_min_q;
    any_short = |short_req;
    for (int unsigned r = 0; r < NumReq; r++) begin
      alloc_ok_o[r] = free_any_q && below_cap_q[r] && (below_min_q[r] || !any_short);
    end
  end

endmodule
