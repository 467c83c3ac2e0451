"""Hash-table contents through the debug window (WIN_HASH) while halted at a job boundary,
against the reference model's hash table of the job's input (doc/units/match_search_lane.rst,
"Debug window"; doc/compressed_output.rst, "Hash table")."""

import random

import pyuvm

from ampmodel.tokenizer import LEVEL_DEFAULT, LEVEL_FAST, hash_table
from tc_dbg_base import RESP_OKAY, RESP_SLVERR, AmpDbgTest

# Word 0 of a row: the row's epoch, its slot 1 valid field, row current, the table's epoch.
EPOCH_MASK = 0x7F
SLOT1_FIELD_BIT = 8
CURRENT_BIT = 16
TABLE_EPOCH_SHIFT = 24
WORD0_DEFINED = EPOCH_MASK | 1 << SLOT1_FIELD_BIT | 1 << CURRENT_BIT \
    | EPOCH_MASK << TABLE_EPOCH_SHIFT
# First word of a slot: valid in bit 31, the position in bits 19:0.
SLOT_VALID = 1 << 31
POS_MASK = (1 << 20) - 1
# Rows the model leaves empty that are read too (their words 0, 1 and slot 1's first word).
EMPTY_ROWS = 48
# Written rows whose unused words (after slot 1) are read too.
REST_ROWS = 8
# Input bytes of each job, in lane windows: 32 windows of 8 bytes (server), 64 of 4 (bring-up).
INPUT_BYTES = 256
# Jobs: (name, level, seed); each job's input is different.
JOBS = (("fast", LEVEL_FAST, 11), ("default", LEVEL_DEFAULT, 12))
LEVEL_NAMES = {LEVEL_FAST: "fast", LEVEL_DEFAULT: "default"}


def win_hash_input(size: int, seed: int) -> bytes:
    """Text of a few repeated words (buckets with both slots valid), a run of one byte (every
    position of a window in one bucket: shared reads), random bytes (bank conflicts) and a
    repeat of the first part."""
    rng = random.Random(seed)
    words = [b"hash ", b"bank ", b"row ", b"slot ", b"epoch ", b"window "]
    data = bytearray()
    while len(data) < size // 2:
        data += rng.choice(words)
    data += bytes([rng.randrange(256)]) * 37
    data += rng.randbytes(size // 4)
    data += data[:size - len(data) - 3]
    return bytes(data[:size - 3]) + b"end"


@pyuvm.test()
class TcDbgWinHash(AmpDbgTest):
    """For each job of JOBS (one lane, huff fixed, raw, prime 0; a level-fast then a
    level-default input): the job runs, HALT_JOB is set and the block halts at WHERE_JOB, and
    WIN_HASH is read. The model's table of the input (ampmodel.tokenizer.hash_table) names
    the buckets the segment wrote; the lane whose row of the model's newest insertion reads
    current with that position is the job's lane (which lane takes a job is not specified),
    and on it:

    * every row the model wrote reads current (word 0 bit 16, row epoch equal to the table's
      epoch, not 0), its slot 1 valid field equal to the model's, slot 0 valid with the
      model's position and the ``W + 1`` bytes of the input from it (0x00 at or past the
      end), slot 1 likewise or not valid (its byte words are then not read), and on the
      first REST_ROWS rows the rest of the row's words 0;
    * EMPTY_ROWS rows the model left empty, and the previous job's rows that this job did not
      write, read not current with both slots not valid;
    * the table's epoch is one value over every row; bits of word 0 outside its fields are 0.

    On the first job every other lane, idle since reset, reads that row not current. The
    last word of the target answers OKAY and the word after it SLVERR; after HALT_NONE a read
    answers SLVERR. The outputs are checked by the scoreboards."""

    def layout(self):
        cfg = self.env.cfg
        self.slot_bytes = cfg.W + 1
        self.slot_words = 1 + (self.slot_bytes + 3) // 4
        self.row_words = 16 if cfg.W == 8 else 8
        self.rows = cfg.HE // cfg.NB
        self.words = cfg.NB * self.rows * self.row_words
        self.sel = None

    def addr(self, bucket: int, word: int) -> int:
        cfg = self.env.cfg
        bank = bucket % cfg.NB
        row = bucket // cfg.NB
        return (bank * self.rows + row) * self.row_words + word

    async def read(self, lane: int, addr: int) -> int:
        value, resp = await self.win_read("WIN_HASH", lane, addr, select=self.sel != lane)
        self.sel = lane
        if resp != RESP_OKAY:
            self.fail(f"WIN_HASH lane {lane} word {addr} answered {resp} while halted")
        return value

    def slot_expect(self, data: bytes, pos: int) -> list:
        """(value, mask) of a valid slot's words: header, then its bytes four to a word."""
        raw = data[pos:pos + self.slot_bytes].ljust(self.slot_bytes, b"\0")
        out = [(SLOT_VALID | pos, SLOT_VALID | POS_MASK)]
        for k in range(0, self.slot_bytes, 4):
            chunk = raw[k:k + 4]
            out.append((int.from_bytes(chunk, "little"), (1 << (8 * len(chunk))) - 1))
        return out

    def row_expect(self, data: bytes, slots) -> list:
        """(value, mask) of words 1 to RW-1 of a current row with slot positions ``slots``."""
        out = []
        for pos in slots:
            if pos >= 0:
                out += self.slot_expect(data, pos)
            else:
                out += [(0, SLOT_VALID)] + [(0, 0)] * (self.slot_words - 1)
        out += [(0, 0xFFFFFFFF)] * (self.row_words - 1 - len(out))
        return out

    def check_word0(self, what: str, value: int, current: bool, epochs: set):
        row_epoch = value & EPOCH_MASK
        table_epoch = value >> TABLE_EPOCH_SHIFT & EPOCH_MASK
        epochs.add(table_epoch)
        flag = bool(value >> CURRENT_BIT & 1)
        if value & ~WORD0_DEFINED & 0xFFFFFFFF:
            self.fail(f"{what}: word 0 0x{value:08x} has bits set outside its fields")
        if flag != (row_epoch == table_epoch and row_epoch != 0):
            self.fail(f"{what}: word 0 0x{value:08x}: current {int(flag)} against row epoch "
                      f"{row_epoch} and table epoch {table_epoch}")
        if flag != current:
            self.fail(f"{what}: word 0 0x{value:08x} reads current {int(flag)}, the model's "
                      f"row is {'written' if current else 'empty'}")

    async def check_lane(self, name: str, lane: int, data: bytes, table: dict, empty):
        epochs = set()
        bad = []
        rest_rows = REST_ROWS
        for bucket, slots in table.items():
            rest_rows -= 1
            where = f"job {name} lane {lane} bucket {bucket}"
            word0 = await self.read(lane, self.addr(bucket, 0))
            self.check_word0(where, word0, True, epochs)
            if bool(word0 >> SLOT1_FIELD_BIT & 1) != (slots[1] >= 0):
                self.fail(f"{where}: slot 1 valid field {word0 >> SLOT1_FIELD_BIT & 1}, "
                          f"model slot 1 {'valid' if slots[1] >= 0 else 'empty'}")
            for word, (value, mask) in enumerate(self.row_expect(data, slots), start=1):
                rest = word >= 1 + 2 * self.slot_words
                if not mask or (rest and rest_rows <= 0):
                    continue
                got = await self.read(lane, self.addr(bucket, word))
                if got & mask != value & mask:
                    bad.append((bucket, word, hex(got), hex(value), hex(mask)))
        slot1 = 1 + self.slot_words
        for bucket in empty:
            where = f"job {name} lane {lane} empty bucket {bucket}"
            self.check_word0(where, await self.read(lane, self.addr(bucket, 0)), False,
                             epochs)
            for word in (1, slot1):
                got = await self.read(lane, self.addr(bucket, word))
                if got & SLOT_VALID:
                    bad.append((bucket, word, hex(got), "not valid", hex(SLOT_VALID)))
        if bad:
            self.fail(f"job {name} lane {lane}: {len(bad)} words differ from the model, first "
                      f"{bad[:4]} (bucket, word, read, model, mask)")
        if len(epochs) != 1 or 0 in epochs:
            self.fail(f"job {name} lane {lane}: table epochs read {sorted(epochs)} (one value, "
                      f"not 0)")
        rows = len(table) + len(empty)
        self.logger.info(f"WIN_HASH job {name}: lane {lane}, {len(table)} written and "
                         f"{len(empty)} empty rows checked ({rows} rows), "
                         f"{sum(s[1] >= 0 for s in table.values())} with both slots valid")

    async def find_lane(self, name: str, table: dict, first: bool):
        """The lane whose row of the model's newest insertion is current with its position."""
        bucket, slots = max(table.items(), key=lambda item: item[1][0])
        found = []
        for lane in range(self.env.cfg.num_cmp_lanes):
            word0 = await self.read(lane, self.addr(bucket, 0))
            word1 = await self.read(lane, self.addr(bucket, 1))
            current = bool(word0 >> CURRENT_BIT & 1)
            if current and word1 & (SLOT_VALID | POS_MASK) == SLOT_VALID | slots[0]:
                found.append(lane)
            elif first and current:
                self.fail(f"job {name}: lane {lane}, idle since reset, reads bucket {bucket} "
                          f"current (word 0 0x{word0:08x})")
        if len(found) != 1:
            self.fail(f"job {name}: lanes {found} hold bucket {bucket} with position "
                      f"{slots[0]} (want exactly one)")
            return None
        return found[0]

    async def body(self):
        self.errors = []
        cfg = self.env.cfg
        self.layout()
        rng = random.Random(self.params.seed)
        await self.setup([0], ring_log2=3)
        size = INPUT_BYTES
        previous = {}
        for index, (name, level, seed) in enumerate(JOBS):
            data = win_hash_input(size, seed)
            table = hash_table(data, cfg, level=level)
            job = self.compress_job(f"win_hash_{name}", 0, data, huff="fixed",
                                    level=LEVEL_NAMES[level])
            await self.run_jobs([job])
            await self.set_halt("HALT_JOB")
            if not await self.wait_halted("WHERE_JOB", f"HALT_JOB after job {name}"):
                break
            self.sel = None
            lane = await self.find_lane(name, table, index == 0)
            if lane is not None:
                unused = [b for b in range(cfg.HE) if b not in table]
                empty = rng.sample(unused, EMPTY_ROWS)
                empty += [b for b in previous if b not in table and b not in empty]
                await self.check_lane(name, lane, data, table, empty)
                _, resp = await self.win_read("WIN_HASH", lane, self.words - 1)
                self.expect_eq(f"WIN_HASH word {self.words - 1} (the last)", resp, RESP_OKAY)
                _, resp = await self.win_read("WIN_HASH", lane, self.words, select=False)
                self.expect_eq(f"WIN_HASH word {self.words} (past the end)", resp,
                               RESP_SLVERR)
                self.sel = None
            previous = table
            await self.set_halt("HALT_NONE")
        _, resp = await self.win_read("WIN_HASH", 0, 0)
        self.expect_eq("WIN_HASH read after HALT_NONE", resp, RESP_SLVERR)
        self.finish()
