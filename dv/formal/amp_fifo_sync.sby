# Proof of amp_fifo_sync. Sources are named through AMP_ROOT, the repository root:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_fifo_sync <repo>/dv/formal/amp_fifo_sync.sby

[tasks]
depth3
depth4
depth1

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -G Depth=3 -G Width=3 --top amp_fifo_sync_fv amp_fifo_sync.sv amp_fifo_sync_fv.sv
depth4: read_slang -D FORMAL -G Depth=4 -G Width=3 --top amp_fifo_sync_fv amp_fifo_sync.sv amp_fifo_sync_fv.sv
depth1: read_slang -D FORMAL -G Depth=1 -G Width=3 --top amp_fifo_sync_fv amp_fifo_sync.sv amp_fifo_sync_fv.sv
prep -top amp_fifo_sync_fv

[files]
${AMP_ROOT}/rtl/common/amp_fifo_sync.sv
${AMP_ROOT}/dv/formal/amp_fifo_sync_fv.sv
