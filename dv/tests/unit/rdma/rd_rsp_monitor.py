"""Response sink and monitor of one read requester."""

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_component

from unit_clock import cycle


class RdRspMonitor(uvm_component):
    """Requester ``index``: each cycle out of reset takes a beat when rsp_valid and rsp_ready,
    then sets rsp_ready for the next cycle: low while ``hold`` is set, else low with chance
    ``stall``. Records each taken beat as ``(cycle, data, bytes, last, err)`` in ``beats``,
    counts ranges ended (``last``) in ``ranges_done`` and error beats in ``err_beats``, and
    checks that a beat offered and not taken stays offered and unchanged (except in the cycle
    after an abort pulse, when the response register is cleared). ``errors`` holds every
    protocol fault."""

    index = 0

    def build_phase(self):
        self.beats = []
        self.errors = []
        self.ranges_done = 0
        self.err_beats = 0
        self.hold = False
        self.stall = 0.0

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.pins = ConfigDB().get(self, "", "PINS")
        self.rng = ConfigDB().get(self, "", "RNG")

    def error(self, text):
        self.errors.append(f"cycle {cycle()}: requester {self.index}: {text}")

    async def run_phase(self):
        i = self.index
        pins = self.pins
        dut = self.dut
        clk = dut.clk_i
        seen_reset = False
        held = None
        ready = 0
        while True:
            await RisingEdge(clk)
            if not int(dut.rst_ni.value):
                seen_reset = True
                held = None
                ready = 0
                pins.ready[i] = 0
                pins.flush()
                continue
            if not seen_reset:
                continue
            now = cycle()
            after_abort = pins.abort_cycle[i] in (now, now - 1)
            valid, data, nbytes, last, err = pins.response(i)
            payload = (data, nbytes, last, err)
            if held is not None and not after_abort:
                if not valid:
                    self.error("rsp_valid fell before rsp_ready")
                elif payload != held:
                    self.error(f"response changed while valid and not ready: {held} -> "
                               f"{payload}")
            held = None
            if valid and ready:
                self.beats.append((now, data, nbytes, last, err))
                if last:
                    self.ranges_done += 1
                if err:
                    self.err_beats += 1
            elif valid:
                held = payload
            if self.hold:
                ready = 0
            else:
                ready = 0 if (self.stall and self.rng.random() < self.stall) else 1
            pins.ready[i] = ready
            pins.flush()
