// amp_rdma_ids_fv: formal harness for the read DMA's ID allocation (SymbiYosys).
// Binds amp_rdma_rob (the ID free list, the per-requester counts and the ID rule) on its ports,
// with the AR arbiter of amp_rdma (amp_arb_rr over the requesters) wired as amp_rdma wires it:
// a requester is arbitrated when its splitter offers a burst (bst_valid_i), its alloc_ok_o is
// high and the AR slice is ready (its issue-order list has room for every ID); the grant is
// alloc_i with the requester's index; wait_i is the splitters' offer, bst_valid_i. The R
// channel, the burst pops and the offers are free. The properties are those of amp_rdma_id_chk
// and amp_arb_rr_chk. The lemmas below tie the allocator's registers to the checker's
// reference and state the ID rule's invariants, so that the proof closes by induction; they
// are proved with the properties. The run starts in reset.
module amp_rdma_ids_fv #(
    parameter  int unsigned Config  = amp_cfg_pkg::ConfigBringup,
    localparam int unsigned NumReq  = amp_cfg_pkg::num_rd_requesters(Config),
    localparam int unsigned DataW   = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned IdW     = amp_cfg_pkg::AxiIdW,
    localparam int unsigned MaxOut  = amp_cfg_pkg::max_rd_outstanding(Config),
    localparam int unsigned IdxW    = $clog2(MaxOut),
    localparam int unsigned ReqIdxW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] bst_valid_i,
    input logic              ar_ready_i,
    input logic              rvalid_i,
    input logic [   IdW-1:0] rid_i,
    input logic [ DataW-1:0] rdata_i,
    input logic [       1:0] rresp_i,
    input logic              rlast_i,
    input logic [NumReq-1:0] pop_i,
    input logic [  IdxW-1:0] pop_id_i   [NumReq]
);

  localparam int unsigned BurstBeats = amp_cfg_pkg::AxiMaxBurstBeats;
  localparam int unsigned BurstLenW = $clog2(BurstBeats);
  localparam int unsigned CntW = $clog2(BurstBeats + 1);
  localparam int unsigned RobAddrW = IdxW + BurstLenW;

  logic [   NumReq-1:0] want;
  logic [   NumReq-1:0] ar_req;
  logic [   NumReq-1:0] ar_gnt;
  logic [  ReqIdxW-1:0] ar_gnt_idx;
  logic                 ar_gnt_valid;
  logic [   NumReq-1:0] alloc_ok;
  logic [     IdxW-1:0] alloc_id;
  logic [     CntW-1:0] rcv_cnt      [MaxOut];
  logic [          1:0] err_resp     [MaxOut];
  logic [BurstLenW-1:0] err_beat     [MaxOut];
  logic [    DataW-1:0] rd_data;
  logic [   NumReq-1:0] held_zero;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      want[r]   = bst_valid_i[r];
      ar_req[r] = want[r] && alloc_ok[r] && ar_ready_i;
    end
  end

  amp_arb_rr #(
      .N(NumReq)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .grant_o      (ar_gnt),
      .grant_idx_o  (ar_gnt_idx),
      .grant_valid_o(ar_gnt_valid),
      .accept_i     (ar_gnt_valid)
  );

  amp_rdma_rob #(
      .Config(Config),
      .NumReq(NumReq)
  ) u_rob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rvalid_i   (rvalid_i),
      .rid_i      (rid_i),
      .rdata_i    (rdata_i),
      .rresp_i    (rresp_i),
      .rlast_i    (rlast_i),
      .alloc_i    (ar_gnt_valid),
      .alloc_req_i(ar_gnt_idx),
      .wait_i     (bst_valid_i),
      .alloc_id_o (alloc_id),
      .alloc_ok_o (alloc_ok),
      .pop_i      (pop_i),
      .pop_id_i   (pop_id_i),
      .rcv_cnt_o  (rcv_cnt),
      .err_resp_o (err_resp),
      .err_beat_o (err_beat),
      .rd_en_i    (1'b0),
      .rd_addr_i  (RobAddrW'(0)),
      .rd_data_o  (rd_data),
      .held_zero_o(held_zero)
  );

  amp_rdma_id_chk #(
      .NumReq(NumReq),
      .MaxOut(MaxOut),
      .IdW   (IdW)
  ) u_id_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .want_i     (want),
      .ar_ready_i (ar_ready_i),
      .alloc_ok_i (alloc_ok),
      .alloc_i    (ar_gnt_valid),
      .alloc_req_i(ar_gnt_idx),
      .alloc_id_i (alloc_id),
      .rvalid_i   (rvalid_i),
      .rid_i      (rid_i),
      .rlast_i    (rlast_i),
      .pop_i      (pop_i),
      .pop_id_i   (pop_id_i)
  );

  amp_arb_rr_chk #(
      .N(NumReq)
  ) u_arb_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .grant_o      (ar_gnt),
      .grant_idx_o  (ar_gnt_idx),
      .grant_valid_o(ar_gnt_valid),
      .accept_i     (ar_gnt_valid),
      .mask_q       (u_ar_arb.mask_q)
  );

`ifdef FORMAL
  localparam int unsigned HeldW = $clog2(MaxOut + 1);
  // The ID rule's sizes, as the unit page states them: the cap and the guaranteed minimum
  localparam int unsigned IdCap = MaxOut / 2;
  localparam int unsigned IdMinRaw = MaxOut / (2 * NumReq);
  localparam int unsigned IdMin = (IdMinRaw < 1) ? 1 : ((IdMinRaw > 4) ? 4 : IdMinRaw);
  // Proof-only counts per group of 8 IDs (8-bit population counts are cheap for the solver,
  // the 64-bit ones of the server configuration are not)
  localparam int unsigned GrpIds = 8;
  localparam int unsigned Groups = MaxOut / GrpIds;
  localparam int unsigned GrpW = $clog2(GrpIds + 1);

  logic init_q = 1'b1;
  logic lemma_off;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  assign lemma_off = !rst_ni || init_q;

  // Ghost counts, moved by the checker's grants and releases: busy IDs per group, and busy
  // IDs per group and owner
  logic [Groups-1:0][  GrpW-1:0]           grp_busy_q;
  logic [NumReq-1:0][Groups-1:0][GrpW-1:0] grp_own_q;
  logic [Groups-1:0]                       grp_alloc;
  logic [Groups-1:0]                       grp_rel;
  logic [Groups-1:0][  GrpW-1:0]           grp_busy_pop;
  logic [NumReq-1:0][Groups-1:0][GrpW-1:0] grp_own_pop;
  logic [NumReq-1:0][ HeldW-1:0]           own_sum;
  logic [ HeldW-1:0]                       busy_sum;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      grp_alloc[g] = (u_id_chk.alloc_hit[g*GrpIds+:GrpIds] != '0);
      grp_rel[g] = (u_id_chk.rel_vec[g*GrpIds+:GrpIds] != '0);
      grp_busy_pop[g] = '0;
      for (int unsigned r = 0; r < NumReq; r++) grp_own_pop[r][g] = '0;
      for (int unsigned k = 0; k < GrpIds; k++) begin
        if (u_id_chk.busy_q[g*GrpIds+k]) begin
          grp_busy_pop[g] = grp_busy_pop[g] + 1'b1;
          for (int unsigned r = 0; r < NumReq; r++) begin
            if (u_id_chk.owner_q[g*GrpIds+k] == ReqIdxW'(r)) begin
              grp_own_pop[r][g] = grp_own_pop[r][g] + 1'b1;
            end
          end
        end
      end
    end
    busy_sum = '0;
    for (int unsigned g = 0; g < Groups; g++) busy_sum = busy_sum + HeldW'(grp_busy_q[g]);
    for (int unsigned r = 0; r < NumReq; r++) begin
      own_sum[r] = '0;
      for (int unsigned g = 0; g < Groups; g++) own_sum[r] = own_sum[r] + HeldW'(grp_own_q[r][g]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grp_busy_q <= '0;
      grp_own_q  <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        grp_busy_q[g] <= grp_busy_q[g] + GrpW'(grp_alloc[g]) - GrpW'(grp_rel[g]);
        for (int unsigned r = 0; r < NumReq; r++) begin
          grp_own_q[r][g] <= grp_own_q[r][g] +
              GrpW'(grp_alloc[g] && ar_gnt_idx == ReqIdxW'(r)) -
              GrpW'(grp_rel[g] && u_id_chk.rel_owner == ReqIdxW'(r));
        end
      end
    end
  end

  // The checkers are armed from the step after the first (reset) step on; the allocator's
  // busy, RLAST-seen and finished flags and the owner of each busy ID equal the reference; its
  // counts equal the reference counts, and these the ghost counts, and these the population
  // counts of the reference flags; the R input register equals the reference's; the arbiter's
  // mask matches the checker's pointer. Immediate assertions on the present step, so that the
  // induction needs no lag.
  always_comb begin
    Armed_L : assert (init_q || (u_id_chk.chk_armed_q && u_arb_chk.chk_armed_q));
    if (!lemma_off) begin
      BusyRef_L : assert (u_rob.busy_q == u_id_chk.busy_q);
      RcvRef_L : assert (u_rob.rcv_done_q == u_id_chk.rlast_seen_q);
      PopRef_L : assert (u_rob.rd_done_q == u_id_chk.popped_q);
      FreeSum_L : assert (u_rob.free_cnt_q == HeldW'(MaxOut) - busy_sum);
      RValidRef_L : assert (u_rob.r_valid_q == u_id_chk.r_valid_q);
      RIdRef_L :
      assert (!u_rob.r_valid_q ||
              (u_rob.r_id_q == u_id_chk.r_id_q && u_rob.r_last_q == u_id_chk.r_last_q));
      MaskRef_L : assert (u_arb_chk.mask_ok);
    end
  end

  // The ID rule from the unit page, on the allocator's counts: the requesters below IdMin, the
  // short ones (a burst waiting), a grant at or above IdMin, the IDs held in all.
  logic        [ HeldW-1:0] held_rob       [NumReq];
  int unsigned              held_all;
  logic        [NumReq-1:0] below_min;
  logic        [NumReq-1:0] flag_ok;
  logic        [NumReq-1:0] idle_none;
  logic        [NumReq-1:0] above_waits;
  logic                     take_above_min;

  always_comb begin
    held_all = 0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      held_rob[r] = u_rob.u_pack.held[r];
      held_all = held_all + 32'(held_rob[r]);
      below_min[r] = (32'(held_rob[r]) < IdMin);
      flag_ok[r] = (u_rob.below_min_q[r] == below_min[r]) &&
          (u_rob.below_cap_q[r] == (32'(held_rob[r]) < IdCap));
      idle_none[r] = !bst_valid_i[r] && (held_rob[r] == '0);
      above_waits[r] = bst_valid_i[r] && !below_min[r] && (32'(held_rob[r]) < IdCap);
    end
    take_above_min = ar_gnt_valid && (32'(held_rob[ar_gnt_idx]) >= IdMin);
  end

  // Invariants of the ID rule (the forms of amp_rdma_rob_chk): the registered flags equal the
  // comparisons of the counts; no take at or above IdMin while a requester is short; every
  // grant has alloc_ok_o; the held and free IDs add up to MaxOut.
  always_comb begin
    if (!lemma_off) begin
      Flags_L : assert (flag_ok == '1 && u_rob.free_any_q == (u_rob.free_cnt_q != '0));
      ShortFirst_L : assert (!take_above_min || (bst_valid_i & below_min) == '0);
      AllocOk_L : assert (!ar_gnt_valid || alloc_ok[ar_gnt_idx]);
      IdsAddUp_L : assert (held_all + 32'(u_rob.free_cnt_q) == MaxOut);
    end
  end

  // Per requester: a short one (a burst waiting below IdMin) has alloc_ok_o whenever an ID is
  // free (the form of MinGuaranteed_A of amp_rdma_rob_chk)
  for (genvar r = 0; r < NumReq; r++) begin : gen_min_lemma
    always_comb begin
      if (!lemma_off) begin
        MinOk_L :
        assert (!bst_valid_i[r] || 32'(held_rob[r]) >= IdMin || u_rob.free_cnt_q == '0 ||
                alloc_ok[r]);
      end
    end
  end

  // Covers of the rule's cases, so that the lemmas above are not vacuous: every ID in use
  // while a requester with no burst waiting holds none (no ID held back for it); a short
  // requester with no ID free (it waits for a release); a grant to a short requester while a
  // requester at or above IdMin and below IdCap waits with IDs free (the priority at work).
  always_comb begin
    if (!lemma_off) begin
      NoneHeldBack_C : cover (u_rob.free_cnt_q == '0 && idle_none != '0);
      MinNoFree_C : cover ((want & below_min) != '0 && u_rob.free_cnt_q == '0);
      ShortGrant_C :
      cover (ar_gnt_valid && below_min[ar_gnt_idx] && above_waits != '0 &&
             u_rob.free_cnt_q > HeldW'(1));
    end
  end

  for (genvar i = 0; i < MaxOut; i++) begin : gen_owner_lemma
    always_comb begin
      if (!lemma_off) begin
        OwnerRef_L : assert (!u_rob.busy_q[i] || u_rob.u_pack.owner[i] == u_id_chk.owner_q[i]);
      end
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : gen_grp_lemma
    always_comb begin
      if (!lemma_off) begin
        GrpBusy_L : assert (grp_busy_q[g] == grp_busy_pop[g]);
      end
    end

    for (genvar r = 0; r < NumReq; r++) begin : gen_own
      always_comb begin
        if (!lemma_off) begin
          GrpOwn_L : assert (grp_own_q[r][g] == grp_own_pop[r][g]);
        end
      end
    end
  end

  // Per requester: its count equals the reference count and the ghost counts' sum, and its
  // wait for an ID below IdMin plus the arbiter pointer's distance to it stays within
  // NumReq - 1 (as WaitDist_A of amp_arb_rr_chk: while it waits, it is arbitrated at every
  // grant)
  for (genvar r = 0; r < NumReq; r++) begin : gen_req_lemma
    logic [ReqIdxW:0] ptr_dist;

    always_comb begin
      ptr_dist = (32'(u_arb_chk.ref_ptr_q) <= r) ? (ReqIdxW + 1)'(r - 32'(u_arb_chk.ref_ptr_q)) :
          (ReqIdxW + 1)'(r + NumReq - 32'(u_arb_chk.ref_ptr_q));
      if (!lemma_off) begin
        HeldRef_L : assert (u_rob.u_pack.held[r] == HeldW'(u_id_chk.held_q[r]));
        HeldSum_L : assert (HeldW'(u_id_chk.held_q[r]) == own_sum[r]);
        MinWaitDist_L : assert (32'(u_id_chk.wait_cnt_q[r]) + 32'(ptr_dist) <= NumReq - 1);
      end
    end
  end
`endif

endmodule

// The allocator's owners and counts as packed vectors, for the lemmas above
bind amp_rdma_rob amp_rdma_ids_pack #(
    .NumReq (NumReq),
    .MaxOut (MaxOut),
    .HeldW  (HeldW),
    .ReqIdxW(ReqIdxW)
) u_pack (
    .held_q (held_q),
    .owner_q(owner_q)
);
