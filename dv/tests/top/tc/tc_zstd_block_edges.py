"""Zstandard decompress jobs at the frame layer's block-size and content-size corners, one
queue, each record and output checked against the rule's answer and the model's."""

import json
import random
from pathlib import Path

import pyuvm

from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob

BATCH = 6
RING_LOG2 = 4
RECORD_FIELDS = ("status", "err_code", "err_bit_offset", "consumed", "produced", "checksum")


@pyuvm.test()
class TcZstdBlockEdges(AmpBaseTest):
    """Posts the jobs of ``set_file`` (written by test_top_zstd_block_edges from
    gen_zstd_block_edges: ``name``, ``stream``, ``dst_cap``, ``expect``, the record fields by
    the rule of doc/descriptors.rst, section "Zstandard frames", and ``output``), all on one
    queue in descriptor order, ``BATCH`` at a time, at source and destination offsets of 0 to
    63 bytes; every error job is followed on the queue by a valid one.

    Each job is checked twice: by the scoreboards against the reference model (every record
    field, the output, the MSI, the order of records) and here against the rule's answer:
    status, err_code, err_bit_offset, consumed, produced, checksum, the destination's first
    ``produced`` bytes, and no byte written past them (AmpDstGuard). The rule's answers and
    the model's agree (gen_zstd_block_edges.check_job, before the run).

    ``accept`` (job name to a list of fields, "output" for the bytes) names known mismatches:
    the scoreboards leave those fields of those jobs to the check here, which writes every
    mismatch to ``result_file`` (JSON) and fails on any not accepted."""

    max_cycles = 2_000_000

    async def body(self):
        rng = random.Random(self.params.seed)
        host = self.env.host
        items = json.loads(Path(self.params.get("set_file")).read_text())
        if not items:
            raise AssertionError(f"{self.params.get('set_file')}: no jobs")
        accept = self.params.get("accept") or {}
        self.leave_to_check(accept)
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=RING_LOG2)
        guard = AmpDstGuard(host)
        mismatches = []
        done = 0
        for start in range(0, len(items), BATCH):
            chunk = items[start:start + BATCH]
            part = [AmpJob(item["name"], op="decompress", queue=queue, fmt="zstd",
                           src=bytes.fromhex(item["stream"]), dst_cap=item["dst_cap"],
                           src_offset=rng.randrange(64), dst_offset=rng.randrange(64))
                    for item in chunk]
            guard.watch(part)
            await self.post(part)
            await self.env.wait_jobs(part, max_cycles=500_000)
            for job, item in zip(part, chunk):
                found = self.check_job(job, item, guard)
                mismatches += found
                rec = job.expect.observed
                self.logger.info(f"{item['name']}: status {rec['status']}, err "
                                 f"0x{rec['err_code']:02x} at bit {rec['err_bit_offset']}, "
                                 f"consumed {rec['consumed']}, produced {rec['produced']}, "
                                 f"checksum 0x{rec['checksum']:08x}"
                                 + (f"; MISMATCH {found}" if found else ""))
            done += len(part)
        await self.check_ring_end(queue, done % (1 << RING_LOG2), done)
        result = self.params.get("result_file")
        if result:
            Path(result).write_text(json.dumps({"jobs": done, "mismatches": mismatches}))
        other = [m for m in mismatches if m["field"] not in accept.get(m["job"], ())]
        if other:
            raise AssertionError(f"{len(other)} mismatches with the rule: " + "; ".join(
                f"{m['job']}: {m['field']} {m['got']}, want {m['want']}" for m in other[:20]))

    def leave_to_check(self, accept: dict):
        """The scoreboards skip the accepted fields of the accepted jobs (the check here
        still reports them)."""
        if not accept:
            return
        predictor = self.env.predictor
        predict = predictor.predict

        def filtered(job, desc, queue_msi):
            exp = predict(job, desc, queue_msi)
            skip = accept.get(job.get_name(), ())
            if skip:
                exp.fields = tuple(f for f in exp.fields if f not in skip)
                if "output" in skip:
                    exp.output = None
            return exp

        predictor.predict = filtered

    def check_job(self, job, item: dict, guard) -> list:
        rec = job.expect.observed
        want = dict(item["expect"], err_code=int(ErrCode[item["expect"]["err_code"]]))
        found = [{"job": item["name"], "field": k, "got": rec[k], "want": want[k]}
                 for k in RECORD_FIELDS if rec[k] != want[k]]
        output = bytes.fromhex(item["output"])
        got = bytes(self.env.host.read(job.final_desc["dst_addr"],
                                       min(rec["produced"], item["dst_cap"])))
        if got != output:
            first = next((i for i, (a, b) in enumerate(zip(got, output)) if a != b),
                         min(len(got), len(output)))
            found.append({"job": item["name"], "field": "output",
                          "got": f"{len(got)} bytes, first difference at byte {first}",
                          "want": f"{len(output)} bytes"})
        for text in guard.check(job, want["produced"]):
            found.append({"job": item["name"], "field": "output", "got": text,
                          "want": "no write past the produced bytes"})
        return found
