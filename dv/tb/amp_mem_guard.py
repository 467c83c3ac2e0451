"""Host-memory guard of every top-level test: destinations poisoned before each job, and
every write the block makes checked against the buffers of the jobs it belongs to."""

import bisect

from ampmodel.context import CTX_BYTES
from ampmodel.records import ADDR_HIGH_MASK, Opcode, stateful_position, unpack_cmpl
from ampmodel.segment import split_segments
from amp_mem_alloc import AmpMemAlloc
from amp_mem_error import RESP_OKAY

POISON = 0x5A
TRACE_RECORD_BYTES = 32


class AmpGuardJob:
    """What the guard keeps of one posted job: its buffers, the bytes written, its record."""

    def __init__(self, job, desc: dict, staging: bool):
        self.job = job
        self.desc = desc
        self.dst = desc["dst_addr"]
        self.cap = desc["dst_cap"]
        self.ctx = desc.get("ctx_addr", 0)
        self.stateful = desc["opcode"] == Opcode.DECOMPRESS \
            and stateful_position(desc["flags"]) not in ("whole", None)
        self.staging = staging
        self.written = []  # (lo, hi) byte runs written with an OKAY response
        self.err_writes = []  # (lo, hi) byte runs of bursts that took an error response
        self.high = None
        self.record_aw = None
        self.tracked = False

    def __str__(self):
        return str(self.job.expect.describe() if self.job.expect else self.job)


class AmpMemGuard:
    """Installed by AmpEnv for every top-level test; the driver hands it each job before its
    descriptor is posted (``posted``).

    * Poison: the job's whole destination ``[dst, dst + cap)`` is filled with POISON before
      the job is posted (compress, decompress; not nops, not unusable addresses; a job with
      ``poison = False`` keeps what the test wrote there).
    * Destination writes: a write into a job's buffer after that job's completion record was
      written is reported. At the record (``produced`` from it): every byte of ``[dst, dst +
      produced)`` must have been written by a burst with an OKAY response (unless a burst of
      the job took an error response), no byte at or past ``dst + produced`` may have been
      written, and every byte of ``[dst + produced, dst + cap)`` must still be POISON. After
      an error response ``produced`` counts the bytes before the first failed burst, and the
      bursts issued after it may have been written (doc/descriptors.rst, "Completion record"):
      the last two rules then start at the highest byte written instead. A
      compress job of several segments stages segments in its own buffer
      (doc/descriptors.rst, "Completion record"): for it only the first rule and the buffer
      bound hold.
    * Context records: a write into the context region must lie inside the record of a
      posted stateful job, while a job of that record is running (posted, its completion
      record not yet written); not checked once jobs are posted around the driver
      (``host.foreign_jobs``, the C driver's tests). The record's contents after each job are the stateful tests'
      check (ampmodel.context.expected_record).
    * Trace ring: a write into the trace region must lie inside a ring that TRACE_RING_BASE
      and TRACE_RING_SIZE named since reset, on a 32-byte record slot.

    Problems go to ``errors`` (the base test fails on them). ``checked`` counts the jobs
    whose record was checked, ``poisoned`` the bytes poisoned."""

    def __init__(self, env):
        self.env = env
        self.host = env.host
        self.cfg = env.cfg
        self.errors = []
        self.starts = []
        self.bufs = []
        self.by_cmpl = {}
        self.by_ctx = {}
        self.checked = 0
        self.poisoned = 0
        self.trace_rings = []
        self._trace_regs = {}
        self._trace_addrs = {}
        self.host.write_listeners.append(self._on_write)

    def error(self, text: str):
        self.errors.append(text)

    # -- registration ----------------------------------------------------------------------

    def staging(self, desc: dict) -> bool:
        """Whether a compress job runs as several segments (it may stage in its buffer)."""
        if desc["opcode"] != Opcode.COMPRESS:
            return False
        lanes = desc.get("lanes", 1)
        if lanes > self.cfg.num_cmp_lanes:
            return False
        try:
            segs = split_segments(desc["src_len"], lanes, desc.get("prime_len", 0), self.cfg)
        except ValueError:
            return False
        return len(segs) > 1

    def posted(self, job, desc: dict):
        """A job about to be posted: poison its destination and remember its buffers."""
        gjob = AmpGuardJob(job, desc, self.staging(desc))
        job.guard = gjob
        usable = desc["opcode"] in (Opcode.COMPRESS, Opcode.DECOMPRESS) and gjob.cap > 0 \
            and not gjob.dst & ADDR_HIGH_MASK and gjob.dst + gjob.cap <= 1 << 48
        if usable:
            if getattr(job, "poison", True):
                self.host.write(gjob.dst, bytes([POISON]) * gjob.cap)
                self.poisoned += gjob.cap
            i = bisect.bisect(self.starts, gjob.dst)
            self.starts.insert(i, gjob.dst)
            self.bufs.insert(i, gjob)
            gjob.tracked = True
        self.by_cmpl[desc["cmpl_addr"]] = gjob
        if gjob.stateful:
            self.by_ctx.setdefault(gjob.ctx, []).append(gjob)

    def reg_write(self, addr: int, value: int):
        """Register writes seen by the register agent: the trace ring's base and size."""
        if not self._trace_addrs:
            regmap = self.env.regs.map
            self._trace_addrs = {regmap.addr(n): n for n in (
                "TRACE_RING_BASE_LO", "TRACE_RING_BASE_HI", "TRACE_RING_SIZE")}
        name = self._trace_addrs.get(addr)
        if name is not None:
            self._trace_regs[name] = value
            lo = self._trace_regs.get("TRACE_RING_BASE_LO", 0) & 0xFFFFFFC0
            hi = self._trace_regs.get("TRACE_RING_BASE_HI", 0) & 0xFFFF
            base = hi << 32 | lo
            size = TRACE_RECORD_BYTES << (self._trace_regs.get("TRACE_RING_SIZE", 0) & 0x1F)
            self.trace_rings.append((base, base + size))

    # -- writes ----------------------------------------------------------------------------

    def _owner(self, addr: int):
        i = bisect.bisect(self.starts, addr) - 1
        if i < 0:
            return None
        gjob = self.bufs[i]
        return gjob if addr < gjob.dst + gjob.cap else None

    def _on_write(self, txn):
        region = AmpMemAlloc.region_of(txn.addr)
        if region == "cmpl":
            self._record(txn)
        elif region == "ctx":
            self._ctx(txn)
        elif region == "trace":
            self._trace(txn)
        elif region not in ("msi", "ring"):
            self._data(txn)

    def _data(self, txn):
        for addr, chunk in txn.ops:
            gjob = self._owner(addr)
            if gjob is None:
                continue  # outside every buffer: the data scoreboard reports it
            end = addr + len(chunk)
            if gjob.record_aw is not None and txn.aw_cycle > gjob.record_aw:
                self.error(f"{gjob}: write of {len(chunk)} bytes at dst + {addr - gjob.dst} "
                           f"(AW cycle {txn.aw_cycle}) after its completion record (AW cycle "
                           f"{gjob.record_aw})")
            gjob.high = end if gjob.high is None else max(gjob.high, end)
            (gjob.written if txn.bresp == RESP_OKAY else gjob.err_writes).append((addr, end))

    def _ctx(self, txn):
        for addr, chunk in txn.ops:
            end = addr + len(chunk)
            owner = None
            for ctx, jobs in self.by_ctx.items():
                if ctx <= addr < ctx + CTX_BYTES:
                    # Which of the record's jobs made the write is not decided here: the
                    # next job may start before the record of the one before it is written.
                    owner = any(g.record_aw is None for g in jobs)
                    if end > ctx + CTX_BYTES:
                        self.error(f"context write 0x{addr:x}..0x{end:x} passes the end of the "
                                   f"record at 0x{ctx:x}")
                    break
            if owner is None:
                if not getattr(self.host, "foreign_jobs", False):
                    self.error(f"context-region write of {len(chunk)} bytes at 0x{addr:x} "
                               f"outside every posted context record: {txn}")
            elif not owner:
                self.error(f"context write at 0x{addr:x} while no job of that record runs "
                           f"(after the record of its last job): {txn}")

    def _trace(self, txn):
        span = txn.byte_span()
        if span is None:
            return
        lo, hi = span
        ring = next(((b, e) for b, e in self.trace_rings if b <= lo and hi <= e), None)
        if ring is None:
            self.error(f"trace-region write 0x{lo:x}..0x{hi:x} outside every trace ring the "
                       f"registers named: {txn}")
        elif (lo - ring[0]) % TRACE_RECORD_BYTES or hi - lo != TRACE_RECORD_BYTES:
            self.error(f"trace-ring write 0x{lo:x}..0x{hi:x} is not one 32-byte record slot "
                       f"of the ring at 0x{ring[0]:x}")

    # -- the record ------------------------------------------------------------------------

    def _record(self, txn):
        span = txn.byte_span()
        gjob = self.by_cmpl.get(span[0]) if span else None
        if gjob is None or gjob.record_aw is not None:
            return  # the completion scoreboard reports a record no job expects
        if span[1] - span[0] != 32:
            return
        gjob.record_aw = txn.aw_cycle
        rec = unpack_cmpl(txn.data())
        self.checked += 1
        self._check_dst(gjob, rec)
        gjob.written = []

    def _check_dst(self, gjob, rec: dict):
        if not gjob.tracked:
            return
        produced = min(rec["produced"], gjob.cap)
        if not gjob.err_writes:
            hole = self._first_hole(gjob.written, gjob.dst, gjob.dst + produced)
            if hole is not None:
                self.error(f"{gjob}: byte dst + {hole - gjob.dst} of the {produced} bytes "
                           f"produced was never written")
        if gjob.staging:
            return
        if gjob.err_writes and gjob.high is not None:
            produced = min(max(produced, gjob.high - gjob.dst), gjob.cap)
        if gjob.high is not None and gjob.high > gjob.dst + produced:
            self.error(f"{gjob}: wrote up to byte {gjob.high - gjob.dst} of its destination, "
                       f"past the {produced} bytes produced (dst_cap {gjob.cap})")
        if getattr(gjob.job, "poison", True):
            tail = bytes(self.host.read(gjob.dst + produced, gjob.cap - produced))
            bad = next((i for i, b in enumerate(tail) if b != POISON), None)
            if bad is not None:
                self.error(f"{gjob}: byte dst + {produced + bad} of [dst + produced, dst + "
                           f"cap) changed (0x{tail[bad]:02x}, poison 0x{POISON:02x})")

    @staticmethod
    def _first_hole(runs, lo: int, hi: int):
        """The first byte of ``[lo, hi)`` that no run covers, or None."""
        pos = lo
        for a, b in sorted(runs):
            if a > pos:
                break
            pos = max(pos, b)
            if pos >= hi:
                return None
        return pos if pos < hi else None
