"""Scoreboard of completion records and MSI writes."""

from pyuvm import ConfigDB, uvm_get_port, uvm_scoreboard, uvm_tlm_analysis_fifo

from ampmodel.records import CMPL_BYTES, ErrCode, unpack_cmpl


class AmpCmplScoreboard(uvm_scoreboard):
    """Checks every completion record against the model's fields, the per-queue order of the
    records (descriptor order), the start/end stamps, and the MSI that follows a record.

    Records are matched by cmpl_addr. A record with no expectation, a second record for one
    job, a record out of its queue's order, or an MSI that is not the queue's address and data
    or comes before its record's write response is an error. ``outstanding`` counts the jobs
    still waiting for their record (and MSI).
    """

    def build_phase(self):
        self.exp_fifo = uvm_tlm_analysis_fifo("exp_fifo", self)
        self.wr_fifo = uvm_tlm_analysis_fifo("wr_fifo", self)
        self.exp_get = uvm_get_port("exp_get", self)
        self.wr_get = uvm_get_port("wr_get", self)
        self.by_addr = {}
        self.queue_pending = {}
        self.msi_wait = {}
        self.errors = []
        self.records = []
        self.outstanding = 0
        self.expects = []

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
            self.expects.append(exp)
            if exp.record is None:
                continue
            self.by_addr[exp.cmpl_addr] = exp
            self.queue_pending.setdefault(exp.queue, []).append(exp)
            self.outstanding += 1

    def flush(self):
        """Forget every expectation (after a reset, the jobs in flight are abandoned)."""
        self._take_expects()
        self.by_addr.clear()
        self.queue_pending.clear()
        self.msi_wait.clear()
        self.outstanding = 0

    def drop(self, exp):
        """Stop waiting for one job (a descriptor that an abort skipped, or that cannot
        report)."""
        self._take_expects()
        pending = self.queue_pending.get(exp.queue, [])
        if exp in pending:
            pending.remove(exp)
            self.by_addr.pop(exp.cmpl_addr, None)
            self.outstanding -= 1
            exp.done.set()

    async def run_phase(self):
        while True:
            txn = await self.wr_get.get()
            self._take_expects()
            if txn.kind == "cmpl":
                self._record(txn)
            elif txn.kind == "msi":
                self._msi(txn)

    def _record(self, txn):
        span = txn.byte_span()
        if span is None:
            self.error(f"completion-region write with no strobes: {txn}")
            return
        addr = span[0]
        exp = self.by_addr.get(addr)
        if exp is None:
            self.error(f"completion record at 0x{addr:x} that no job expects: {txn}")
            return
        data = txn.data()
        if span[1] - span[0] != CMPL_BYTES or len(data) != CMPL_BYTES:
            self.error(f"completion record of {len(data)} bytes for {exp.describe()}: {txn}")
            return
        if txn.bresp:
            # A record write that fails is not a completion; the queue takes a fault.
            exp.observed = unpack_cmpl(data)
            exp.record_txn = txn
            return
        if exp.observed is not None:
            self.error(f"second completion record for {exp.describe()}")
            return
        rec = unpack_cmpl(data)
        exp.observed = rec
        exp.record_txn = txn
        self.records.append(exp)
        pending = self.queue_pending.get(exp.queue, [])
        if pending and pending[0] is not exp:
            self.error(f"queue {exp.queue}: record of descriptor #{exp.qseq} written when "
                       f"#{pending[0].qseq} was next (per-queue order)")
        if exp in pending:
            pending.remove(exp)
        for key in exp.fields:
            if rec[key] != exp.record[key]:
                self.error(f"{exp.describe()}: completion {key} = {self._fmt(key, rec[key])},"
                           f" model {self._fmt(key, exp.record[key])}")
        if (rec["end_stamp"] - rec["start_stamp"]) & 0xFFFFFFFF > 1 << 31:
            self.error(f"{exp.describe()}: end_stamp {rec['end_stamp']} before start_stamp "
                       f"{rec['start_stamp']}")
        self._stamps(exp, rec, txn)
        if exp.msi is None:
            self._finish(exp)
        else:
            self.msi_wait.setdefault(exp.queue, []).append(exp)

    def _stamps(self, exp, rec, txn):
        """The stamps against the testbench's cycles: the start stamp names a cycle between
        the oldest open doorbell of the queue and the response of the job's own doorbell
        write; the end stamp (the record's command handshake) is not after the record's AW.
        The block's counter is 32 bits wide in the record; the offset range comes from
        AmpEnv.calibrate_stamps."""
        off = self.env.stamp_offset
        if off is None:
            self.error(f"{exp.describe()}: record stamps cannot be checked: the cycle counter "
                       f"was not calibrated")
            return
        lo, hi = off
        start = self._unwrap(rec["start_stamp"], txn.aw_cycle - lo)
        end = self._unwrap(rec["end_stamp"], txn.aw_cycle - lo)
        if exp.doorbell_done is not None and start + lo > exp.doorbell_done:
            self.error(f"{exp.describe()}: start_stamp {rec['start_stamp']} is cycle "
                       f"{start + lo} or later, after the doorbell write's response at "
                       f"{exp.doorbell_done}")
        if exp.stamp_floor is not None and start + hi < exp.stamp_floor:
            self.error(f"{exp.describe()}: start_stamp {rec['start_stamp']} is cycle "
                       f"{start + hi} or earlier, before the doorbell at {exp.stamp_floor}")
        if end + lo > txn.aw_cycle:
            self.error(f"{exp.describe()}: end_stamp {rec['end_stamp']} is cycle {end + lo} "
                       f"or later, after the record's AW at {txn.aw_cycle}")
        exp.stamp_cycles = (start + lo, start + hi, end + lo, end + hi)

    @staticmethod
    def _unwrap(stamp: int, near: int) -> int:
        """The full counter value whose low 32 bits are ``stamp``, nearest ``near``."""
        base = near - (near & 0xFFFFFFFF)
        best = base + stamp
        for cand in (best - (1 << 32), best + (1 << 32)):
            if abs(cand - near) < abs(best - near):
                best = cand
        return best

    @staticmethod
    def _fmt(key, value):
        if key == "err_code":
            name = ErrCode(value).name if value in ErrCode._value2member_map_ else "?"
            return f"0x{value:02x} {name}"
        if key == "checksum":
            return f"0x{value:08x}"
        return str(value)

    def _msi(self, txn):
        span = txn.byte_span()
        match = None
        for queue, waiting in self.msi_wait.items():
            if waiting and waiting[0].msi[0] == (span[0] if span else -1):
                match = waiting
                break
        if match is None:
            self.error(f"MSI write that no completion asked for: {txn}")
            return
        exp = match.pop(0)
        data = txn.data()
        want = exp.msi[1].to_bytes(4, "little")
        if data != want or span[1] - span[0] != 4:
            self.error(f"{exp.describe()}: MSI wrote {data.hex()} at 0x{span[0]:x}, "
                       f"want {want.hex()}")
        if txn.aw_cycle <= exp.record_txn.b_cycle:
            self.error(f"{exp.describe()}: MSI AW at cycle {txn.aw_cycle} before the record's "
                       f"write response at {exp.record_txn.b_cycle}")
        exp.msi_txn = txn
        self._finish(exp)

    def _finish(self, exp):
        self.outstanding -= 1
        self.env.job_finished(exp)
        exp.done.set()

    def check_phase(self):
        self._take_expects()
        for text in self.errors[:20]:
            self.logger.error(text)
