"""LZ4 block jobs whose source is a gather list: matches within and past the lane's 32 KiB of
history."""

import random

import pyuvm

import gen_lz4_cases as cases
from ampmodel.gather import gather_desc_fields, pack_gather_list
from ampmodel.records import FLAG_IRQ
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob

ENTRY_BYTES = 16


def gather_blocks() -> list:
    """(name, block, element count): the hand-made block whose match is at offset 32769 (past
    the history: LZ4_HISTORY), one whose offset is also past the output (LZ4_OFFSET), the
    block at offset 32768 (the history's last byte: decoded), and lz4.block of 20,000 bytes
    of text (offsets within the history)."""
    invalid = {c["name"]: c["block"] for c in cases.invalid_blocks()}
    valid = {name: block for name, block, _ in cases.valid_blocks()}
    text = cases.inputs("text", 20000, seed=57)
    return [("offset_32769", invalid["gather_offset_32769"], 2),
            ("offset_32768", valid["offset_32768"], 3),
            ("offset_past_output", invalid["gather_offset_past_output"], 2),
            ("text_20000", cases.package_block(text, "hc9"), 5)]


@pyuvm.test()
class TcLz4Gather(AmpBaseTest):
    """Decompress jobs of format 4 with flags.gather, one at a time on one queue, 20-cycle
    memory: each block of ``gather_blocks`` in elements cut at random bytes (a zero-length
    element among them when there are more than two), each at its own address, the list at
    any byte offset (the same block without gather, its match read back from the destination,
    is test_top_lz4's far set). Expected (doc/descriptors.rst, section "LZ4 blocks"): the
    model's record and output with the gather flag (``ampmodel.lz4``): a match reaching back
    more than 32 KiB ends a gather job with LZ4_HISTORY at its offset field before any byte
    of the match is written (the host-memory guard and AmpDstGuard: no byte past the
    produced ones written), an offset also past the output LZ4_OFFSET, and offsets within
    32 KiB decode."""

    max_cycles = 2_000_000

    async def body(self):
        self.rng = random.Random(self.params.seed)
        await self.setup([0], ring_log2=4)
        guard = AmpDstGuard(self.env.host)
        jobs = []
        for name, block, count in gather_blocks():
            job = self.gather_job(name, block, count)
            guard.watch([job])
            await self.post([job])
            await self.env.wait_jobs([job], max_cycles=600_000)
            jobs.append(job)
        for job in jobs:
            for text in guard.check(job):
                self.env.data_sb.error(text)
            rec = job.expect.observed
            self.logger.info(f"{job.get_name()}: {len(job.src)} B -> {rec['produced']} B, "
                             f"err 0x{rec['err_code']:02x} at bit {rec['err_bit_offset']}")

    def gather_job(self, name: str, block: bytes, count: int):
        env = self.env
        host = env.host
        cuts = sorted(self.rng.sample(range(1, len(block)), count - 1))
        bounds = [0] + cuts + [len(block)]
        pieces = [block[a:b] for a, b in zip(bounds, bounds[1:])]
        if count > 2:
            pieces.insert(1, b"")
        entries = []
        for piece in pieces:
            addr = env.alloc.alloc("src", max(1, len(piece)), 64, self.rng.randrange(64))
            host.write(addr, piece)
            entries.append((addr, len(piece)))
        list_addr = env.alloc.alloc("src", ENTRY_BYTES * len(entries), 64,
                                    self.rng.randrange(64))
        host.write(list_addr, pack_gather_list(entries))
        fields = gather_desc_fields(list_addr, entries, FLAG_IRQ, len(block))
        self.logger.info(f"{name}: {len(block)}-byte block in elements "
                         f"{[n for _, n in entries]}, list at 0x{list_addr:x}")
        return AmpJob(f"gather_{name}", op="decompress", queue=0, fmt="lz4", src=block,
                      dst_offset=self.rng.randrange(64), **fields)
