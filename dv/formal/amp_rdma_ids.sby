# Proof of the read DMA's ID allocation: amp_rdma_rob with the AR arbiter of amp_rdma, with the
# properties of amp_rdma_id_chk (every grant takes a free ID, no requester above IdCap, no grant
# at or above IdMin while a requester with a request waiting is below it, such a requester
# granted within NumReq - 1 other grants) and of
# amp_arb_rr_chk, and the ID rule's lemmas of the harness, in the bring-up configuration (cfg1:
# 7 requesters, 8 IDs). prove_*: k-induction, unbounded; cover_*: every cover of the checkers
# and the harness reached, so the proof is not vacuous. A time-out fails, and so does an
# undriven or multiply driven net (check -assert: an allocator input left unconnected). The
# harness also elaborates the server configuration (Config=0: 12 requesters, 64 IDs), but its
# induction is not decided within the time-out, so it is not a task here
# (doc/units/read_dma.rst). Sources are named through AMP_ROOT:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_rdma_ids <repo>/dv/formal/amp_rdma_ids.sby

[tasks]
prove_cfg1 cfg1 prove
cover_cfg1 cfg1 cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 300

[engines]
smtbmc bitwuzla

[script]
cfg1: read_slang -D FORMAL -G Config=1 --top amp_rdma_ids_fv -f files.f
prep -top amp_rdma_ids_fv
check -assert

[files]
${AMP_ROOT}/rtl/pkg/amp_cfg_pkg.sv
${AMP_ROOT}/rtl/pkg/amp_pkg.sv
${AMP_ROOT}/rtl/common/amp_ram_2p.sv
${AMP_ROOT}/rtl/common/amp_arb_rr.sv
${AMP_ROOT}/rtl/rdma/amp_rdma_rob.sv
${AMP_ROOT}/dv/assertions/amp_arb_rr_chk.sv
${AMP_ROOT}/dv/assertions/amp_rdma_id_chk.sv
${AMP_ROOT}/dv/formal/amp_rdma_ids_pack.sv
${AMP_ROOT}/dv/formal/amp_rdma_ids_fv.sv

[file files.f]
amp_cfg_pkg.sv
amp_pkg.sv
amp_ram_2p.sv
amp_arb_rr.sv
amp_rdma_rob.sv
amp_arb_rr_chk.sv
amp_rdma_id_chk.sv
amp_rdma_ids_pack.sv
amp_rdma_ids_fv.sv
