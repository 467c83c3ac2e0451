# Proof of amp_arb_rr. Sources are named through AMP_ROOT, the repository root:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_arb_rr <repo>/dv/formal/amp_arb_rr.sby

[tasks]
n4
n5
n1

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -D FORMAL -G N=4 --top amp_arb_rr_fv amp_arb_rr.sv amp_arb_rr_fv.sv
n5: read_slang -D FORMAL -G N=5 --top amp_arb_rr_fv amp_arb_rr.sv amp_arb_rr_fv.sv
n1: read_slang -D FORMAL -G N=1 --top amp_arb_rr_fv amp_arb_rr.sv amp_arb_rr_fv.sv
prep -top amp_arb_rr_fv

[files]
${AMP_ROOT}/rtl/common/amp_arb_rr.sv
${AMP_ROOT}/dv/formal/amp_arb_rr_fv.sv
