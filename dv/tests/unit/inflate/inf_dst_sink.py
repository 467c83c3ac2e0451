"""Destination of the inflate-lane bench: the write-DMA side of the lane's requester port."""

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_component

from unit_clock import cycle

ERR_OUT_OVERFLOW = 0x19


class InfDstSink(uvm_component):
    """Takes each write command and its data beats (``dat_ready`` low with chance ``stall``),
    keeps the bytes up to the command's capacity and drops the rest, as the write DMA does,
    and reports done a few cycles after the last beat: the bytes written, and OUT_OVERFLOW
    when bytes were dropped. ``writes`` holds (capacity, bytes kept, bytes offered) per
    command; ``errors`` every beat of the wrong form (a beat before the last with fewer than
    DataW/8 bytes, data without a command)."""

    stall = 0.0
    done_delay = 3

    def build_phase(self):
        self.writes = []
        self.errors = []

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.rng = ConfigDB().get(self, "", "RNG")
        self.bus_bytes = ConfigDB().get(self, "", "BUS_BYTES")

    async def run_phase(self):
        dut = self.dut
        clk = dut.clk_i
        dut.wr_cmd_ready_i.value = 1
        dut.wr_dat_ready_i.value = 1
        dut.wr_done_valid_i.value = 0
        dut.wr_done_err_i.value = 0
        dut.wr_done_bytes_i.value = 0
        cmds = []
        data = None
        done_at = []  # (cycle, err, bytes)
        while True:
            await RisingEdge(clk)
            now = cycle()
            if not int(dut.rst_ni.value):
                cmds, data, done_at = [], None, []
                dut.wr_done_valid_i.value = 0
                continue
            if int(dut.wr_done_valid_i.value) and int(dut.wr_done_ready_o.value):
                done_at.pop(0)
            if int(dut.wr_cmd_valid_o.value) and int(dut.wr_cmd_ready_i.value):
                cmds.append(int(dut.wr_cmd_cap_o.value))
            if int(dut.wr_dat_valid_o.value) and int(dut.wr_dat_ready_i.value):
                if not cmds:
                    self.errors.append(f"cycle {now}: write data with no command")
                else:
                    if data is None:
                        data = bytearray()
                    n = int(dut.wr_dat_bytes_o.value)
                    last = int(dut.wr_dat_last_o.value)
                    if n > self.bus_bytes or (not last and n != self.bus_bytes):
                        self.errors.append(f"cycle {now}: write beat of {n} bytes, last {last}")
                    raw = int(dut.wr_dat_data_o.value).to_bytes(self.bus_bytes, "little")
                    data += raw[:n]
                    if last:
                        cap = cmds.pop(0)
                        kept = bytes(data[:cap])
                        self.writes.append((cap, kept, len(data)))
                        err = ERR_OUT_OVERFLOW if len(data) > cap else 0
                        done_at.append((now + self.done_delay, err, len(kept)))
                        data = None
            show = bool(done_at) and done_at[0][0] <= now
            if show:
                dut.wr_done_err_i.value = done_at[0][1]
                dut.wr_done_bytes_i.value = done_at[0][2]
            dut.wr_done_valid_i.value = int(show)
            dut.wr_dat_ready_i.value = int(not (self.stall and self.rng.random() < self.stall))
