"""One decompress job of the inflate-lane bench and its expected result."""

import zlib

import gen_inf_cases
from ampmodel.inflate import inflate
from ampmodel.records import Format

FMT_CODES = {"raw": Format.RAW, "zlib": Format.ZLIB, "gzip": Format.GZIP}
RESULT_FIELDS = ("err_code", "consumed", "produced", "checksum", "err_bit_offset")


class InfJob:
    """A stream (one entry of a gen_inf_cases set) with the model's result and the blocks'
    types and header offsets; ``data`` is the original of a valid stream (checked here to be
    the model's and Python zlib's output)."""

    def __init__(self, item: dict, dst_cap: int = None):
        self.name = item["name"]
        self.fmt = item["fmt"]
        self.stream = item["stream"]
        self.data = item["data"]
        self.dynamic = item["dynamic"]
        out_len = len(self.data) if self.data is not None else 1 << 20
        self.dst_cap = item.get("dst_cap", dst_cap if dst_cap is not None else out_len)
        self.model = inflate(self.stream, FMT_CODES[self.fmt], self.dst_cap)
        self.blocks = gen_inf_cases.block_layout(self.stream, self.fmt)
        if self.data is not None:
            if self.model["err_code"] or self.model["output"] != self.data:
                raise AssertionError(f"{self.name}: the model does not inflate the stream to "
                                     f"its original")
            if zlib.decompress(self.stream, gen_inf_cases.WBITS[self.fmt]) != self.data:
                raise AssertionError(f"{self.name}: Python's zlib does not inflate the stream "
                                     f"to its original")
        self.result = None
        self.output = None
        self.cycles = None
        self.header_cycles = []  # (block index, cycles) of each dynamic block

    def expected(self) -> dict:
        return {k: self.model[k] for k in RESULT_FIELDS}
