"""Driver of the lane's segment command and input byte stream."""


from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_analysis_port, uvm_driver

from unit_clock import cycle


class MlDriver(uvm_driver):
    """Per segment: offers the command until the lane takes it (the lane takes one only when
    idle), then the input, W bytes a beat, ``user`` = 1 on beats that start in the priming
    bytes, ``last`` on the final beat. Idle cycles are left before a beat with the item's
    ``gap`` chance. Each item is written to ``ap`` once its command is taken, before any of its
    tokens can leave the lane."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.width = ConfigDB().get(self, "", "W")
        self.rng = ConfigDB().get(self, "", "RNG")

    def idle_inputs(self):
        dut = self.dut
        dut.seg_valid_i.value = 0
        dut.seg_level_i.value = 0
        dut.seg_prime_len_i.value = 0
        dut.seg_len_i.value = 0
        dut.strm_valid_i.value = 0
        dut.strm_data_i.value = 0
        dut.strm_bytes_i.value = 0
        dut.strm_last_i.value = 0
        dut.strm_user_i.value = 0

    def beats(self, item):
        """(data, bytes, last, user) of every beat of the item's input."""
        w = self.width
        buf = item.buf
        n = len(buf)
        out = []
        starts = list(range(0, n, w))
        for i, s in enumerate(starts):
            chunk = buf[s:s + w]
            last = i == len(starts) - 1 and not (item.zero_tail and len(chunk) == w)
            out.append((int.from_bytes(chunk, "little"), len(chunk), last, int(s < item.prime)))
        if not out or not out[-1][2]:
            out.append((0, 0, True, int(n < item.prime)))
        return out

    async def run_phase(self):
        dut = self.dut
        clk = dut.clk_i
        self.idle_inputs()
        while True:
            item = await self.seq_item_port.get_next_item()
            dut.seg_level_i.value = item.level
            dut.seg_prime_len_i.value = item.prime
            dut.seg_len_i.value = len(item.buf) - item.prime
            dut.seg_valid_i.value = 1
            while True:
                await RisingEdge(clk)
                if dut.seg_ready_o.value:
                    break
            dut.seg_valid_i.value = 0
            item.seg_cycle = cycle()
            self.ap.write(item)
            for data, nbytes, last, user in self.beats(item):
                while item.gap and self.rng.random() < item.gap:
                    dut.strm_valid_i.value = 0
                    await RisingEdge(clk)
                dut.strm_data_i.value = data
                dut.strm_bytes_i.value = nbytes
                dut.strm_last_i.value = int(last)
                dut.strm_user_i.value = user
                dut.strm_valid_i.value = 1
                while True:
                    await RisingEdge(clk)
                    if dut.strm_ready_o.value:
                        break
                item.accept_cycles.append(cycle())
            dut.strm_valid_i.value = 0
            dut.strm_last_i.value = 0
            self.seq_item_port.item_done()
