# Proof of amp_credit_cnt with the properties of amp_credit_cnt_chk, at every size the design
# instances it with, in both configurations:
#   MaxCredits 32: the write DMA's outstanding writes, server (amp_wdma)
#   MaxCredits 17: the match lane's output FIFO (amp_match_lane, both configurations)
#   MaxCredits 4: the write DMA's outstanding writes, bring-up (amp_wdma), and its commands
#                 in flight (amp_wdma_resp, both)
#   MaxCredits 3: the read DMA's landing FIFO (amp_rdma_align, both)
# and at 8, 5 and 1. prove_*: k-induction, unbounded; cover_*: every cover of the checker
# reached (all credits taken, then all returned), so the proof is not vacuous. A time-out fails.
# Sources are named through AMP_ROOT, the repository root:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_credit_cnt <repo>/dv/formal/amp_credit_cnt.sby

[tasks]
prove_max32 max32 prove
prove_max17 max17 prove
prove_max4 max4 prove
prove_max3 max3 prove
prove_max8 max8 prove
prove_max5 max5 prove
prove_max1 max1 prove
cover_max32 max32 cover
cover_max17 max17 cover
cover_max4 max4 cover
cover_max3 max3 cover
cover_max8 max8 cover
cover_max5 max5 cover
cover_max1 max1 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 70
timeout 120

[engines]
smtbmc bitwuzla

[script]
max32: read_slang -D FORMAL -G MaxCredits=32 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_chk.sv amp_credit_cnt_fv.sv
max17: read_slang -D FORMAL -G MaxCredits=17 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_chk.sv amp_credit_cnt_fv.sv
max4: read_slang -D FORMAL -G MaxCredits=4 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_chk.sv amp_credit_cnt_fv.sv
max3: read_slang -D FORMAL -G MaxCredits=3 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_chk.sv amp_credit_cnt_fv.sv
max8: read_slang -D FORMAL -G MaxCredits=8 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_chk.sv amp_credit_cnt_fv.sv
max5: read_slang -D FORMAL -G MaxCredits=5 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_chk.sv amp_credit_cnt_fv.sv
max1: read_slang -D FORMAL -G MaxCredits=1 --top amp_credit_cnt_fv amp_credit_cnt.sv amp_credit_cnt_chk.sv amp_credit_cnt_fv.sv
prep -top amp_credit_cnt_fv

[files]
${AMP_ROOT}/rtl/common/amp_credit_cnt.sv
${AMP_ROOT}/dv/assertions/amp_credit_cnt_chk.sv
${AMP_ROOT}/dv/formal/amp_credit_cnt_fv.sv
