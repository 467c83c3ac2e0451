# Proof of amp_fifo_sync with the properties of amp_fifo_sync_chk (Depth 1, 3 and 4, 3-bit
# words). prove_*: PDR, unbounded; cover_*: every cover of the checker reached (full, a write
# and a read while full, drained after full), so the proof is not vacuous. A time-out fails.
# Sources are named through AMP_ROOT, the repository root:
#   AMP_ROOT=<repo> sby -f --prefix <build>/amp_fifo_sync <repo>/dv/formal/amp_fifo_sync.sby

[tasks]
prove_depth3 depth3 prove
prove_depth4 depth4 prove
prove_depth1 depth1 prove
cover_depth3 depth3 cover
cover_depth4 depth4 cover
cover_depth1 depth1 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 120

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
depth3: read_slang -D FORMAL -G Depth=3 -G Width=3 --top amp_fifo_sync_fv -f files.f
depth4: read_slang -D FORMAL -G Depth=4 -G Width=3 --top amp_fifo_sync_fv -f files.f
depth1: read_slang -D FORMAL -G Depth=1 -G Width=3 --top amp_fifo_sync_fv -f files.f
prep -top amp_fifo_sync_fv

[files]
${AMP_ROOT}/rtl/common/amp_fifo_sync.sv
${AMP_ROOT}/dv/assertions/amp_fifo_sync_chk.sv
${AMP_ROOT}/dv/formal/amp_fifo_sync_fv.sv

[file files.f]
amp_fifo_sync.sv
amp_fifo_sync_chk.sv
amp_fifo_sync_fv.sv
