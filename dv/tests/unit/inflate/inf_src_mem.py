"""Source memory of the inflate-lane bench: the read-DMA side of the lane's requester port."""

from collections import deque

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_component

from unit_clock import cycle


class InfSrcMem(uvm_component):
    """Serves each requested range from ``image`` (address -> bytes, set by the test; a range
    may start anywhere inside a stored region, as the lane's chunks of a source do): the
    first beat ``latency`` cycles after the request, then one beat a cycle, each beat held
    back with chance ``gap``. Beats carry DataW/8 bytes from the range's first byte, the last
    one the rest, with ``rsp_last``. An abort pulse drops the ranges in hand; ``idle`` is low
    while a range is queued or in flight. ``first_beat`` holds the cycle of each range's first
    beat handshake; ``errors`` every request that names no stored bytes."""

    latency = 4
    gap = 0.0

    def build_phase(self):
        self.image = {}
        self.errors = []
        self.first_beat = []
        self.requests = []

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.rng = ConfigDB().get(self, "", "RNG")
        self.bus_bytes = ConfigDB().get(self, "", "BUS_BYTES")

    def beats(self, addr, length):
        data = None
        for base, stored in self.image.items():
            if base <= addr and addr + length <= base + len(stored):
                data = stored[addr - base:]
                break
        if data is None:
            self.errors.append(f"cycle {cycle()}: read of {length} bytes at 0x{addr:x} that "
                               f"the test did not store")
            data = bytes(length)
        out = []
        for i in range(0, length, self.bus_bytes):
            chunk = data[i:min(i + self.bus_bytes, length)]
            out.append((int.from_bytes(chunk, "little"), len(chunk), i + self.bus_bytes >= length))
        return out

    async def run_phase(self):
        dut = self.dut
        clk = dut.clk_i
        dut.rd_req_ready_i.value = 1
        dut.rd_rsp_valid_i.value = 0
        dut.rd_rsp_data_i.value = 0
        dut.rd_rsp_bytes_i.value = 0
        dut.rd_rsp_last_i.value = 0
        dut.rd_rsp_err_i.value = 0
        dut.rd_idle_i.value = 1
        pending = deque()  # (ready cycle, beats)
        current = None
        started = False
        while True:
            await RisingEdge(clk)
            now = cycle()
            if not int(dut.rst_ni.value):
                pending.clear()
                current = None
                dut.rd_rsp_valid_i.value = 0
                dut.rd_idle_i.value = 1
                continue
            if current is not None and int(dut.rd_rsp_valid_i.value) and int(
                    dut.rd_rsp_ready_o.value):
                if not started:
                    self.first_beat.append(now)
                    started = True
                current.popleft()
                if not current:
                    current = None
            if int(dut.rd_abort_o.value):
                pending.clear()
                current = None
            if int(dut.rd_req_valid_o.value) and int(dut.rd_req_ready_i.value):
                addr = int(dut.rd_req_addr_o.value)
                length = int(dut.rd_req_len_o.value)
                self.requests.append((now, addr, length))
                pending.append((now + self.latency, deque(self.beats(addr, length))))
            if current is None and pending and pending[0][0] <= now:
                current = pending.popleft()[1]
                started = False
            show = current is not None and not (self.gap and self.rng.random() < self.gap)
            if show:
                data, nbytes, last = current[0]
                dut.rd_rsp_data_i.value = data
                dut.rd_rsp_bytes_i.value = nbytes
                dut.rd_rsp_last_i.value = int(last)
            dut.rd_rsp_valid_i.value = int(show)
            dut.rd_idle_i.value = int(current is None and not pending)
