"""Read-DMA rate against the testbench host memory (dv/tb/amp_host_mem.py): bytes per cycle
of a 512 KiB read by one requester (64 KiB in the bring-up configuration, whose eight reads in
flight make a long read slow to simulate) and of four requesters reading together, a figure
each."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
import pyuvm
from pyuvm import uvm_test

from amp_clocks import AmpClocks
from amp_figures import AmpFigures
from amp_host_mem import AmpHostMem
from ampmodel.config import get_config
from unit_clock import PERIOD_PS, run_with_watchdog
from unit_params import UnitParams

READ_BYTES = {0: 512 * 1024, 1: 64 * 1024}  # by configuration
SHARED_BYTES = {0: 128 * 1024, 1: 16 * 1024}  # four requesters together, by configuration
LATENCY = 200  # cycles from AR to the first R beat, the specification's figure condition
BASE = 0x0000_2000_0000
CYCLE_LIMIT = 200_000


@pyuvm.test()
class RrRateTest(uvm_test):
    """The host memory answers every read 200 cycles after its AR, with due bursts of
    different IDs returned in random order and at most the configuration's reads in flight.
    Requester 0 reads READ_BYTES from one request; then requesters 0 to 3 read a quarter of
    SHARED_BYTES each, at once. Every requester takes its data every cycle. Checks: the bytes
    returned are the memory's, in order; the memory saw no more bursts in flight than allowed
    and returned some bursts out of AR order (only possible while more bursts are due than the
    R channel sends, so it is counted over the whole test); the rate (bytes / cycles from the
    first request handshake to the last data beat) is written as a figure of the read DMA (no
    target: the AXI data width bounds it, 32 B/cycle in the server configuration)."""

    def build_phase(self):
        self.params = UnitParams(type(self).__name__)
        self.cfg = get_config(self.params.config)
        self.dut = cocotb.top
        self.figures = AmpFigures(self.params.build)
        self.db = self.cfg.axi_data_w // 8
        self.n = self.cfg.num_rd_requesters
        self.problems = []
        self.out_of_order = 0

    def _pack(self, values, width):
        out = 0
        for i, v in enumerate(values):
            out |= v << (i * width)
        return out

    async def read_all(self, ranges):
        """Requests ``ranges`` (requester -> (addr, length)) at once; returns the cycles from
        the first request taken to the last beat and each requester's bytes."""
        dut = self.dut
        got = {i: bytearray() for i in ranges}
        pending = set(ranges)
        done = set()
        valid = [0] * self.n
        addr = [0] * self.n
        length = [0] * self.n
        for i, (a, n) in ranges.items():
            valid[i], addr[i], length[i] = 1, a, n
        await FallingEdge(dut.clk_i)
        dut.req_addr_i.value = self._pack(addr, self.cfg.axi_addr_w)
        dut.req_len_i.value = self._pack(length, 32)
        dut.rsp_ready_i.value = (1 << self.n) - 1
        start = None
        bw = self.db.bit_length()
        while len(done) < len(ranges):
            dut.req_valid_i.value = self._pack(valid, 1)
            await ReadOnly()
            ready = int(dut.req_ready_o.value)
            for i in list(pending):
                if valid[i] and (ready >> i) & 1:
                    valid[i] = 0
                    pending.discard(i)
                    start = AmpClocks.cycle() if start is None else start
            rsp_valid = int(dut.rsp_valid_o.value)
            if rsp_valid:
                data = int(dut.rsp_data_o.value)
                nbytes = int(dut.rsp_bytes_o.value)
                last = int(dut.rsp_last_o.value)
                err = int(dut.rsp_err_o.value)
                for i in ranges:
                    if not (rsp_valid >> i) & 1:
                        continue
                    k = (nbytes >> (i * bw)) & ((1 << bw) - 1)
                    word = (data >> (i * self.cfg.axi_data_w)) & ((1 << self.cfg.axi_data_w) - 1)
                    got[i] += word.to_bytes(self.db, "little")[:k]
                    if (err >> (2 * i)) & 3:
                        self.problems.append(f"requester {i}: error response")
                    if (last >> i) & 1:
                        done.add(i)
            end = AmpClocks.cycle()
            await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0
        return end - start + 1, got

    async def measure(self, host, name, ranges):
        first_r = len(host.r_log)
        cycles, got = await self.read_all(ranges)
        total = sum(n for _, n in ranges.values())
        for i, (a, n) in ranges.items():
            if bytes(got[i]) != host.read(a, n):
                self.problems.append(f"{name}: requester {i} got {len(got[i])} bytes that are "
                                     f"not the memory's {n}")
        seqs = [seq for _, _, seq in host.r_log[first_r:]]
        out_of_order = sum(1 for a, b in zip(seqs, seqs[1:]) if b < a)
        rate = round(total / cycles, 3)
        self.out_of_order += out_of_order
        label = f"rdma_read_{round(total / 1024)}k_{name}_{self.cfg.name}"
        self.figures.write(label, rate, "B/cycle",
                           note=f"{total} B in {cycles} cycles, {LATENCY}-cycle reads, "
                                f"{host.max_reads} bursts in flight at most, bursts returned "
                                f"out of order ({out_of_order} of {len(seqs)} out of AR order);"
                                f" the {self.db}-byte data bus bounds it at {self.db} B/cycle")

    def make_host(self) -> AmpHostMem:
        """The host memory of the class text, holding READ_BYTES of random data at BASE."""
        dut = self.dut
        host = AmpHostMem(dut, dut.clk_i, dut.rst_ni, seed=self.params.seed, read_only=True)
        host.set_read_latency(LATENCY)
        host.set_read_reorder(True)
        host.set_max_reads(self.cfg.max_rd_outstanding)
        host.write(BASE, self.params.rng.randbytes(READ_BYTES[self.params.config]))
        return host

    async def body(self):
        host = self.make_host()
        size = READ_BYTES[self.params.config]
        await self.measure(host, "one_requester", {0: (BASE, size)})
        quarter = SHARED_BYTES[self.params.config] // 4
        lanes = min(4, self.n)
        await self.measure(host, "four_requesters",
                           {i: (BASE + i * quarter + 7 * i, quarter - 7 * i)
                            for i in range(lanes)})
        if not self.out_of_order:
            self.problems.append("the memory returned every burst in AR order")
        if host.max_reads_in_flight > self.cfg.max_rd_outstanding:
            self.problems.append(f"{host.max_reads_in_flight} bursts in flight, above "
                                 f"{self.cfg.max_rd_outstanding}")
        self.problems += host.violations

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        for sig in (dut.req_valid_i, dut.req_addr_i, dut.req_len_i, dut.rsp_ready_i,
                    dut.abort_i):
            sig.value = 0
        for name in ("arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready",
                     "rid", "rdata", "rresp", "rlast", "rvalid", "rready"):
            getattr(dut, f"ram_axi_{name}").value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 8)
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        finished, error = await run_with_watchdog(dut.clk_i, CYCLE_LIMIT, self.body)
        if error:
            self.problems.append(error)
        if not finished:
            self.problems.append(f"not finished in {CYCLE_LIMIT} cycles")
        self.drop_objection()

    def check_phase(self):
        if self.problems:
            raise AssertionError(f"{type(self).__name__}, {self.params}:\n"
                                 + "\n".join(str(p) for p in self.problems[:20]))
