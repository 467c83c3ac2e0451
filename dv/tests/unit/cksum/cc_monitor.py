"""Monitor of the combine unit: request and result handshakes and their timing rules."""

from cocotb.triggers import FallingEdge, ReadOnly
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component

from unit_clock import cycle

LATENCY = 65  # request taken in cycle t: res_valid_o high from t + 65 (the unit page)


class CcMonitor(uvm_component):
    """Samples the ports every cycle (after the falling edge's inputs have settled) and
    checks doc/units/checksum.rst, "Handshake and latency": ``req_ready_o`` low from the
    cycle after a take until the cycle after its result is taken (then high, unless
    ``clear_i`` is high in that cycle), one combine in flight,
    ``res_valid_o`` first high exactly LATENCY cycles after the take and held with stable
    values until taken, nothing after a ``clear_i`` (idle in the next cycle, a request offered
    with it not taken). Each taken result is written to ``ap`` as (request fields, CRC,
    Adler-32, take cycle, result cycle)."""

    def build_phase(self):
        self.pins = ConfigDB().get(self, "", "PINS")
        self.ap = uvm_analysis_port("ap", self)
        self.errors = []
        self.taken = 0
        self.results = 0

    def error(self, text: str):
        self.errors.append(f"cycle {cycle()}: {text}")
        self.logger.error(self.errors[-1])

    async def run_phase(self):
        pins = self.pins
        pending = None  # (request fields, take cycle)
        held = None  # result values while res_valid_o is high and not taken
        after_result = False
        after_clear = False
        while True:
            await FallingEdge(pins.clk)
            await ReadOnly()
            if not int(pins.rst_n.value):
                pending, held, after_result, after_clear = None, None, False, False
                continue
            now = cycle()
            clear = int(pins.clear.value)
            req_v = int(pins.req_valid.value)
            req_r = int(pins.req_ready.value)
            res_v = int(pins.res_valid.value)
            res_r = int(pins.res_ready.value)
            if after_clear and (res_v or not req_r):
                self.error(f"not idle the cycle after clear_i (req_ready {req_r}, res_valid "
                           f"{res_v})")
            # In a cycle with clear_i no request is taken whatever req_ready_o shows, so the
            # unit may hold it low then.
            if after_result and not req_r and not clear:
                self.error("req_ready_o low in the cycle after a result was taken")
            if pending is not None and req_r:
                self.error("req_ready_o high while a combine is in progress or held")
            if res_v:
                vals = (int(pins.res_crc.value), int(pins.res_adler.value))
                if pending is None:
                    self.error("res_valid_o high with no request taken")
                elif held is None:
                    if now - pending[1] != LATENCY:
                        self.error(f"result valid {now - pending[1]} cycles after the request "
                                   f"was taken, not {LATENCY}")
                    held = vals
                elif vals != held:
                    self.error(f"result changed while held: {held} -> {vals}")
            elif held is not None and not clear:
                self.error("res_valid_o dropped before the result was taken")
            elif pending is not None and now - pending[1] > LATENCY and not clear:
                self.error(f"no result {now - pending[1]} cycles after the request")
            after_result = False
            after_clear = bool(clear)
            if clear:
                pending, held = None, None
                continue
            if res_v and res_r and pending is not None:
                self.results += 1
                self.ap.write((pending[0], held[0], held[1], pending[1], now))
                pending, held = None, None
                after_result = True
            if req_v and req_r:
                fields = tuple(int(s.value) for s in (pins.req_crc_a, pins.req_adler_a,
                                                      pins.req_crc_b, pins.req_adler_b,
                                                      pins.req_len_b))
                pending = (fields, now)
                self.taken += 1
