"""Scoreboard of the bytes a job writes to its destination buffer."""

import bisect
import zlib

from pyuvm import ConfigDB, uvm_get_port, uvm_scoreboard, uvm_tlm_analysis_fifo

from ampmodel.records import unpack_cmpl


class AmpDataScoreboard(uvm_scoreboard):
    """At each completion record, compares the destination bytes with the model's output
    (compress: byte for byte, and Python's zlib must inflate them to the source; decompress:
    the model's output, which for a valid stream is the original), and checks that every data
    write lies inside the destination buffer of a posted job and that the job's data writes
    had their responses before its record was written."""

    def build_phase(self):
        self.exp_fifo = uvm_tlm_analysis_fifo("exp_fifo", self)
        self.wr_fifo = uvm_tlm_analysis_fifo("wr_fifo", self)
        self.exp_get = uvm_get_port("exp_get", self)
        self.wr_get = uvm_get_port("wr_get", self)
        self.starts = []
        self.ranges = []
        self.by_addr = {}
        self.last_b = {}
        self.errors = []
        self.checked = 0

    def connect_phase(self):
        self.exp_get.connect(self.exp_fifo.get_export)
        self.wr_get.connect(self.wr_fifo.get_export)
        self.env = ConfigDB().get(self, "", "ENV")

    def error(self, text: str):
        self.errors.append(text)
        self.logger.error(text)

    def _take_expects(self):
        while True:
            ok, exp = self.exp_get.try_get()
            if not ok:
                return
            self.by_addr[exp.cmpl_addr] = exp
            if exp.dst_cap and exp.dst_addr:
                i = bisect.bisect(self.starts, exp.dst_addr)
                self.starts.insert(i, exp.dst_addr)
                self.ranges.insert(i, (exp.dst_addr, exp.dst_addr + exp.dst_cap, exp))

    def flush(self):
        self._take_expects()
        self.by_addr.clear()

    async def run_phase(self):
        while True:
            txn = await self.wr_get.get()
            self._take_expects()
            if txn.kind == "data":
                self._data(txn)
            elif txn.kind == "cmpl":
                self._record(txn)

    def _owner(self, lo: int, hi: int):
        i = bisect.bisect(self.starts, lo) - 1
        if i < 0:
            return None
        start, end, exp = self.ranges[i]
        return exp if start <= lo and hi <= end else None

    def _data(self, txn):
        for addr, chunk in txn.ops:
            exp = self._owner(addr, addr + len(chunk))
            if exp is None:
                self.error(f"write of {len(chunk)} bytes at 0x{addr:x} outside every "
                           f"destination buffer: {txn}")
                continue
            key = exp.cmpl_addr
            self.last_b[key] = max(self.last_b.get(key, 0), txn.b_cycle)

    def _record(self, txn):
        span = txn.byte_span()
        exp = self.by_addr.get(span[0]) if span else None
        if exp is None or txn.bresp:
            return
        if txn.aw_cycle <= self.last_b.get(exp.cmpl_addr, -1):
            self.error(f"{exp.describe()}: record written at cycle {txn.aw_cycle}, before the "
                       f"last data write response at {self.last_b[exp.cmpl_addr]}")
        self._end_stamp(exp, txn)
        if exp.partial is not None:
            self._partial(exp, unpack_cmpl(txn.data()))
        if exp.output is None:
            return
        rec = unpack_cmpl(txn.data())
        got = self.env.host.read(exp.dst_addr, min(rec["produced"], exp.dst_cap))
        self.checked += 1
        if bytes(got) != exp.output:
            first = next((i for i, (a, b) in enumerate(zip(got, exp.output)) if a != b),
                         min(len(got), len(exp.output)))
            self.error(f"{exp.describe()}: output of {len(got)} bytes differs from the model's "
                       f"{len(exp.output)} at byte {first}")
        if exp.inflate_to is not None:
            try:
                back = zlib.decompress(bytes(got), exp.inflate_wbits)
            except zlib.error as err:
                self.error(f"{exp.describe()}: Python's zlib cannot inflate the output: {err}")
                return
            if back != exp.inflate_to:
                self.error(f"{exp.describe()}: Python's zlib inflates the output to "
                           f"{len(back)} bytes that are not the source")

    def _partial(self, exp, rec):
        """A job ended early (AmpPartial): its counts, checksum and bytes against the
        model's whole-job answer."""
        dst = exp.dst_addr
        got = bytes(self.env.host.read(dst, min(rec["produced"], exp.dst_cap)))
        gjob = getattr(exp.job, "guard", None)
        runs = gjob.err_writes if gjob is not None else []

        def skipped(i):
            return any(lo <= dst + i < hi for lo, hi in runs)
        self.checked += 1
        for text in exp.partial.problems(rec, got, skipped):
            self.error(f"{exp.describe()}: {text}")

    def _end_stamp(self, exp, txn):
        """The end stamp (the record's command handshake) comes after the job's last data
        write response."""
        last = self.last_b.get(exp.cmpl_addr)
        off = self.env.stamp_offset
        if last is None or off is None:
            return
        end = int.from_bytes(txn.data()[28:32], "little")
        near = txn.aw_cycle - off[0]
        full = near - (near & 0xFFFFFFFF) + end
        if full > near + (1 << 31):
            full -= 1 << 32
        if full + off[1] < last:
            self.error(f"{exp.describe()}: end_stamp {end} is cycle {full + off[1]} or earlier,"
                       f" before the last data write response at {last}")

    def check_phase(self):
        self._take_expects()
        for text in self.errors[:20]:
            self.logger.error(text)
