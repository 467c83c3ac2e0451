# Proof of amp_arb_rr with the properties of amp_arb_rr_chk. N = 64 is the queue scheduler's
# arbiter (amp_qm_sched, one per priority class, server configuration); 1, 4 and 5 are small
# and odd sizes. prove_*: k-induction, unbounded; cover_*: every cover of the checker reached
# (the wait bound N - 1 among them), so the proof is not vacuous. A time-out fails.
# Sources are named through AMP_ROOT, the repository root:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_arb_rr <repo>/dv/formal/amp_arb_rr.sby

[tasks]
prove_n64 n64 prove
prove_n5 n5 prove
prove_n4 n4 prove
prove_n1 n1 prove
cover_n64 n64 cover
cover_n5 n5 cover
cover_n4 n4 cover
cover_n1 n1 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 72
timeout 300

[engines]
smtbmc bitwuzla

[script]
n64: read_slang -D FORMAL -G N=64 --top amp_arb_rr_fv amp_arb_rr.sv amp_arb_rr_chk.sv amp_arb_rr_fv.sv
n5: read_slang -D FORMAL -G N=5 --top amp_arb_rr_fv amp_arb_rr.sv amp_arb_rr_chk.sv amp_arb_rr_fv.sv
n4: read_slang -D FORMAL -G N=4 --top amp_arb_rr_fv amp_arb_rr.sv amp_arb_rr_chk.sv amp_arb_rr_fv.sv
n1: read_slang -D FORMAL -G N=1 --top amp_arb_rr_fv amp_arb_rr.sv amp_arb_rr_chk.sv amp_arb_rr_fv.sv
prep -top amp_arb_rr_fv

[files]
${AMP_ROOT}/rtl/common/amp_arb_rr.sv
${AMP_ROOT}/dv/assertions/amp_arb_rr_chk.sv
${AMP_ROOT}/dv/formal/amp_arb_rr_fv.sv
