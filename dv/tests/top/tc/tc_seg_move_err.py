"""A two-segment compress job whose staged second segment is moved and whose move takes
SLVERR on its first or second write burst: the record's produced count and the bytes before
the failed burst against the reference model."""

import random
import zlib

import pyuvm

import ampmodel
import cmp_inputs
from ampmodel.records import ErrCode, Opcode, make_desc
from ampmodel.segment import split_segments, staging_overflow, staging_slots
from amp_base_test import AmpBaseTest
from amp_job import FORMATS, HUFFS, AmpJob
from amp_mem_error import RESP_OKAY, RESP_SLVERR

# Source size by configuration name: the second segment's stored output passes its lane's
# output hold (doc/units/segment_scheduler.rst, "Output hold": 16 KiB a lane in bring-up,
# 128 KiB in the server configuration) well before the first segment ends.
SIZES = {"bringup": 80 * 1024, "server": 400 * 1024}
CAP_MARGIN = 8192  # dst_cap is the stream's size plus this
# Which write burst of the move takes the error (1 = its first). The twelfth still starts
# below B_1: B_1 - F_1 is about 8,192 * start_1 / N (3,800 to 4,100 bytes here), about 15 bursts
# of 256 bytes or 32 of 128.
BURSTS = {"first": 1, "second": 2, "later": 12}


@pyuvm.test()
class TcSegMoveErr(AmpBaseTest):
    """One compress job on queue 0: ``fmt`` (raw, zlib or gzip), lanes = 2, prime 0, huff =
    stored, level fast, ``SIZES`` random bytes, dst_cap the model's stream size plus 8,192,
    the destination ``dst_off`` bytes past a 4 KiB boundary (default: drawn from the seed),
    reads and write responses after ``latency`` cycles. The model (ampmodel.compress,
    ampmodel.segment) gives the stream, segment 0's end ``F_1`` (segment 1's first byte in the
    stream) and segment 1's staging base ``B_1`` (doc/units/segment_scheduler.rst, "Output
    placement"); segment 1 outgrows its output hold, so it is staged at ``B_1`` and moved to
    ``F_1``. The ``burst``-th write burst of the move ("first", "second" or "later", the
    twelfth: that burst among those whose first byte lies in ``[F_1, B_1)``) is answered
    SLVERR, every other burst OKAY.

    The failed burst's first byte ``X`` follows from the write DMA's burst rule
    (doc/units/write_dma.rst: a burst closes at the last beat of an 8-beat aligned block,
    256 B server, 128 B bring-up): ``F_1`` for the first burst, the first block boundary of
    the bus above ``dst + F_1`` for the second, a block further for each later one.
    Expected (doc/descriptors.rst, "First error"; doc/units/segment_scheduler.rst,
    "Result"): status 1, WR_SLVERR at bit offset 0, ``consumed`` = src_len, ``checksum``
    that of the source (both segments were read and combined), ``produced`` = ``X``, and
    destination bytes ``[0, X)`` equal to the model's stream. The test also checks its own premise: segment 1 was staged (writes at or above
    ``B_1`` before the move), the move's first burst starts at ``F_1``, the error was taken
    once, by the burst meant. A two-segment job on the same queue follows and must complete
    with the model's record and output (the queue continues)."""

    max_cycles = 3_000_000

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        cfg = env.cfg
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=4)
        fmt = self.params.get("fmt", "zlib")
        nth = BURSTS[self.params.get("burst", "second")]
        size = SIZES[cfg.name]
        data = cmp_inputs.make_input(f"random:{size}", cfg)
        desc = make_desc(opcode=Opcode.COMPRESS, format=FORMATS[fmt], huff=HUFFS["stored"],
                         lanes=2, prime_len=0, src_len=size, dst_cap=1 << 24)
        out, rec, stats = ampmodel.compress(desc, data, cfg)
        segs = split_segments(size, 2, 0, cfg)
        if rec["err_code"] != ErrCode.NONE or len(segs) != 2:
            raise AssertionError(f"the model's job: error {rec['err_code']}, {len(segs)} "
                                 f"segments; the case needs a clean two-segment job")
        cap = len(out) + CAP_MARGIN
        f1 = stats["segments"][1]["start_byte"]
        b1 = staging_slots(size, cap, segs)[1][0]
        sizes = [f1, len(out) - f1]
        if staging_overflow(size, cap, segs, sizes, 2) is not None or not f1 < b1:
            raise AssertionError(f"segment outputs {sizes}, cap {cap}, staging slots "
                                 f"{staging_slots(size, cap, segs)}: not a job whose segment 1 "
                                 f"fits its slot above F_1")
        block = host.read_if.byte_lanes * cfg.axi_max_burst_beats
        dst_off = int(self.params.get("dst_off", self.rng.randrange(block)))
        dst = env.alloc.alloc("dst", cap, 4096, dst_off)
        src_addr = env.alloc.alloc("src", size, 64, self.rng.randrange(64))
        host.write(src_addr, data)
        want_x = f1 if nth == 1 else (dst + f1) // block * block + (nth - 1) * block - dst
        self.logger.info(f"{fmt}, {size} bytes, stream {len(out)} bytes, cap {cap}, dst "
                         f"0x{dst:x}: F_1 {f1}, B_1 {b1}; the move's burst {nth} fails, "
                         f"X = {want_x}")
        victim = AmpJob("victim", op="compress", queue=queue, src=data, fmt=fmt, huff="stored",
                        lanes=2, prime=0, check="partial", expect_err=ErrCode.WR_SLVERR,
                        src_addr=src_addr, dst_addr=dst, dst_cap=cap)
        follow = AmpJob("follow", op="compress", queue=queue,
                        src=cmp_inputs.make_input("mix:70000", cfg), fmt="zlib",
                        huff="fixed", lanes=2, prime=1024)
        writes = []
        host.write_listeners.append(
            lambda t: writes.append(t) if t.byte_span() and
            dst <= t.byte_span()[0] < dst + cap else None)
        err = self.arm_error(dst, f1, b1, nth)
        await self.post([victim, follow], together=True)
        await env.wait_jobs([victim, follow], max_cycles=2_000_000)
        host.clear_errors()
        problems = self.check_placement(writes, err, dst, f1, b1, nth, want_x)
        problems += self.check_record(victim, out, want_x)
        if problems:
            raise AssertionError("\n".join(problems))

    def arm_error(self, dst: int, f1: int, b1: int, nth: int):
        """SLVERR on the ``nth`` write burst with a beat in ``[dst + F_1, dst + B_1)`` (beat
        addresses: the beat that holds ``dst + F_1`` up to the beat that holds ``dst + B_1``,
        which segment 1's staged writes start in, left out), armed once the write of segment
        0's last byte has been seen: segment 0 writes that beat last, the move only after
        segment 0 has ended."""
        host = self.env.host
        lanes = host.read_if.byte_lanes
        lo = (dst + f1) // lanes * lanes
        hi = (dst + b1) // lanes * lanes
        last = dst + f1 - 1
        armed = []

        def arm(txn):
            if not armed and any(a <= last < a + len(d) for a, d in txn.ops):
                armed.append(host.add_error(lo, hi, RESP_SLVERR, "write", skip=nth - 1,
                                            count=1))
        host.write_listeners.append(arm)
        return armed

    def check_placement(self, writes, armed, dst: int, f1: int, b1: int, nth: int,
                        want_x: int) -> list:
        """The case's premise, from the write bursts into the buffer: staged writes, the
        move's bursts, the error taken once by the ``nth`` of them at ``want_x``."""
        if not armed:
            return [f"no write of segment 0's last byte (destination byte {f1 - 1}) was seen"]
        err = armed[0]
        move = [t for t in writes if dst + f1 <= t.byte_span()[0] < dst + b1]
        staged = [t for t in writes if t.byte_span()[0] >= dst + b1]
        failed = [t for t in writes if t.bresp != RESP_OKAY]
        problems = []
        if not move:
            return [f"no write burst starts in [F_1, B_1) = [{f1}, {b1}): nothing was moved"]
        first_move = move[0]
        if not staged or staged[0].aw_cycle > first_move.aw_cycle:
            problems.append(f"segment 1 was not staged at B_1 = {b1} before the move "
                            f"({len(staged)} bursts at or above B_1)")
        if first_move.byte_span()[0] != dst + f1:
            problems.append(f"the first burst in [F_1, B_1) starts at destination byte "
                            f"{first_move.byte_span()[0] - dst}, not at F_1 = {f1}")
        bad = [n + 1 for n, t in enumerate(move) if t.bresp != RESP_OKAY]
        if err.hits != 1 or len(failed) != 1 or bad != [nth]:
            problems.append(f"the error was taken {err.hits} times; failed bursts of the move "
                            f"{bad} of {len(move)}, {len(failed)} in the buffer; meant: "
                            f"burst {nth}")
            return problems
        at = failed[0].byte_span()[0] - dst
        if at != want_x:
            problems.append(f"the failed burst starts at destination byte {at}, not at X = "
                            f"{want_x} (the write DMA's burst rule)")
        spans = [(t.byte_span()[0] - dst, t.byte_span()[1] - dst) for t in move[:nth]]
        self.logger.info(f"{len(staged)} staged bursts; the move's first bursts {spans}, "
                         f"burst {nth} failed at byte {at}")
        return problems

    def check_record(self, victim, out: bytes, want_x: int) -> list:
        rec = victim.expect.observed
        fmt = victim.desc["format"]
        src = victim.src
        cksum = zlib.adler32(src) if fmt == FORMATS["zlib"] else zlib.crc32(src)
        want = {"status": 1, "err_code": int(ErrCode.WR_SLVERR), "err_bit_offset": 0,
                "consumed": len(src), "produced": want_x, "checksum": cksum}
        bad = [f"{k} {rec[k]} (0x{rec[k]:x}), want {v} (0x{v:x})" for k, v in want.items()
               if rec[k] != v]
        got = bytes(self.env.host.read(victim.final_desc["dst_addr"], want_x))
        if got != out[:want_x]:
            first = next(i for i in range(want_x) if got[i] != out[i])
            bad.append(f"destination byte {first} is 0x{got[first]:02x}, the model's "
                       f"0x{out[first]:02x}")
        if bad:
            return ["victim: " + "; ".join(bad)]
        self.logger.info(f"victim: produced {want_x}, bytes [0, {want_x}) the model's stream, "
                         f"checksum 0x{cksum:08x}")
        return []
