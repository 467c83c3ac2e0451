"""Scoreboard of the read DMA: each requester's beats against its requested ranges."""

from pyuvm import ConfigDB, uvm_component

from rd_item import KIND_ABORT, KIND_RANGE

BEAT = 0
ABORT = 1
REQ = 2
MAX_REPORTED = 8


class RdScoreboard(uvm_component):
    """After the run, replays per requester its requests, aborts and taken beats in cycle
    order (in one cycle: beats first, then the abort, then a new request). Expected beats of
    a range come from the memory image (``RdMemImage``): ``DB`` bytes a beat from the range's
    first byte, ``rsp_bytes`` = DB but on the last beat (the rest), ``rsp_last`` on it,
    ``rsp_err`` = 0. A range whose beats include an error beat (the first, in address order,
    at input beat ``j``) delivers its first ``j`` beats (``j - 1`` when the range starts
    unaligned: the realigner's held beat is discarded) and then one beat with
    ``rsp_err`` = the RRESP, ``rsp_last`` = 1 and ``rsp_bytes`` = 0; the range ends there. An
    abort cancels every range of the requester not ended; no beat may arrive for a cancelled
    range or when no range is open. ``errors`` lists every mismatch; ``ranges`` and ``beats``
    count what was checked, ``err_ranges`` the ranges that ended with an error."""

    def build_phase(self):
        self.errors = []
        self.ranges = 0
        self.beats = 0
        self.err_ranges = 0
        self.aborted = 0

    mem = None  # RdMemImage, set by the test before the run

    def connect_phase(self):
        cfg = ConfigDB().get(self, "", "CONFIG")
        self.db = cfg.axi_data_w // 8

    def error(self, req, text):
        self.errors.append(f"requester {req}: {text}")

    def check(self, req, items, beats):
        events = []
        for item in items:
            if item.cycle is None:
                continue
            rank = ABORT if item.kind == KIND_ABORT else REQ
            if item.kind in (KIND_ABORT, KIND_RANGE):
                events.append((item.cycle, rank, item))
        for beat in beats:
            events.append((beat[0], BEAT, beat))
        events.sort(key=lambda e: (e[0], e[1]))
        pending = []
        got = 0  # beats taken of pending[0]
        for cyc, rank, ev in events:
            if rank == REQ:
                pending.append(ev)
                continue
            if rank == ABORT:
                self.aborted += len(pending)
                pending = []
                got = 0
                continue
            if not pending:
                self.error(req, f"cycle {cyc}: beat {ev[1:]} with no range open")
                continue
            rng = pending[0]
            if self._beat(req, cyc, rng, got, ev):
                pending.pop(0)
                got = 0
                self.ranges += 1
            else:
                got += 1
            self.beats += 1
        if pending:
            self.error(req, f"{len(pending)} ranges not ended; first {pending[0]} after {got} "
                       f"beats")

    def _beat(self, req, cyc, rng, got, beat):
        """Checks one beat of range ``rng`` (``got`` beats before it); True when it ends it."""
        db = self.db
        _cyc, data, nbytes, last, err = beat
        where = f"cycle {cyc}: {rng}, beat {got}"
        fail = self.mem.first_error(rng.addr, rng.length)
        good = None
        if fail is not None:
            j, resp = fail
            good = j if rng.addr % db == 0 else max(j - 1, 0)
        if got == good:
            if (err, last, nbytes) != (fail[1], 1, 0):
                self.error(req, f"{where}: expected the error beat (rsp_err {fail[1]}, last, 0 "
                           f"bytes), got err {err} last {last} bytes {nbytes}")
            self.err_ranges += 1
            return True
        if err:
            self.error(req, f"{where}: rsp_err {err} on a beat that should carry data")
            return bool(last)
        offset = got * db
        want = min(db, rng.length - offset)
        is_last = offset + want == rng.length
        if nbytes != want or last != int(is_last):
            self.error(req, f"{where}: rsp_bytes {nbytes} last {last}, expected {want} and "
                       f"{int(is_last)}")
        exp = self.mem.read(rng.addr + offset, want)
        act = (data & ((1 << (8 * want)) - 1)).to_bytes(want, "little") if want > 0 else b""
        if act != exp:
            diff = next(k for k in range(want) if act[k] != exp[k])
            self.error(req, f"{where}: data differ from byte {diff}: expected "
                       f"{exp[diff:diff + 8].hex()}, got {act[diff:diff + 8].hex()}")
        return bool(last)
