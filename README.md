# Amphora-CDE

Amphora-CDE is a Deflate compression and decompression offload engine for server processors,
written in SystemVerilog for 500 MHz on ASAP7. Software posts 64-byte descriptors into ring
queues in host memory and rings a doorbell; the block reads the descriptor and the source
through its AXI4 manager port, compresses or inflates raw Deflate, zlib or gzip, writes the
result and a completion record to host memory and signals completion with a message-signaled
write. The top module is `amp_cde_top` (`rtl/top/amp_cde_top.sv`).

```
            AXI4-Lite 32-bit (200 MHz)                               irq_o
                      |                                                ^
            +---------v----------+                                     |
            | register block     |---------+-----------------+---------+
            | AXI4-Lite sub, CDC |         |                 |
            +--------------------+         v                 v
  doorbells +---------------------------------------+  +-------------+
 ---------->| queue manager: rings, descriptor      |  | debug, perf |
            | cache, checks, per-queue completion   |  | trace, halt |
            | order, completion records, MSI        |  +-------------+
            +------+----------------------+---------+
                   v                      v
  +--------------------------------+  +------------------------------+
  | compression path               |  | inflate path                 |
  | segment scheduler, feeders,    |  | inflate lanes (fixed and     |
  | CRC-32 / Adler-32,             |  | dynamic codes, two-level     |
  |                                |  | tables, 1-2 symbols a cycle),|
  | match-search lanes (8 B/cycle),|  | copy engines (16 B a cycle,  |
  | match selectors, token buffers,|  | 32 KiB history)              |
  | Huffman table builder (shared),|  |                              |
  | encoders and bit packers       |  |                              |
  +---------+-------------+--------+  +--------+-------------+-------+
            v             v                    v             v
  +--------------------------------+  +------------------------------+
  | read DMA: bursts, 4 KiB split, |  | write DMA: packing, WSTRB,   |
  | ID reorder, credits, gather    |  | capacity, responses          |
  +---------------+----------------+  +--------------+---------------+
                  +-----------------+-----------------+
                                    v
                AXI4 manager: 256-bit data, 48-bit address, 6-bit IDs
```

## Features and configurations

`amp_cde_top` takes one parameter, `Config`: 0 is the server configuration, 1 bring-up.

| | server (0) | bring-up (1) |
|---|---|---|
| match-search lanes x bytes a cycle | 4 x 8 | 2 x 4 |
| hash table per lane | 4096 entries, 16 banks | 512 entries, 4 banks |
| compression window | 32 KiB | 4 KiB |
| inflate lanes (32 KiB history each) | 2 | 1 |
| queues | 64 | 4 |
| AXI data width | 256 | 128 |
| reads / writes outstanding | 64 / 32 | 8 / 4 |
| token buffer per lane | 2 x 16K tokens | 2 x 4K tokens |
| inflate read cap per lane | 16 x 256 B (4 KiB) | 2 x 512 B (1 KiB) |
| performance counters / on-chip trace entries of 64 bits | 48 / 512 (4 KiB) | 8 / 256 |

Features of this release: raw Deflate, zlib and gzip in both directions; compression with
stored, fixed, dynamic and auto coding (the cheapest of the three by exact bit cost, block by
block), levels fast (greedy) and default (one-position lazy evaluation), jobs over 64 KiB
split into primed segments on up to four lanes (a weighted split, short tail blocks at each
segment's end, each later segment's output held on chip in its lane's output hold and written
once at its final address, staged in the destination and moved only when it outgrows the
hold; checksums combined in hardware; two such jobs at a time), smaller jobs whole to free
lanes; a shared Huffman
table builder (sorted runs merged from a RAM, length-limited canonical codes, code-length
run-length coding, exact costs); inflate of stored, fixed and dynamic blocks with every error
class and the bit offset of the first bad symbol; Zstandard frame decompression (format 3:
frames, skippable frames, raw, RLE and compressed blocks with Huffman literals in one or four
streams decoded side by side and FSE-coded sequences executed on the copy engine, history
past the lane's 32 KiB read back from the job's own destination after its write responses,
windows up to 8 MiB, the XXH64 content checksum and every frame, block, literals and
sequences error); LZ4 block decompression (format 4: one block a job, literals at 16 bytes
a cycle, length bytes up to 16 a cycle, matches on the copy engine, matches past the lane's
32 KiB read back from the job's own destination, the CRC-32 of the output; its tests are not
in this tree yet, `doc/known_issues.rst`); 64 rings in two classes with weighted round robin by descriptors, per-queue cache
caps, nop fences, enable, drain and abort, a faulted queue holding its jobs; message-signaled
completions after the last write response; stateful decompress (first, middle and last jobs
through a context record in host memory); the debug and performance unit (counters with
event select, snapshot and freeze, the job trace ring, the on-chip event trace with triggers
on every entry that carries their field, halt and single-block step at job and block
boundaries, and reads of the hash tables, histograms, code tables and inflate history through
the debug window while halted); source gather (a translator per source requester walks the
descriptor's gather list); per-queue ring, doorbell and MSI state in RAM words; a read cap per
inflate lane; AxCACHE and AxPROT set by a register; the register map in SystemRDL with the C
header and IP-XACT generated from it; a C driver (`sw/`), which the driver tests run as a
client of the simulated block. Not built: the table builder's two symbols a cycle, stored
blocks from the lane's history, a lane's next job overlapping its own segment's tail,
segment sizes taken early from the builder's block costs, far history in Zstandard and LZ4
gather jobs, and the counting of blocks by coding for segments whose coding the descriptor fixes
(`doc/known_issues.rst`).

What the block does, unit by unit, is in `doc/architecture.rst` and `doc/units/`; the
descriptor and completion record in `doc/descriptors.rst`; the register map in
`doc/registers.rst`; the exact compressed output in `doc/compressed_output.rst`; how to
integrate it in `doc/integration.rst`. Features of the specification that this release does
not have yet, failing tests and missed targets are listed in `doc/known_issues.rst`.

## Set-up and the two commands

Needs Verilator 5, Yosys with `read_slang`, slang, Verible, SymbiYosys and eqy, Python 3.11
and, for the inflate tests, gzip, pigz, zopfli, libdeflate-gzip and zstd (ccache speeds up the
mutant builds). `.ci/run` installs the Debian packages and the pinned Python packages
(`dv/requirements.txt`, into `build/venv`) and runs make lint, elab, formal, test, coverage
and mutants.

Put one file through the simulated block (a bare `make run` compresses a generated text
case, gzip, level fast, `huff=auto`, one lane, 100-cycle memory):

```
make run
make run OP=compress FMT=gzip LEVEL=fast HUFF=auto LANES=1 PRIME=0 IN=myfile OUT=myfile.gz
make run IN=mix512k.bin LANES=4 PRIME=8192 HUFF=dynamic LATENCY=200 RUN=bench
make run OP=decompress FMT=zlib IN=myfile.zz OUT=myfile
make run OP=decompress FMT=zlib IN=myfile.zz OUT=myfile CHUNK=4096
make run OP=decompress FMT=zstd IN=myfile.zst OUT=myfile
make run OP=decompress FMT=lz4 IN=myfile.lz4 OUT=myfile CAP=65536
```

Each run has its own folder, `build/run/RUN` (by default named from the job), holding its
summary, the simulator's log (`sim.log`, whose path it prints) and, unless `OUT` names
another file, the output; two runs of different jobs or `RUN` names never overwrite each
other. `LATENCY=n` sets the memory's cycles from a read request to its data and from a write
to its response. `CHUNK=n` posts the stream as stateful decompress jobs of `n` source bytes
(first, middle and last jobs on one context record, each after the one before) and checks
their outputs, concatenated, against Python's zlib. For every job `make run` prints the
completion record as the block wrote it (status, error code and bit offset, consumed,
produced, checksum, the model's value beside a field that differs), the cycles from its
doorbell write to its completion record and its bytes per cycle; then the totals, the block's
own counters that counted (non-zero), and every difference from the reference model or zlib
that the checks found. A job that fails, answers `UNSUPPORTED` or differs from the model is
reported in the same way (the exit status is then 1). A bare case name such as
`IN=mix512k.bin` (the specification's benchmark input) is generated into `build/run/cases`.

Run every test (model, unit and top level) and print the measured figures:

```
make test
```

`make test` builds its simulations with line, branch and cover-point coverage; `make coverage`
merges them and fails below 90% of lines or branches. The long simulations that `make test`
leaves out for CI's time (the 512 KiB four-lane benchmarks, the counters-and-trace cost on
the 512 KiB benchmark, the long soak seeds of 2,000 jobs, the rest of the error and abort
matrices, the Zstandard rate figure, the inflate figure on the whole mix, the 1 MiB one-lane
segment job, the 512 KiB one-lane edge job, the AR-stall profile of the far-read drain test,
most of the failed-move cases of four-lane jobs and the server's late-response Zstandard
write-error case) run under `make test-long`, once a release.

Other targets: `make lint`, `make elab`, `make formal` (SymbiYosys proofs and covers, one line
a task), `make mutants` (the deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each
on a copy of the tree), `make synth SYNTH_TOP=<module> CONFIG=<0|1>`, `make pnr`, `make netlist`
(the synthesized bring-up netlist from X in Icarus and one top-level test on it), `make ratio
[CORPUS=dir] [HUFF=fixed]` (the reference model's compressed sizes beside Python's zlib levels
1 and 6, measured in the same run), `make regs` (see the Makefile's header).

## Measured results

Each figure names the make target that measured it; targets are the specification's. Cycle
figures are from the `.ci/run` of this release's tree (make test: 1,390 tests, 1,385 passed and
5 expected failures; `doc/known_issues.rst` says how that run went); the synthesis figures name their runs and say which RTL they took
(`doc/known_issues.rst`).

| figure (server configuration unless named) | measured | target | make target |
|---|---|---|---|
| 4 KiB compress of text, lanes=1, fixed, 100-cycle memory, doorbell to the completion record's last data beat | 937 cycles | 1,200 | `make test` (test_top_compress_latency_4k) |
| 4 KiB compress, lanes=1, dynamic, same run and memory | 1,675 cycles | 2,400 | `make test` (test_top_compress_latency_4k_dynamic) |
| 4 KiB compress, lanes=1, 100-cycle memory, fourteen binary-record inputs using 272 to 274 of the 286 literal/length bins and thirteen of random bytes with no match (4,096 literals, 257 bins), each raw, zlib and gzip, doorbell to the completion record's last data beat (its write response one write latency later), worst job: fixed / dynamic (a pytest run of the two tests, not the `.ci/run`) | 939 / 2,956 cycles (fixed on literals:4096:2, zlib; dynamic on literals:4096:10, raw; the binary records 938 / 2,916; missed: the table builder's latency grows with the bins used, and random bytes give 4,096 tokens to encode, `doc/known_issues.rst`) | 1,200 / 2,400 | `make test` (test_top_compress_latency_4k_bins) |
| 512 KiB mix compress, lanes=1, fixed, fast, prime 0, 200-cycle reads | 7.71 B/cycle | 27 (lanes=4, dynamic, prime 8K) | `make test` (test_top_compress_rate_mix512k) |
| 512 KiB mix compress, lanes=4, dynamic, fast, prime 8K, gzip, 200-cycle reads out of order | 19.67 B/cycle (26,650 cycles, this release's `.ci/run`; missed after two attempts at the placement scheme, bound of this scheme and split on the model 24.2: `doc/known_issues.rst`) | 27 | `make test` (test_top_segments_rate_512k) |
| compressed size, huff=auto, lanes=1, Calgary corpus (18 files, 3,251,493 B, not part of the project), share of zlib level 1 | fast 106.7%, default 98.7% (bring-up 116.4%, 112.5%) | design aims 105%, 100% | `make ratio CORPUS=<folder>` (`CONFIG=1`) |
| the same on the project's generated cases | fast 102.6%, default 98.3% (bring-up 105.6%, 102.9%) | design aims 105%, 100% | `make ratio` (`CONFIG=1`) |
| compressed size, huff=fixed, lanes=1, Calgary corpus, share of zlib level 1 with Z_FIXED | fast 107.3%, default 99.8% (bring-up 122.4%, 124.0%) | design aims 100%, 95% | `make ratio CORPUS=<folder> HUFF=fixed` (`CONFIG=1`) |
| the same on the project's generated cases | fast 106.1%, default 100.1% (bring-up 114.1%, 113.0%) | design aims 100%, 95% | `make ratio HUFF=fixed` (`CONFIG=1`) |
| compressed size, lanes=4 and prime 32 KiB against lanes=1, level fast, huff=auto, Calgary corpus (same run) | 100.0% (1,328,715 B against 1,328,830 B) | within 3% | `make ratio CORPUS=<folder> SEGMENTS=1` |
| inflate, both lanes busy, zlib level-6 streams that cover the whole 512 KiB mix (eight 64 KiB pieces on two queues), 200-cycle reads, 4 KiB read cap per lane (a pytest run of the test, not the `.ci/run`) | 3.874 B/cycle per lane (67,673 cycles from the first doorbell to the last record) | 3 | `make test-long` (test_top_inflate_perf_mix[whole]) |
| the same, a 16 KiB piece from each 64 KiB of the mix (a pytest run of the test) | 2.83 B/cycle per lane (missed: each job's start-up and the record and run pieces set the busier lane; `doc/known_issues.rst`) | 3 | `make test` (test_top_inflate_perf_mix[sampled]) |
| the same, two text-rich 16 KiB slices of the mix (offsets 40,000 and 117,777; a pytest run of the tests) | 3.568 B/cycle per lane | 3 | `make test` (test_top_inflate_perf[cfg0-l6]) |
| inflate, one lane alone, the same streams (same run) | 4.108 B/cycle (bring-up 3.10 with its 1 KiB cap) | 3 (both lanes busy) | `make test` (test_top_inflate_perf) |
| inflate, one lane, literal-heavy level-6 streams (1.28 B a symbol; same run) | 1.396 B/cycle, both lanes busy 1.377 per lane (bring-up 1.297) | none | `make test` (test_top_inflate_perf[cfg0-literal]) |
| inflate lane, dynamic block header and table build (zero code lengths skipped), worst / mean of 63 blocks | 298 / 243.1 cycles | none | `make test` (test_inflate_lane) |
| stateful inflate, restore of a context with 32 KiB of history (middle job, fixed block), 200-cycle memory, from the record's first read to its first write | 4,172 cycles (dynamic block: 4,389) under the 4 KiB read cap | none | `make test` (test_top_inflate_state_figure) |
| stateful inflate, save of the same context, from the record's first write to the stream's last record write response (the window also holds the last job's restore) | 7,968 cycles (dynamic block: 8,411) under the 4 KiB read cap | none (design bound about 3,000 for the save alone) | `make test` (test_top_inflate_state_figure) |
| Zstandard decompress, zstd level 3 of the 512 KiB mix, both lanes busy, 200-cycle reads (13,160 matches a job more than 32 KiB back, read back from the destination) | 0.973 B/cycle per lane (1,048,576 B in 538,783 cycles; missed) | design aim 4 B/cycle per lane | `make test-long` (test_top_zstd_rate) |
| Huffman table builder, first histogram beat to last result beat, 128-bin block / worst case | 969 / 1,654 cycles | none | `make test` (test_huff, hb_test_latency) |
| Huffman table builder, issue interval, all lanes back to back, 128-bin blocks / full blocks using all 316 bins | 222.8 / 345.6 cycles a table | design aim 250 (full blocks), missed after two attempts (`doc/known_issues.rst`) | `make test` (test_huff, hb_test_latency) |
| match-search lane input rate, text-and-binary mix | 8.0 B/cycle (bring-up 4.0) | 8 (4) | `make test` (test_match_lane) |
| read DMA, one requester alone, 200-cycle reads | 31.26 B/cycle (bring-up 2.38, 4 of its 8 IDs); four requesters 28.28 (bring-up 4.12) | none | `make test` (test_rdma_rate) |
| counters and trace on against off, same run: 512 KiB compress benchmark (lanes=4, fast, dynamic, prime 8K, gzip, 200-cycle reads out of order) | +0.145% cycles (30,634 on; 30,610 and 30,569 off) | under 1% loss | `make test-long` (test_top_dbg_cost_bench_compress) |
| the same: inflate benchmark (zlib level-6 streams of the mix, both lanes busy, 200-cycle reads) | +0.115% cycles (5,219 on; 5,212 and 5,214 off) | under 1% loss | `make test` (test_top_dbg_cost_bench_inflate) |
| the same: 64 KiB compress (lanes=1, fast, dynamic) / 32 KiB zlib level-6 inflate of the mix, 200-cycle memory | +0.016% / +0.071% cycles | under 1% loss | `make test` (test_top_dbg_cost) |
| nop, doorbell to completion record, 100-cycle memory | 147 cycles (bring-up 151) | none | `make test` (test_top_nop) |
| 256 KiB of the mix, lanes=4, dynamic, fast, prime 8K, 200-cycle reads; lanes=4 prime=32K against lanes=1 on the same data | 15.16 B/cycle; 99.89% | none; within 3% | `make test` (test_top_seg4_bench[256k]) |
| random data on four lanes, 256 KiB, huff=auto (every block stored) | 10.60 B/cycle | none | `make test` (test_top_seg4_random[256k]) |
| many small jobs: 40 jobs of 64 KiB and 4 KiB over 16 queues, lanes=1, four at once | 14.12 B/cycle aggregate | design aim 28, missed (a lane takes its next job only once its own encoder is done) | `make test` (test_top_seg4_small_jobs[short]) |
| two four-lane 256 KiB jobs back to back (two-entry job table); the second job's first source read before the first job's record | 15.24 B/cycle; 6,117 cycles before it (two queues 6,045; bring-up, two two-lane jobs, 10,377) | none | `make test` (test_top_seg4_back_to_back, test_top_seg4_table_back_to_back) |
| AXI transactions in flight at most, with every requester busy on 1,500-cycle memory, and with only the inflate lanes and two compression lanes (bring-up: one) busy on 1,000-cycle memory | writes 32 of 32 (bring-up 4 of 4); reads 64 of 64 (bring-up 8 of 8), both runs | the limits reached | `make test` (test_top_axi_limits, test_top_axi_limits_subset) |
| RTL line and branch coverage (`rtl/`, Verilator's points), checker cover properties and cover points | lines 96.9%, branches 98.2% (3,249 of 3,354 and 4,680 of 4,764); 86 of 87 cover points hit, the read DMA's replay-ring-full cover listed as a miss with its reason (`dv/coverage/exclusions.txt`) | 90% of each | `make coverage` |
| formal proofs with cover tasks: round-robin arbiter (64, 5, 4, 1 inputs), credit counter (every instanced size), flop FIFO, read-DMA ID rule (bring-up) | 4 proofs, 30 tasks (15 prove, 15 cover) pass | every proof and cover passes | `make formal` |
| mutants: 30 one-line RTL faults (15 control, 15 datapath), deliberate test bugs on copies | 27 killed, 1 equivalent (eqy), 2 waived; 686 s with a shared compiler cache, four at a time, beside two syntheses | each killed, or equivalent, at most two waived | `make mutants` |
| Huffman table builder, synthesis before placement | 95,360 cells, 13,911 flops, 31 RAM macros, +336.5 ps (bring-up 89,243 cells, 13,003 flops, 38 macros, +322.6 ps) | design aim 60,000 cells, missed after two attempts | `make synth SYNTH_TOP=amp_huff_builder_flat CONFIG=0` (`CONFIG=1`) |
| segment scheduler, gather translator, gather job table, debug unit, register block, synthesis before placement (server; bring-up where given) | 63,554 cells +283.1 ps (bring-up 47,204 cells +368.5 ps); 20,073 cells +873.9 ps; 19,692 cells +877.5 ps; 104,354 cells (4 macros) +868.1 ps (bring-up 33,883 cells, 2 macros, +935.9 ps); 2,734 cells +1,273.0 ps (the scheduler and the debug unit on this release's RTL, the server scheduler before its job-table entry was split into three modules and the bring-up one after; the other three on earlier RTL) | 0 | `make synth SYNTH_TOP=amp_seg_sched_flat` (`amp_gather_flat`, `amp_gather_jobs_flat`, `amp_dbg_flat`, `amp_regs_flat`) `CONFIG=0` (bring-up `CONFIG=1`) |
| inflate lane with the Zstandard and LZ4 decoders, synthesis before placement, server / bring-up (this release's RTL) | 432,594 / 408,917 cells, 38,144 / 34,123 flops, 118 / 112 RAM macros (the four Huffman table copies at four entries a word in 16 `fakeregfile_128x64`); server worst setup slack +23.5 ps, total 0 (the bit buffer's window into the litlen table's address; +94.9 ps before the literal pairs); bring-up -55.6 ps, total -97.0 ps (missed: the LZ4 decoder's room and bytes-written update from the view, `doc/known_issues.rst`; +83.5 ps, total 0, before the three changes) | 0 | `make synth SYNTH_TOP=amp_inf_lane_flat CONFIG=0` (`CONFIG=1`) |
| Zstandard block decoder alone, synthesis before placement with every module kept apart (the smallest wrapper holding the forward window, the two walks and the FSE table unit), server / bring-up | 101,572 / 100,895 cells, 11,230 / 11,101 flops, 68 RAM macros each; worst setup slack +134.8 / +130.7 ps, total 0 (backward window 0's offset into the sequence tables' enables); the forward window's cycle through the FSE table unit +350.9 ps, from -626.9 ps (bring-up, total -114,310.6 ps) before its requests were registered (`doc/units/zstd_decoder.rst`) | 0 | `SYNTH_HIERARCHICAL=1 make synth SYNTH_TOP=amp_zstd_blk_flat CONFIG=0` (`CONFIG=1`) |
| token buffer with the tail-block stage, synthesis before placement (server) | 60,386 cells, 9,044 flops, 32 RAM macros, +386.1 ps | 0 | `make synth SYNTH_TOP=amp_tok_buf_flat CONFIG=0` |
| server units, worst setup slack before placement, 500 MHz, slow corner | +23.5 ps (inflate lane, this release's RTL) to +918.8 ps (checksum, an earlier RTL); read DMA +719.3 ps; each unit page | 0 | `make synth SYNTH_TOP=<unit> CONFIG=0` |
| bring-up match lane, synthesis before placement | 41,085 cells, 6,293 flops, 16 RAM macros, worst setup slack +632.2 ps | 0 | `make synth SYNTH_TOP=amp_match_lane_flat CONFIG=1` |
| bring-up queue manager, synthesis before placement | 56,694 cells, 12,181 flops, worst setup slack +270.1 ps (before the fault check at its dispatch pick) | 0 | `make synth SYNTH_TOP=amp_qm_flat CONFIG=1` |
| server match lane plus its token buffer, RAM macros counted on the elaborated units (Yosys `read_slang`, `hierarchy`, `stat`; not a synthesis report) | 160 (lane 128, token buffer 32), before the lane's output FIFO moved into RAM | design aim about 100, missed after two attempts (`doc/known_issues.rst`) | no make target: Yosys on the elaborated units (`doc/units/match_search_lane.rst`, `doc/units/token_buffer.rst`) |
| bring-up top as a whole, hierarchical synthesis, before placement (this release's RTL before the 8-bit literal pairs; before the LZ4 decoder and the block decoder's registered forward-window requests in brackets) | 1,209,173 cells, 144,303 flops, 265 RAM macros, 340,254 um2; worst setup slack -236.8 ps, total -34,295.5 ps (missed: the bit buffer's window through the dynamic header's code-length decoder and the lane's one-hot advance select back into the bit buffer, `doc/known_issues.rst`) [1,202,143 cells; -447.7 ps, total -87,255 ps on the Zstandard forward window's advance, the cycle that the registered requests cut: next row] | 0 | `make synth SYNTH_TOP=amp_cde_top CONFIG=1` with `SYNTH_HIERARCHICAL=1` |
| X-start of an earlier bring-up netlist (1,186,217 cells, an earlier tree of this release) in Icarus: every control output known after the reset | pass: 12 of 12 known from the first core cycle after the reset, 256 cycles checked | pass | `make netlist` (its Icarus step) |
| server top as a whole, hierarchical synthesis, on the RTL of an earlier release with the server lane's output FIFO in RAM (not the later changes) | 2,706,842 cells, 861 RAM macros (723 `fakeregfile_128x64`, 64 `fakeram7_256x256`, 48 `fakeregfile_32x46`, 16 `fakeram7_256x32`, 10 `fakeregfile_64x64`), 733,205 um2; worst setup slack -1,911.1 ps (core reset synchronizer into the register crossing's synchronizer under its 400 ps bound, unbuffered before placement); with the reset synchronizers' outputs set apart, worst data path -772.3 ps (inflate lane bit-buffer pointer to its wrap count; the five worst paths all there), total -1,017,292 ps | 0; design aims 1,200,000 cells and 800 macros | `make synth SYNTH_TOP=amp_cde_top CONFIG=0` with `SYNTH_HIERARCHICAL=1` |
| bring-up register block, gather job table, gather translator, placed and routed (this release's RTL at the start of its work), and the feeder (release tree) | 3,544 cells, 44.5% utilisation, setup +1,177.7 ps, hold +41.9 ps; 11,954 cells, 39.3%, +346.3 ps, +59.1 ps; 13,112 cells, 41.6%, +509.3 ps, +50.1 ps; 7,428 cells, 41.9%, +517.5 ps, +44.9 ps; no DRC violation (slow corner for setup, fast for hold) | 0 | `make pnr PNR_UNITS="amp_regs_flat amp_gather_jobs_flat amp_gather_flat amp_feeder_flat"` |
| bring-up segment scheduler, placed and routed (an earlier release, before the output hold) | 23,057 cells, 41.9% utilisation, no DRC violation, setup +112.1 ps (slow corner), hold +40.8 ps (fast corner) | 0 | `make pnr PNR_UNITS=amp_seg_sched_flat` |
| read DMA, synthesis before placement (server; issue-order lists and replay rings, the ID rule from registered flags) | 112,414 cells, 15,239 flops, 16 macros, +719.3 ps, total 0 (bring-up, before the present ID rule: 32,716 cells, +696.7 ps) | 0; design aim 117,000 cells | `make synth SYNTH_TOP=amp_rdma_flat CONFIG=0` (`CONFIG=1`) |
| Zstandard FSE and Huffman table units, synthesis before placement (bring-up; the units have no configuration parameter) | 12,905 cells +420.1 ps (with the description parser's registered limits); 8,516 cells +949.9 ps | 0 | `make synth SYNTH_TOP=amp_zstd_fse_tab` (`amp_zstd_huf_tab`) `CONFIG=1` |
| copy engine, bring-up, placed and globally routed (earlier revision of the unit) | setup +66.7 ps, no hold violation; detailed routing not finished | 0 | `make -C syn pnr DESIGN=amp_copy_engine CONFIG=1` |

Missed and unmeasured targets are listed in `doc/known_issues.rst`. Slack figures are before
placement (no wire delay, ideal clocks) unless named; `make pnr` (the bring-up units one by one)
has not been run to its end over every unit, and of `make netlist` only the Icarus X-start
step has run (the Verilator test on the netlist has not).

## Layout

`rtl/` (a folder per unit, `pkg/` shared definitions, `if/` interfaces, `common/` common cells,
`amp_cde.f` the file list), `dv/` (`model/` reference model, `tb/` pyuvm environment,
`tests/` model, unit and top-level tests with `cases/` and `fixtures/`, `assertions/` bound
checkers, `formal/` proofs, `models/` simulation models of the ASAP7 RAM macros), `doc/`,
`syn/` (SDC and flow settings), `lint/` (waivers, each with its reason), `sw/` (register header
and driver).
