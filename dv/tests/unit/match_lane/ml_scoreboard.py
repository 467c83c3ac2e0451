"""Scoreboard of the lane: each segment's tokens and bank drops against the reference model."""

from pyuvm import ConfigDB, uvm_component, uvm_tlm_analysis_fifo

from ampmodel.tokenizer import tokenize_segment

MAX_REPORTED = 5


class MlScoreboard(uvm_component):
    """Takes the driven segments (``exp_fifo``) and the collected results (``act_fifo``) in
    order. The expected tokens and bank-drop count come from the model's tokenizer for the
    same bytes, priming length, level and configuration. Compares token for token, the
    drop_count_o sum and the change of bank_drops_o. ``errors`` holds every mismatch;
    ``checked`` counts segments compared; ``results`` keeps (item, expected, observed).

    The drop outputs carry no segment tag, and a lane that takes the next segment while the
    last one drains counts drops of two segments in the same cycles. So ``check_drops`` (the
    base test calls it at the end) gives each drop counted by drop_count_o (the monitor's
    ``drop_log`` of cycles and counts) to a segment whose span holds its cycle, from the
    cycle its command was accepted to the cycle of its last token beat, the earliest such
    segment that still lacks drops first; every segment must get exactly the model's count,
    and no drop may be left. Where segments do not overlap this is the count per segment;
    ``shared_drops`` counts the drops in cycles that two or more spans hold."""

    def build_phase(self):
        self.exp_fifo = uvm_tlm_analysis_fifo("exp_fifo", self)
        self.act_fifo = uvm_tlm_analysis_fifo("act_fifo", self)
        self.errors = []
        self.checked = 0
        self.tokens = 0
        self.results = []
        self.drop_expect = []  # (item, expected drops, span start, span end)
        self.drop_log = []  # (cycle, count), the monitor's (MlEnv connects it)
        self.shared_drops = 0

    def connect_phase(self):
        self.config = ConfigDB().get(self, "", "CONFIG")

    @staticmethod
    def expected(item, config):
        tok_len, tok_val, stats = tokenize_segment(item.buf, item.prime, item.level, config)
        toks = [(1, ln, v) if ln else (0, v, 0) for ln, v in zip(tok_len, tok_val)]
        return toks, stats["bank_drops"]

    def compare(self, item, act):
        exp_toks, exp_drops = self.expected(item, self.config)
        got = act["tokens"]
        self.results.append((item, exp_toks, act))
        self.checked += 1
        self.tokens += len(exp_toks)
        if got != exp_toks:
            first = next((i for i in range(min(len(got), len(exp_toks)))
                          if got[i] != exp_toks[i]), min(len(got), len(exp_toks)))
            pos = item.prime + sum(t[1] if t[0] else 1 for t in exp_toks[:first])
            self.errors.append(
                f"{item}: tokens differ at token {first} (position {pos}; expected "
                f"{len(exp_toks)} tokens, got {len(got)}): expected "
                f"{exp_toks[first:first + 4]}, got {got[first:first + 4]}")
        if act["drop_sum"] != act["drop_counter"]:
            self.errors.append(
                f"{item}: drop_count_o sum {act['drop_sum']} and bank_drops_o change "
                f"{act['drop_counter']} differ over the same cycles")
        self.drop_expect.append((item, exp_drops, item.seg_cycle, act["last_cycle"]))

    def check_drops(self):
        """Gives the logged drops to the segments' spans (class text); appends to ``errors``."""
        segs = self.drop_expect
        need = [exp for _item, exp, _start, _end in segs]
        first = 0  # first segment that may still take a drop
        for cyc, count in self.drop_log:
            while first < len(segs) and segs[first][3] < cyc:
                first += 1
            holders = []
            for i in range(first, len(segs)):
                if segs[i][2] > cyc:
                    break  # later segments start later still
                if cyc <= segs[i][3]:
                    holders.append(i)
            if len(holders) > 1:
                self.shared_drops += count
            for i in holders:
                take = min(count, need[i])
                need[i] -= take
                count -= take
            if count:
                where = str(segs[holders[0]][0]) if holders else "no segment's span"
                self.errors.append(f"cycle {cyc}: {count} bank drops more than the model "
                                   f"gives ({where})")
        for (item, exp, start, end), left in zip(segs, need):
            if left:
                self.errors.append(f"{item}: bank drops expected {exp}, {exp - left} counted "
                                   f"in its cycles {start} to {end}")

    async def run_phase(self):
        while True:
            item = await self.exp_fifo.get()
            act = await self.act_fifo.get()
            self.compare(item, act)
