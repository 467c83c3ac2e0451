"""Jobs whose N-th destination write burst is answered SLVERR or DECERR: the record's code,
produced count, bytes and checksum follow from the bytes before the failed write."""

import random
import zlib

import pyuvm
import xxhash

import gen_dst_err_cases
import gen_inf_cases
from ampmodel.records import ErrCode, Opcode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_DECERR, RESP_OKAY, RESP_SLVERR

RESPS = {"SLVERR": RESP_SLVERR, "DECERR": RESP_DECERR}
WR_CODE = {RESP_SLVERR: ErrCode.WR_SLVERR, RESP_DECERR: ErrCode.WR_DECERR}
# Which destination write burst of the job takes the error (1 = its first).
BURSTS = {"first": 1, "second": 2, "later": 4}
CODINGS = ("stored", "fixed", "dynamic", "auto")
# Compress source sizes by burst position: a later burst needs a longer output.
CMP_SIZES = {"first": (2000, 3000), "second": (3000, 4500), "later": (4500, 6000)}


@pyuvm.test()
class TcErrDstWrites(AmpBaseTest):
    """Victim jobs one after another on one queue, under the memory latency of the parameters
    (``latency``: reads and write responses); the ``burst``-th write burst into a victim's
    destination (first, second, or the fourth, "later") answers BRESP ``resp``. ``group``:

    * "zlib6k": decompress of a zlib level-6 stream of 6,000 bytes of text, dst_cap 6,000, the
      error at each burst position (SLVERR), and once DECERR at the second;
    * "inf_zlib", "inf_gzip", "inf_zstd": decompress of 5,000 bytes of text
      (gen_dst_err_cases: the clean stream, a wrong check value, a bit flipped late in the
      source, and for Zstandard a second frame with a bad magic number, and the content in
      frames of 200 bytes), each at each burst position;
    * "cmp_raw", "cmp_zlib", "cmp_gzip": compress on one lane, each coding (stored, fixed,
      dynamic, auto), level fast and default in turn, 2,000 to 6,000 bytes of text or of the
      text-and-binary mix, each at each burst position.

    Expected (doc/integration.rst, "Memory traffic"; doc/descriptors.rst, completion record
    and error codes; the first error in stream order is reported): status 1, WR_SLVERR or
    WR_DECERR at offset 0, whatever the source holds after the failed write; ``produced`` =
    the destination offset of the failed burst's first byte (the bytes before it: "the
    output is the first produced bytes"), taken from the burst the memory answered with the
    error; those bytes in memory equal the expected output's prefix (decompress: the
    original, within the bytes that the corruption leaves unchanged; compress: the reference
    model's stream); ``checksum``: decompress, the Adler-32 (zlib) or CRC-32 (gzip) of the
    produced bytes by Python's zlib, Zstandard the low 32 bits of XXH64 of the last frame
    whose content lies whole in the produced bytes, ``0x51D8E999`` (XXH64 of no bytes) when
    none does (xxhash); compress, that of the source; ``consumed`` 0 for decompress
    (err_bit_offset / 8) and ``src_len`` for compress
    (doc/units/segment_scheduler.rst, "Result fields of a whole job"). After each victim a
    valid job on the same queue must complete normally (the queue continues)."""

    max_cycles = 3_000_000

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        self.queue = self.queues(1)[0]
        await self.setup([self.queue], ring_log2=4)
        self.writes = []
        host.write_listeners.append(self.writes.append)
        group = self.params.get("group", "zlib6k")
        problems = []
        runs = 0
        for victim, expect, burst, resp in self.victims(group):
            problems += await self.run_victim(victim, expect, burst, resp)
            runs += 1
        self.logger.info(f"{group}: {runs} victims, {len(problems)} with problems")
        if problems:
            raise AssertionError(f"{len(problems)} of {runs} victims:\n" + "\n".join(problems))

    # -- victims -----------------------------------------------------------------------------

    def victims(self, group: str):
        """(job, expected, burst position, response) of each victim of ``group``."""
        if group == "zlib6k":
            item = gen_dst_err_cases.deflate_case("zlib", "clean",
                                                  gen_dst_err_cases.text(6000, 20000))
            for burst, resp in (("first", "SLVERR"), ("second", "SLVERR"),
                                ("later", "SLVERR"), ("second", "DECERR")):
                yield self.dec_victim(item, 6000), item, burst, resp
        elif group.startswith("inf_"):
            fmt = group[4:]
            for k, variant in enumerate(gen_dst_err_cases.VARIANTS[fmt]):
                for burst in BURSTS:
                    content = gen_dst_err_cases.text(5000, 5000 * k + 1000 * len(burst))
                    item = gen_dst_err_cases.case(fmt, variant, content)
                    yield self.dec_victim(item, len(content) + 64), item, burst, "SLVERR"
        elif group.startswith("cmp_"):
            fmt = group[4:]
            for k, huff in enumerate(CODINGS):
                for j, burst in enumerate(BURSTS):
                    size = self.rng.randrange(*CMP_SIZES[burst])
                    if (k + j) % 2:
                        src = gen_inf_cases.text_binary_mix(size, self.rng.randrange(1 << 18))
                    else:
                        start = self.rng.randrange(100000 - size)
                        src = gen_dst_err_cases.text(size, start)
                    job = AmpJob(f"cmp_{fmt}_{huff}_{burst}", op="compress", queue=self.queue,
                                 src=src, fmt=fmt, huff=huff,
                                 level=("fast", "default")[(k + j) % 2], lanes=1,
                                 src_offset=self.rng.randrange(64))
                    cap = size + size // 8 + 512
                    yield self.placed(job, cap), {"fmt": fmt}, burst, "SLVERR"
        else:
            raise ValueError(f"group = {group}")

    def dec_victim(self, item: dict, cap: int):
        job = AmpJob(item["name"], op="decompress", queue=self.queue, fmt=item["fmt"],
                     src=item["stream"], src_offset=self.rng.randrange(64))
        return self.placed(job, cap)

    def placed(self, job, cap: int):
        dst = self.env.alloc.alloc("dst", cap, 64, self.rng.randrange(64))
        job.desc["dst_addr"] = dst
        job.dst_cap = cap
        return job

    def follow_job(self, victim):
        data = gen_dst_err_cases.text(1500, self.rng.randrange(90000))
        if victim.opcode == Opcode.COMPRESS:
            return AmpJob("follow", op="compress", queue=self.queue, src=data, fmt="zlib",
                          huff="dynamic", lanes=1, dst_offset=self.rng.randrange(64))
        return AmpJob("follow", op="decompress", queue=self.queue, fmt="gzip",
                      src=gen_inf_cases.zlib_stream(data, 6, "default", "gzip"),
                      dst_offset=self.rng.randrange(64))

    # -- one victim --------------------------------------------------------------------------

    async def run_victim(self, victim, expect: dict, burst: str, resp_name: str) -> list:
        env = self.env
        host = env.host
        resp = RESPS[resp_name]
        dst = victim.desc["dst_addr"]
        cap = victim.dst_cap
        nth = BURSTS[burst]
        host.clear_errors()
        # From the bus word of the first byte, so that a first burst of one partial beat is
        # counted (nothing else lies within 4 KiB of a destination).
        lanes = host.read_if.byte_lanes
        err = host.add_error(dst // lanes * lanes, dst + cap, resp, "write", skip=nth - 1,
                             count=1)
        victim.check = "partial"
        victim.expect_err = WR_CODE[resp]
        first_write = len(self.writes)
        follow = self.follow_job(victim)
        await self.post([victim, follow], together=True)
        await env.wait_jobs([victim, follow], max_cycles=400_000)
        host.clear_errors()
        ours = [t for t in self.writes[first_write:]
                if t.byte_span() and dst <= t.byte_span()[0] < dst + cap]
        label = f"{victim.get_name()} ({resp_name} on burst {nth})"
        failed = [n for n, t in enumerate(ours) if t.bresp != RESP_OKAY]
        if err.hits != 1 or len(failed) != 1 or failed[0] != nth - 1:
            return [f"{label}: the error was taken {err.hits} times, on bursts "
                    f"{[n + 1 for n in failed]} of {len(ours)}"]
        fail_at = ours[failed[0]].byte_span()[0] - dst
        return self.check_record(victim, expect, label, fail_at, WR_CODE[resp])

    def check_record(self, victim, expect: dict, label: str, fail_at: int, code: int) -> list:
        rec = victim.expect.observed
        dst = victim.final_desc["dst_addr"]
        compress = victim.opcode == Opcode.COMPRESS
        fmt = expect["fmt"]
        if compress:
            out = victim.expect.partial.model_out
            cksum = zlib.adler32(victim.src) if fmt == "zlib" else zlib.crc32(victim.src)
            consumed = len(victim.src)
        else:
            if fail_at > expect["safe"]:
                return [f"{label}: the failed burst starts at byte {fail_at}, past the "
                        f"{expect['safe']} bytes that the corruption leaves unchanged"]
            out = expect["content"]
            cksum = self.dec_checksum(expect, out[:fail_at])
            consumed = 0
        want = {"status": 1, "err_code": int(code), "err_bit_offset": 0, "consumed": consumed,
                "produced": fail_at, "checksum": cksum}
        bad = [f"{k} {rec[k]:#x}, want {v:#x}" for k, v in want.items() if rec[k] != v]
        produced = min(rec["produced"], victim.dst_cap)
        got = bytes(self.env.host.read(dst, min(produced, fail_at)))
        if got != out[:len(got)]:
            first = next(i for i in range(len(got)) if got[i] != out[i])
            bad.append(f"destination byte {first} is 0x{got[first]:02x}, want "
                       f"0x{out[first]:02x}")
        if fail_at > len(out):
            bad.append(f"the failed burst starts at byte {fail_at}, past the {len(out)}-byte "
                       f"output")
        if bad:
            return [f"{label}, failed burst at destination byte {fail_at}: " + "; ".join(bad)]
        self.logger.info(f"{label}: produced {fail_at}, checksum 0x{cksum:08x} as expected")
        return []

    @staticmethod
    def dec_checksum(expect: dict, produced: bytes) -> int:
        fmt = expect["fmt"]
        if fmt == "zlib":
            return zlib.adler32(produced)
        if fmt == "gzip":
            return zlib.crc32(produced)
        whole = b""
        pos = 0
        for size in expect["frames"]:
            if pos + size > len(produced):
                break
            whole = produced[pos:pos + size]
            pos += size
        return xxhash.xxh64_intdigest(whole) & 0xFFFFFFFF
