"""Debug-window contents while halted at a job boundary: the inflate history and the encoder's
code tables against the reference model (doc/units/debug_perf.rst, "Debug window";
doc/units/copy_engine.rst and doc/units/encoder.rst, their window layouts)."""

import pyuvm

import amp_stream_parse as sp
import cmp_inputs
from ampmodel import compress as model_compress
from ampmodel.records import Format, Huff, Level, Opcode, make_desc
from tc_dbg_base import RESP_OKAY, RESP_SLVERR, AmpDbgTest, known_compress_input, \
    known_inflate_stream

HIST_BYTES = 32768
HIST_WORDS = HIST_BYTES // 4
# Newest history words compared (the output's last 4 KiB).
HIST_TAIL_WORDS = 1024
LIT_WORDS = 286
CODE_WORDS = 316
CODE_MASK = 0x7FFF
LEN_SHIFT = 16
# Output bytes of the inflate job: not a multiple of 4, so the newest word is partial.
INF_BYTES = 7001
# Token blocks of the block-boundary compress job, and the most steps it may take.
BLOCKS = 3
MAX_STEPS = 12


def canonical_codes(lens) -> list:
    """Canonical Huffman codes of ``lens`` (Deflate specification, section 3.2.2), each
    bit-reversed so that the first bit sent is bit 0; 0 for a length of 0."""
    count = [0] * 16
    for n in lens:
        count[n] += 1
    count[0] = 0
    code = 0
    nxt = [0] * 16
    for n in range(1, 16):
        code = (code + count[n - 1]) << 1
        nxt[n] = code
    out = []
    for n in lens:
        if n == 0:
            out.append(0)
            continue
        c = nxt[n]
        nxt[n] += 1
        out.append(int(f"{c:0{n}b}"[::-1], 2))
    return out


def code_words(lit_lens, dist_lens) -> list:
    """The WIN_CODES words of a table set: 286 literal/length then 30 distance words, each
    the bit-reversed code in bits 14:0 and the length in bits 19:16."""
    lit = list(lit_lens) + [0] * (LIT_WORDS - len(lit_lens))
    dist = list(dist_lens) + [0] * (CODE_WORDS - LIT_WORDS - len(dist_lens))
    return [(n << LEN_SHIFT) | (c & CODE_MASK) for lens in (lit, dist)
            for n, c in zip(lens, canonical_codes(lens))]


@pyuvm.test()
class TcDbgHaltWindow(AmpDbgTest):
    """``job``: "inflate" or "compress". The job runs once; then HALT_JOB is set and the
    block halts with WHERE_JOB (every lane idle), and the window is read:

    * inflate (a zlib stream of INF_BYTES output bytes): WIN_INF_HIST of each inflate lane,
      the words that hold the job's last 4 KiB of output (output byte ``n`` at ring position
      ``n mod 32768``, word ``k`` bytes ``4k`` to ``4k + 3`` with byte ``4k`` in bits 7:0).
      The lane that ran the job must hold exactly those bytes (the partial newest word's
      written bytes included); word 8192 answers SLVERR.
    * compress (huff = dynamic, one lane): WIN_CODES of each compression lane, words 0 to
      315; the lane that ran the job must hold the canonical codes and lengths of the last
      dynamic block of the model's output (parsed by amp_stream_parse), and word 316
      answers SLVERR.

    After HALT_NONE every window read answers SLVERR and a second run of the job gives the
    same output.

    With ``where`` "block" (compress only): HALT_BLOCK is set before a dynamic job of BLOCKS
    token blocks of literals; at each halt after the first (the lane stands after block
    ``h - 1``, the last closed block, which closed under hold) WIN_HIST of the lane must hold
    that block's literal/length and distance counts (bin 256 reads 1; the counts of the
    model's block, parsed from its output by amp_stream_parse) and WIN_CODES its codes; then
    DBG_STEP runs the next block. The output is checked by the scoreboards."""

    def block_expect(self, data: bytes):
        """Per dynamic block of the model's output: (WIN_HIST words, WIN_CODES words)."""
        desc = make_desc(opcode=Opcode.COMPRESS, format=Format.RAW, level=Level.FAST,
                         huff=Huff.DYNAMIC, lanes=1, src_len=len(data),
                         dst_cap=2 * len(data) + 4096)
        out, rec, _ = model_compress(desc, data, self.env.cfg)
        blocks = [b for b in sp.parse_blocks(out, "raw") if b.btype == "dynamic"]
        result = []
        for blk in blocks:
            hist = list(blk.lit_hist) + list(blk.dist_hist)
            # The most frequent bin first: it picks the lane.
            order = sorted(range(CODE_WORDS), key=lambda a: -hist[a])
            result.append(({a: hist[a] for a in order},
                           code_words(blk.lit_lens, blk.dist_lens)))
        return result

    async def halt_blocks(self):
        cfg = self.env.cfg
        data = cmp_inputs.make_input(f"literals:{BLOCKS * cfg.TB - cfg.TB // 2}", cfg)
        expect = self.block_expect(data)
        if len(expect) < 2:
            raise AssertionError(f"the block-boundary job has {len(expect)} dynamic blocks")
        job = self.compress_job("block_window", 0, data, huff="dynamic", level="fast")
        await self.set_halt("HALT_BLOCK")
        await self.post([job])
        checked = 0
        lane = None
        for halt in range(MAX_STEPS):
            if job.expect.done.is_set():
                break
            if not await self.wait_halted("WHERE_BLOCK", f"block boundary {halt}"):
                break
            if 1 <= halt <= len(expect) and not job.expect.done.is_set():
                hist, codes = expect[halt - 1]
                lanes = [lane] if lane is not None else range(cfg.num_cmp_lanes)
                found = await self.window_lane_among("WIN_HIST", lanes, hist)
                if found:
                    lane = found[0]
                    await self.window_lane_among("WIN_CODES", [lane],
                                                 {a: codes[a] for a in range(CODE_WORDS)})
                checked += 1
            await self.step()
        await self.set_halt("HALT_NONE")
        await self.env.wait_jobs([job], self.max_cycles)
        if not checked:
            self.fail("no block boundary of the job was reached with a closed block")
        self.logger.info(f"window checked at {checked} block boundaries, lane {lane}")

    async def window_lane(self, target: str, lanes: int, want: dict, masks: dict = None):
        return await self.window_lane_among(target, range(lanes), want, masks)

    async def window_lane_among(self, target: str, lanes, want: dict, masks: dict = None):
        """The lanes (of ``lanes``) whose words at the addresses of ``want`` equal it (under
        ``masks``); the first address of ``want`` picks the candidates."""
        masks = masks or {}
        first = next(iter(want))
        found = []
        for lane in lanes:
            value, resp = await self.win_read(target, lane, first)
            if resp != RESP_OKAY:
                self.fail(f"{target} lane {lane} word {first} answered {resp} while halted")
                continue
            mask = masks.get(first, 0xFFFFFFFF)
            if value & mask != want[first] & mask:
                continue
            bad = []
            for addr, word in want.items():
                value, resp = await self.win_read(target, lane, addr)
                mask = masks.get(addr, 0xFFFFFFFF)
                if resp != RESP_OKAY or value & mask != word & mask:
                    bad.append((addr, resp, hex(value), hex(word)))
            if bad:
                self.fail(f"{target} lane {lane}: {len(bad)} of {len(want)} words differ "
                          f"from the model, first {bad[:4]} (address, response, read, model)")
            found.append(lane)
        if not found:
            self.fail(f"{target}: no lane holds word {first} of the job "
                      f"(0x{want[first]:08x})")
        return found

    def inflate_expect(self, data: bytes):
        n = len(data)
        first = max(0, (n - 4 * HIST_TAIL_WORDS) // 4 * 4)
        want, masks = {}, {}
        for pos in range(first, n, 4):
            chunk = data[pos:pos + 4]
            word = (pos % HIST_BYTES) // 4
            want[word] = int.from_bytes(chunk.ljust(4, b"\0"), "little")
            masks[word] = (1 << (8 * len(chunk))) - 1
        # The newest word first: it picks the lane and holds the partial bytes.
        newest = ((n - 1) % HIST_BYTES) // 4
        order = [newest] + [w for w in want if w != newest]
        return {w: want[w] for w in order}, masks

    def compress_expect(self, data: bytes):
        desc = make_desc(opcode=Opcode.COMPRESS, format=Format.RAW, level=Level.DEFAULT,
                         huff=Huff.DYNAMIC, lanes=1, src_len=len(data),
                         dst_cap=2 * len(data) + 4096)
        out, rec, _ = model_compress(desc, data, self.env.cfg)
        dyn = [b for b in sp.parse_blocks(out, "raw") if b.btype == "dynamic"]
        if rec["err_code"] or not dyn:
            raise AssertionError("the model's output of the compress job has no dynamic block")
        words = code_words(dyn[-1].lit_lens, dyn[-1].dist_lens)
        # End-of-block (symbol 256) first: every dynamic block codes it.
        order = [256] + [a for a in range(CODE_WORDS) if a != 256]
        return {a: words[a] for a in order}

    async def body(self):
        self.errors = []
        cfg = self.env.cfg
        await self.setup([0], ring_log2=3)
        if self.params.get("where") == "block":
            await self.halt_blocks()
            self.finish()
            return
        inflate = self.params.get("job", "inflate") == "inflate"
        if inflate:
            data, stream = known_inflate_stream(INF_BYTES, seed=41)
            make = lambda name: self.inflate_job(name, 0, stream, len(data))  # noqa: E731
        else:
            data = known_compress_input(cfg)
            make = lambda name: self.compress_job(name, 0, data, huff="dynamic")  # noqa: E731
        ref = make("before_halt")
        await self.run_jobs([ref])
        await self.set_halt("HALT_JOB")
        if await self.wait_halted("WHERE_JOB", "HALT_JOB after the job"):
            if inflate:
                want, masks = self.inflate_expect(data)
                await self.window_lane("WIN_INF_HIST", cfg.num_inf_lanes, want, masks)
                _, resp = await self.win_read("WIN_INF_HIST", 0, HIST_WORDS)
                self.expect_eq("WIN_INF_HIST word 8192 (past the end)", resp, RESP_SLVERR)
            else:
                await self.window_lane("WIN_CODES", cfg.num_cmp_lanes, self.compress_expect(data))
                _, resp = await self.win_read("WIN_CODES", 0, CODE_WORDS)
                self.expect_eq("WIN_CODES word 316 (past the end)", resp, RESP_SLVERR)
        await self.set_halt("HALT_NONE")
        target = "WIN_INF_HIST" if inflate else "WIN_CODES"
        _, resp = await self.win_read(target, 0, 0)
        self.expect_eq(f"{target} read after HALT_NONE", resp, RESP_SLVERR)
        again = make("after_resume")
        await self.run_jobs([again])
        self.finish()
