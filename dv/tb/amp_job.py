"""One job as the driver posts it: a descriptor, its source bytes and how to check it."""

from pyuvm import uvm_sequence_item

from ampmodel.records import FLAG_IRQ, Format, Huff, Level, Opcode

OPS = {"nop": Opcode.NOP, "compress": Opcode.COMPRESS, "decompress": Opcode.DECOMPRESS}
FORMATS = {"raw": Format.RAW, "zlib": Format.ZLIB, "gzip": Format.GZIP, "zstd": Format.ZSTD,
           "lz4": Format.LZ4}
LEVELS = {"fast": Level.FAST, "default": Level.DEFAULT}
HUFFS = {"stored": Huff.STORED, "fixed": Huff.FIXED, "dynamic": Huff.DYNAMIC, "auto": Huff.AUTO}


class AmpJob(uvm_sequence_item):
    """A descriptor to post on ``queue``.

    ``desc`` holds descriptor fields (doc/descriptors.rst); the driver fills src_addr, dst_addr,
    cmpl_addr, src_len and job_id unless they are given. ``src`` is the source. ``check`` is
    "full" (every completion field and the output against the model) or "status" (status,
    err_code, queue, job_id and flags only: for jobs whose counts depend on timing, such as AXI
    errors and aborts). ``expect_err`` overrides the model's error code, with
    ``expect_offset`` as its err_bit_offset (default 0). After the driver has taken the item,
    ``expect`` is its AmpExpect.
    """

    def __init__(self, name="job", op="nop", queue=0, src=b"", fmt="raw", level="fast",
                 huff="fixed", lanes=1, prime=0, dst_cap=None, irq=True, src_offset=0,
                 dst_offset=0, doorbell=True, check="full", expect_err=None, expect_offset=0,
                 **desc):
        super().__init__(name)
        self.queue = queue
        self.src = bytes(src)
        self.desc = {"opcode": OPS[op] if isinstance(op, str) else op}
        if self.desc["opcode"] in (Opcode.COMPRESS, Opcode.DECOMPRESS):
            self.desc["format"] = FORMATS[fmt] if isinstance(fmt, str) else fmt
        if self.desc["opcode"] == Opcode.COMPRESS:
            self.desc["level"] = LEVELS[level] if isinstance(level, str) else level
            self.desc["huff"] = HUFFS[huff] if isinstance(huff, str) else huff
            self.desc["lanes"] = lanes
            self.desc["prime_len"] = prime
        self.desc["flags"] = FLAG_IRQ if irq else 0
        self.desc.update(desc)
        self.dst_cap = dst_cap
        self.src_offset = src_offset
        self.dst_offset = dst_offset
        self.doorbell = doorbell
        self.check = check
        self.expect_err = expect_err
        self.expect_offset = expect_offset
        self.expect = None

    @property
    def opcode(self) -> int:
        return self.desc["opcode"]

    def __str__(self):
        fields = " ".join(f"{k}={v}" for k, v in self.desc.items() if k != "reserved")
        return f"job q{self.queue} {fields} src {len(self.src)} B"
