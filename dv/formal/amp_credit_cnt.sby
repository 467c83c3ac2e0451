# Proof of amp_credit_cnt. Sources are named through AMP_ROOT, the repository root:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_credit_cnt <repo>/dv/formal/amp_credit_cnt.sby

[tasks]
max5
max8
max1

[options]
mode prove

[engines]
abc pdr

[script]
max5: read_slang -D FORMAL -G MaxCredits=5 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_fv.sv
max8: read_slang -D FORMAL -G MaxCredits=8 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_fv.sv
max1: read_slang -D FORMAL -G MaxCredits=1 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_fv.sv
prep -top amp_credit_cnt_fv

[files]
${AMP_ROOT}/rtl/common/amp_credit_cnt.sv
${AMP_ROOT}/dv/formal/amp_credit_cnt_fv.sv
