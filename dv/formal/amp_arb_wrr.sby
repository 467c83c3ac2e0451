# Proof of amp_arb_wrr. Sources are named through AMP_ROOT, the repository root:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_arb_wrr <repo>/dv/formal/amp_arb_wrr.sby

[tasks]
n4w2
n3w2
n2w3

[options]
mode prove

[engines]
abc pdr

[script]
n4w2: read_slang -D FORMAL -G N=4 -G WeightW=2 --top amp_arb_wrr_fv amp_arb_wrr.sv amp_arb_wrr_fv.sv
n3w2: read_slang -D FORMAL -G N=3 -G WeightW=2 --top amp_arb_wrr_fv amp_arb_wrr.sv amp_arb_wrr_fv.sv
n2w3: read_slang -D FORMAL -G N=2 -G WeightW=3 --top amp_arb_wrr_fv amp_arb_wrr.sv amp_arb_wrr_fv.sv
prep -top amp_arb_wrr_fv

[files]
${AMP_ROOT}/rtl/common/amp_arb_wrr.sv
${AMP_ROOT}/dv/formal/amp_arb_wrr_fv.sv
