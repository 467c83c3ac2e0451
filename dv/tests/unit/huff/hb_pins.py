"""The harness's flat lane-packed signals, shared by the per-lane drivers and monitors."""

from ampmodel.huffman import HIST_BINS

FREQ_W = 15
CODE_W = 15
LEN_W = 4
COST_W = 32
BYTES_W = 32


class HbPins:
    """Keeps every lane's input values and writes each packed input vector whole, so that
    lanes driven by separate coroutines in one cycle never overwrite each other's slices.
    Reads slice the packed outputs per lane."""

    def __init__(self, dut, lanes, k):
        self.dut = dut
        self.lanes = lanes
        self.k = k
        self.beats = -(-HIST_BINS // k)
        self.state = {name: [0] * lanes for name in
                      ("valid", "freq", "last", "mode", "first", "bytes", "ready")}

    SIGNALS = {"valid": ("hist_valid_i", 1), "freq": ("hist_freq_i", None),
               "last": ("hist_last_i", 1), "mode": ("hist_mode_i", 8),
               "first": ("hist_blk_first_i", 1), "bytes": ("hist_blk_bytes_i", BYTES_W),
               "ready": ("htab_ready_i", 1)}

    def set(self, lane, **values):
        """Set lane ``lane``'s inputs; only the vectors whose value changes are written."""
        for name, value in values.items():
            if self.state[name][lane] != value:
                self.state[name][lane] = value
                self._write(name)

    def _write(self, name):
        signal, width = self.SIGNALS[name]
        width = width or self.k * FREQ_W
        word = 0
        for lane, value in enumerate(self.state[name]):
            word |= (value & ((1 << width) - 1)) << (lane * width)
        getattr(self.dut, signal).value = word

    def flush(self):
        """Write every input vector (after reset of the simulation's random state)."""
        for name in self.SIGNALS:
            self._write(name)

    def freq_word(self, freqs, beat):
        """The packed ``freq`` of beat ``beat`` of a histogram (bins past 315 zero)."""
        word = 0
        for i in range(self.k):
            b = beat * self.k + i
            if b < HIST_BINS:
                word |= freqs[b] << (i * FREQ_W)
        return word

    @staticmethod
    def _bits(handle, lane, width):
        return (int(handle.value) >> (lane * width)) & ((1 << width) - 1)

    def hist_ready(self, lane):
        return self._bits(self.dut.hist_ready_o, lane, 1)

    def htab_valid(self, lane):
        return self._bits(self.dut.htab_valid_o, lane, 1)

    def htab_beat(self, lane):
        """The payload of lane ``lane``'s result port as a dict of every field."""
        dut = self.dut
        k = self.k
        rev = self._bits(dut.htab_code_rev_o, lane, k * CODE_W)
        lens = self._bits(dut.htab_code_len_o, lane, k * LEN_W)
        return {
            "kind": self._bits(dut.htab_kind_o, lane, 2),
            "choice": self._bits(dut.htab_choice_o, lane, 8),
            "cost": self._bits(dut.htab_cost_o, lane, COST_W),
            "code_rev": [(rev >> (i * CODE_W)) & ((1 << CODE_W) - 1) for i in range(k)],
            "code_len": [(lens >> (i * LEN_W)) & ((1 << LEN_W) - 1) for i in range(k)],
            "hdr_bits": self._bits(dut.htab_hdr_bits_o, lane, 32),
            "hdr_nbits": self._bits(dut.htab_hdr_nbits_o, lane, 6),
            "last": self._bits(dut.htab_last_o, lane, 1),
        }
