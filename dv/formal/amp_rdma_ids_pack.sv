// amp_rdma_ids_pack: the allocator's per-ID owners and per-requester counts as packed
// vectors, bound into amp_rdma_rob for the lemmas of amp_rdma_ids_fv (the proof tool reads
// unpacked arrays of another instance only through ports). Inputs only.
module amp_rdma_ids_pack #(
    parameter int unsigned NumReq  = 7,
    parameter int unsigned MaxOut  = 8,
    parameter int unsigned HeldW   = 4,
    parameter int unsigned ReqIdxW = 3
) (
    input logic [  HeldW-1:0] held_q [NumReq],
    input logic [ReqIdxW-1:0] owner_q[MaxOut]
);

  logic [NumReq-1:0][  HeldW-1:0] held;
  logic [MaxOut-1:0][ReqIdxW-1:0] owner;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) held[r] = held_q[r];
    for (int unsigned i = 0; i < MaxOut; i++) owner[i] = owner_q[i];
  end

endmodule
