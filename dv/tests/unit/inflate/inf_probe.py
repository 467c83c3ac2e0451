"""Block-layer timing of the inflate lane from the harness's probes."""

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_component

from unit_clock import cycle


class InfProbe(uvm_component):
    """Records, out of reset, the cycles at which the input buffer's absolute bit position
    takes each new value (``positions``: list of (cycle, bit position)) and the cycles of the
    decode loop's start pulses (``dec_starts``). ``clear()`` starts a new job's record."""

    def build_phase(self):
        self.clear()

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")

    def clear(self):
        self.positions = []
        self.dec_starts = []
        self.last = None  # the next cycle records the position as it is

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                self.last = None
                continue
            pos = int(dut.probe_bit_pos_o.value)
            if pos != self.last:
                self.positions.append((cycle(), pos))
                self.last = pos
            if int(dut.probe_dec_start_o.value):
                self.dec_starts.append(cycle())

    def header_cycles(self, start_bit: int, after: int) -> tuple:
        """(t0, t1) of one block: t0 the first cycle at or after ``after`` at which the bit
        position is ``start_bit`` (the block header), t1 the first decode start after t0.
        None where not found."""
        t0 = None
        for i, (cyc, pos) in enumerate(self.positions):
            end = self.positions[i + 1][0] if i + 1 < len(self.positions) else None
            if pos == start_bit and (end is None or end > after):
                t0 = max(cyc, after)
                break
        if t0 is None:
            return None, None
        t1 = next((c for c in self.dec_starts if c >= t0), None)
        return t0, t1
