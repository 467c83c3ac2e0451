"""Zstandard decompress jobs whose destination write takes one SLVERR, with frames placed at
the corners of the "First error" rule: the first burst failed (X = 0), a first burst of one
byte, empty frames and skippable frames at X, several frames ending in one burst, a frame
ending one byte before X and one byte after, fast and slow write responses, and jobs back to
back on one lane with different destination offsets."""

import random

import pyuvm
import xxhash

import gen_zstd_cases as zc
import gen_zstd_small_frames as frames
import tc_zstd_frames_wr_err as frames_wr_err
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_SLVERR

# doc/descriptors.rst, "Zstandard frames": the record's checksum when no frame's content is
# complete is the low 32 bits of XXH64 of no bytes (also that of a frame of no content).
NO_FRAME_CHECKSUM = frames_wr_err.NO_FRAME_CHECKSUM
# doc/units/write_dma.rst: a burst closes at the last beat of an 8-beat aligned block.
BURST_BEATS = 8
# doc/units/write_dma.rst: MW bursts awaiting B, by configuration (server, bring-up).
MAX_WR_OUT = {0: 32, 1: 4}
READ_LATENCY = 10
SLOW = (200, 650)
FAST = (1, 4)


def burst_end(k: int, block: int, off: int) -> int:
    """Output offset at which burst ``k`` (1 = the first) of a destination at byte ``off``
    of its burst block ends: ``k * B - off``; 0 for k = 0."""
    return max(0, k * block - off)


def plan(case: str, block: int, mw: int):
    """The jobs of a case: a list of (offset in the burst block, failed burst or None, write
    latency, items). An item is ("z", end) for a Zstandard frame whose content ends at output
    offset ``end`` (an end equal to the previous one is a frame of no content), or ("s", n)
    for a skippable frame of ``n`` payload bytes."""
    def b(k, off):
        return burst_end(k, block, off)

    if case == "x0":
        # The first burst fails (X = 0); the destination off by more than a beat; empty
        # frames and skippable frames before the first content byte.
        off = block // 2 + 3
        ends = [1, 9, b(1, off) - 1, b(1, off), b(1, off) + 1, b(2, off), b(3, off) + 40]
        return [(off, 1, SLOW, [("s", 5), ("z", 0), ("z", 0), ("s", 0)]
                 + [("z", e) for e in ends])]
    if case == "first1":
        # A first burst of one byte (offset B - 1): a frame of one byte ends at X = 1.
        off = block - 1
        ends = [1, 2, 3, b(2, off), b(2, off) + 1, b(3, off) + 20]
        return [(off, 2, SLOW, [("z", ends[0]), ("s", 3)] + [("z", e) for e in ends[1:]])]
    if case == "empty_at_x":
        # A frame ends at X, then a frame of no content (also ending at X: the last complete
        # frame), a skippable frame, and a frame one byte past X.
        off = 3
        x = b(2, off)
        items = [("z", e) for e in (40, b(1, off), x - 1, x, x)]
        return [(off, 3, SLOW, items + [("s", 12), ("z", x + 1), ("z", b(4, off))])]
    if case == "one_burst":
        # Six frames end in the burst before the failed one, the last exactly at X.
        off = 0
        x = b(3, off)
        ends = [b(1, off), b(2, off), b(2, off) + 1, b(2, off) + 2, b(2, off) + 7,
                b(2, off) + 30, x - 1, x, x + 1, b(5, off)]
        return [(off, 4, SLOW, [("z", e) for e in ends])]
    if case == "before_x":
        # The last frame within X ends one byte before it; the next one byte after it.
        off = 37
        x = b(3, off)
        ends = [x - 50, x - 20, x - 1, x + 1, x + 2, b(5, off)]
        return [(off, 4, SLOW, [("z", e) for e in ends])]
    if case == "fast":
        # Write responses within a few cycles: acknowledgements may come before a frame's
        # end is placed.
        off = 17
        ends = [b(1, off), b(1, off) + 1, b(2, off) - 1, b(2, off), b(2, off) + 1,
                b(3, off), b(4, off) + 3]
        return [(off, 3, FAST, [("z", e) for e in ends])]
    if case == "deep":
        # Every burst holds frame ends; the failed burst lies beyond MW + 8 of them.
        off = 5
        fail = mw + 14
        ends = []
        pos = 0
        rng = random.Random(block + mw)
        while pos < b(fail + 2, off):
            pos += rng.randint(20, 70)
            ends.append(pos)
        # Responses later than the lane takes to produce MW bursts of such frames, so that the
        # write DMA's credits run out and the lane waits on them.
        late = 16 * mw * block
        return [(off, fail, (late, late), [("z", e) for e in ends])]
    if case == "b2b":
        # Jobs back to back on one lane: the first leaves frames past its X in the unit; the
        # second's offset B - 8 makes X = 8 a burst boundary that offset 0 would not give;
        # the third has no error.
        first = [("z", e) for e in (b(1, 0), b(2, 0) - 3, b(2, 0) + 5, b(3, 0), b(4, 0) + 9)]
        off2 = block - 8
        second = [("z", e) for e in (3, 8, 9, b(2, off2), b(3, off2) + 1)]
        third = [("z", e) for e in (30, 30, 200, 300)] + [("s", 4)]
        return [(0, 2, SLOW, first), (off2, 2, SLOW, second), (11, None, SLOW, third)]
    raise ValueError(f"case {case}")


def build_source(items, rng):
    """(stream, frames): the source bytes and, for each Zstandard frame, (end, content)."""
    stream = bytearray()
    out = []
    pos = 0
    kinds = list(frames.KINDS)
    for n, (what, value) in enumerate(items):
        if what == "s":
            stream += zc.skippable(bytes(rng.randrange(256) for _ in range(value)), n % 16)
            continue
        size = value - pos
        if size < 0:
            raise ValueError(f"frame {n}: end {value} before {pos}")
        checksum = n % 2 == 0
        if size >= frames.MIN_CONTENT:
            frame, data = frames.WRITERS[kinds[n % len(kinds)]](rng, size, checksum)
        else:
            fb = zc.FrameBuilder(checksum=checksum, content_size=size if n % 3 == 0 else None,
                                 single=n % 3 == 0)
            data = bytes(rng.randrange(256) for _ in range(size))
            if size > 2 and n % 2:
                fb.rle(data[0], size - 1)
                fb.raw(data[:1], last=True)
                data = bytes((data[0],)) * (size - 1) + data[:1]
            else:
                fb.raw(data, last=True)
            frame = fb.end()
        if frames.package_content(frame) != data:
            raise AssertionError(f"frame {n}: the package's content differs")
        stream += frame
        out.append((value, data))
        pos = value
    return bytes(stream), out


def expected_checksum(zframes, x: int):
    """The low 32 bits of XXH64 of the last Zstandard frame whose content ends at or before
    output offset ``x`` (a frame of no content included), that of no bytes when none does;
    and that frame's index (None when none)."""
    last = None
    for n, (end, _) in enumerate(zframes):
        if end <= x:
            last = n
    if last is None:
        return NO_FRAME_CHECKSUM, None
    return xxhash.xxh64_intdigest(zframes[last][1]) & 0xFFFFFFFF, last


@pyuvm.test()
class TcZstdWrErrCorners(AmpBaseTest):
    """doc/descriptors.rst, "First error" and "Zstandard frames"; doc/units/inflate_lane.rst,
    "Zstandard checksum after a write error": after the first failed burst, whose first byte
    lies at destination offset ``X = (k - 1) * B - (dst_addr mod B)`` (0 for the first
    burst), the record is WR_SLVERR, offset 0, consumed 0, produced X, and its checksum the
    low 32 bits of XXH64 of the last frame whose content ends at or before X, 0x51D8E999
    when none does. The jobs of a case run one after another on one queue (each on the
    lowest idle lane, so on one lane); a job without an error must end with the checksum of
    its last frame."""

    max_cycles = 900_000

    async def body(self):
        env = self.env
        host = env.host
        config = self.params.config
        case = self.params.get("case")
        self.rng = random.Random(self.params.seed)
        host.set_read_latency(READ_LATENCY)
        lanes = host.read_if.byte_lanes
        block = BURST_BEATS * lanes
        mw = MAX_WR_OUT[config]
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=4)
        writes = []
        host.write_listeners.append(writes.append)
        problems = []
        for n, (off, burst, latency, items) in enumerate(plan(case, block, mw)):
            host.set_write_latency(*latency)
            # Nothing moves while every credit waits on a late response
            env.watchdog.limit = max(env.watchdog.limit, latency[1] + 20_000)
            stream, zframes = build_source(items, self.rng)
            content = b"".join(d for _, d in zframes)
            if zc.package_decompress(stream) != content:
                raise AssertionError(f"job {n}: the package's content of the source differs")
            cap = len(content) + 64
            dst = env.alloc.alloc("dst", cap, block, off)
            name = f"{case}_{n}"
            if burst is None:
                job = AmpJob(name, op="decompress", queue=queue, fmt="zstd", src=stream,
                             dst_addr=dst, dst_cap=cap)
            else:
                err = host.add_error(dst // lanes * lanes, dst + cap, RESP_SLVERR, "write",
                                     skip=burst - 1, count=1)
                job = AmpJob(name, op="decompress", queue=queue, fmt="zstd", src=stream,
                             src_offset=self.rng.randrange(64), dst_addr=dst, dst_cap=cap,
                             check="partial", expect_err=ErrCode.WR_SLVERR)
            first_write = len(writes)
            await self.post([job])
            await env.wait_jobs([job], max_cycles=800_000)
            host.clear_errors()
            ends = [e for e, _ in zframes]
            if burst is None:
                problems += self.check_ok(job, zframes, content)
                continue
            x = burst_end(burst - 1, block, off)
            self.logger.info(f"{name}: dst mod {block} = {off}, burst {burst} fails at byte "
                             f"{x}; frame ends {ends}")
            ours = [t for t in writes[first_write:]
                    if t.byte_span() and dst <= t.byte_span()[0] < dst + cap]
            problems += [f"{name}: {p}" for p in
                         frames_wr_err.TcZstdFramesWrErr.check_bursts(ours, err, burst, dst, x)]
            problems += self.check_err(job, zframes, content, dst, x)
        if problems:
            raise AssertionError(f"{case} (config {config}): " + "; ".join(problems))

    def check_err(self, job, zframes, content: bytes, dst: int, x: int) -> list:
        cksum, frame = expected_checksum(zframes, x)

        def names(got: int) -> str:
            which = [n for n, (_, d) in enumerate(zframes)
                     if xxhash.xxh64_intdigest(d) & 0xFFFFFFFF == got]
            return f"want frame {frame}; got that of frames {which}"

        bad = frames_wr_err.wr_err_problems(self.env.host, job, content, dst, x, cksum, names)
        if not bad:
            self.logger.info(f"{job.get_name()}: produced {x}, checksum 0x{cksum:08x} "
                             f"(frame {frame})")
        return bad

    @staticmethod
    def check_ok(job, zframes, content: bytes) -> list:
        rec = job.expect.observed
        cksum = xxhash.xxh64_intdigest(zframes[-1][1]) & 0xFFFFFFFF
        if rec["status"] or rec["produced"] != len(content) or rec["checksum"] != cksum:
            return [f"{job.get_name()}: status {rec['status']}, produced {rec['produced']}, "
                    f"checksum {rec['checksum']:#x}; want 0, {len(content)}, {cksum:#x}"]
        return []
