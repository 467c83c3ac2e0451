"""Token-stream sink and monitor of the lane: drives tok.ready, collects each segment's tokens."""

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component

from amp_tok import TOK_W, decode_tok
from unit_clock import cycle


class MlTokMonitor(uvm_component):
    """Each cycle out of reset: takes a beat when tok.valid and tok.ready, then sets tok.ready
    for the next cycle (low with chance ``stall``, from ConfigDB "TOK_STALL"). Nothing is
    sampled before the first cycle with rst_ni low, nor in any cycle with rst_ni low (the
    outputs start from random state). Checks each beat's form (count at most W, no empty beat
    but the last, in_bytes = sum of token lengths, literals with distance 0, payload held while
    valid and not ready), sums drop_count_o and logs each cycle with drops in ``drop_log``
    (cycle, count). At a beat with ``last`` it writes the segment's result (tokens, drop sums,
    cycles) to ``ap``. ``errors`` holds every protocol fault."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.errors = []
        self.segments = 0
        self.drop_log = []

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.width = ConfigDB().get(self, "", "W")
        self.rng = ConfigDB().get(self, "", "RNG")
        self.stall = ConfigDB().get(self, "", "TOK_STALL")

    def error(self, text):
        self.errors.append(f"cycle {cycle()}: {text}")

    async def run_phase(self):
        dut = self.dut
        clk = dut.clk_i
        w = self.width
        dut.tok_ready_i.value = 1
        ready = 1
        toks = []
        beats = []
        drops = 0
        drops_at_start = None
        held = None
        seen_reset = False
        while True:
            await RisingEdge(clk)
            if not int(dut.rst_ni.value):
                seen_reset = True
                toks = []
                beats = []
                drops = 0
                drops_at_start = None
                del self.drop_log[:]
                held = None
                ready = 1
                dut.tok_ready_i.value = ready
                continue
            if not seen_reset:
                continue
            if drops_at_start is None:
                drops_at_start = int(dut.bank_drops_o.value)
            dropped = int(dut.drop_count_o.value)
            if dropped:
                drops += dropped
                self.drop_log.append((cycle(), dropped))
            valid = int(dut.tok_valid_o.value)
            if valid:
                payload = (int(dut.tok_data_o.value), int(dut.tok_count_o.value),
                           int(dut.tok_in_bytes_o.value), int(dut.tok_last_o.value))
                if held is not None and payload != held:
                    self.error(f"token beat changed while valid and not ready: {held} -> "
                               f"{payload}")
            elif held is not None:
                self.error("tok.valid fell before tok.ready")
            held = None
            if valid and ready:
                data, count, in_bytes, last = payload
                if count > w:
                    self.error(f"beat with {count} tokens (W = {w})")
                if count == 0 and not last:
                    self.error("beat with no token that is not the last")
                beat = [decode_tok(data >> (i * TOK_W)) for i in range(min(count, w))]
                covered = sum(t[1] if t[0] else 1 for t in beat)
                if covered != in_bytes:
                    self.error(f"in_bytes {in_bytes}, tokens cover {covered}: {beat}")
                for t in beat:
                    if not t[0] and (t[2] != 0 or t[1] > 255):
                        self.error(f"literal token with distance {t[2]}, value {t[1]}")
                toks.extend(beat)
                beats.append((cycle(), count))
                if last:
                    now_drops = int(dut.bank_drops_o.value)
                    self.ap.write({"tokens": toks, "drop_sum": drops,
                                   "drop_counter": (now_drops - drops_at_start) & 0xFFFFFFFF,
                                   "beats": beats, "last_cycle": cycle()})
                    self.segments += 1
                    toks = []
                    beats = []
                    drops = 0
                    drops_at_start = now_drops
            elif valid:
                held = payload
            ready = 0 if (self.stall and self.rng.random() < self.stall) else 1
            dut.tok_ready_i.value = ready
