"""Inflate-lane test: cycles of each dynamic block's header and table build."""

import pyuvm

from inf_cases import many_block_streams
from inf_test_base import InfBaseTest


@pyuvm.test()
class InfTablesTest(InfBaseTest):
    """Streams of many dynamic blocks (many_block_streams()), checked as in every lane test.
    For each dynamic block, the cycles from the input position at its header's first bit to
    the decode loop's start: header fields, code-length code, code lengths and table fill.
    Figures inf_dyn_header_cycles_worst_<configuration> and _mean_ (no target in the
    specification)."""

    def jobs(self):
        return many_block_streams()

    def final_checks(self):
        per_block = [(job.name, k, c) for job in self.done_jobs for k, c in job.header_cycles]
        if self.unsupported:
            return []
        want = sum(1 for job in self.done_jobs for t, _ in job.blocks if t == 2)
        if len(per_block) != want:
            return [f"{len(per_block)} dynamic blocks timed, {want} in the streams"]
        for job in self.done_jobs:
            cyc = [c for _, c in job.header_cycles]
            self.logger.info(f"{job.name}: {len(job.stream)} B in, {len(job.output)} B out, "
                             f"{job.cycles} cycles; {len(cyc)} dynamic blocks, header and "
                             f"table cycles {cyc}")
        cycles = [c for _, _, c in per_block]
        worst = max(cycles)
        mean = round(sum(cycles) / len(cycles), 1)
        where = max(per_block, key=lambda x: x[2])
        name = self.cfg.name
        note = (f"inflate-lane unit test, {len(cycles)} dynamic blocks of zlib streams "
                f"(level 6 and 9, text-and-binary mix, text, literal-heavy data), from the "
                f"header's first bit to the decode start (make test)")
        self.figures.write(f"inf_dyn_header_cycles_worst_{name}", worst, "cycles",
                           note=f"{note}; worst in {where[0]} block {where[1]}")
        self.figures.write(f"inf_dyn_header_cycles_mean_{name}", mean, "cycles", note=note)
        return []
