"""Scoreboard of the lane: each segment's tokens and bank drops against the reference model."""

from pyuvm import ConfigDB, uvm_component, uvm_tlm_analysis_fifo

from ampmodel.tokenizer import tokenize_segment

MAX_REPORTED = 5


class MlScoreboard(uvm_component):
    """Takes the driven segments (``exp_fifo``) and the collected results (``act_fifo``) in
    order. The expected tokens and bank-drop count come from the model's tokenizer for the
    same bytes, priming length, level and configuration. Compares token for token, the
    drop_count_o sum and the change of bank_drops_o. ``errors`` holds every mismatch;
    ``checked`` counts segments compared; ``results`` keeps (item, expected, observed)."""

    def build_phase(self):
        self.exp_fifo = uvm_tlm_analysis_fifo("exp_fifo", self)
        self.act_fifo = uvm_tlm_analysis_fifo("act_fifo", self)
        self.errors = []
        self.checked = 0
        self.tokens = 0
        self.results = []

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
        if act["drop_sum"] != exp_drops or act["drop_counter"] != exp_drops:
            self.errors.append(
                f"{item}: bank drops expected {exp_drops}, drop_count_o sum "
                f"{act['drop_sum']}, bank_drops_o change {act['drop_counter']}")

    async def run_phase(self):
        while True:
            item = await self.exp_fifo.get()
            act = await self.act_fifo.get()
            self.compare(item, act)
