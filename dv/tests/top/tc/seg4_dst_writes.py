"""Every data write into the destination region, with its AW cycle, for checks of where and when
a job writes (the four-lane tests, tc_seg4_*.py)."""

from amp_mem_alloc import AmpMemAlloc


class Seg4DstWrites:
    """Listens to the host memory's write bursts and keeps ``(aw_cycle, lo, hi)`` of each
    strobed run into the destination region (the AmpDstGuard keeps only the highest byte)."""

    def __init__(self, host):
        self.writes = []
        host.write_listeners.append(self._on_write)

    def _on_write(self, txn):
        if AmpMemAlloc.region_of(txn.addr) == "dst":
            for addr, chunk in txn.ops:
                self.writes.append((txn.aw_cycle, addr, addr + len(chunk)))

    @staticmethod
    def _bounds(job):
        desc = job.final_desc
        return desc["dst_addr"], desc["dst_addr"] + desc["dst_cap"]

    def after_record(self, job) -> list:
        """Writes into the job's ``[dst, dst + cap)`` with an AW after its record's AW."""
        lo, hi = self._bounds(job)
        end = job.expect.record_txn.aw_cycle
        return [f"{job.get_name()}: data write 0x{a:x}..0x{b:x} at cycle {cycle} into its "
                f"buffer after its record (AW at cycle {end})"
                for cycle, a, b in self.writes if cycle > end and a < hi and b > lo]

    def outside_while_running(self, job) -> list:
        """Writes between the job's doorbell and its record's AW that are not inside its
        ``[dst, dst + cap)``: valid only while no other job runs."""
        lo, hi = self._bounds(job)
        start = job.expect.doorbell_cycle
        end = job.expect.record_txn.aw_cycle
        return [f"{job.get_name()}: data write 0x{a:x}..0x{b:x} at cycle {cycle}, while it "
                f"ran alone, outside its [dst, dst + cap) 0x{lo:x}..0x{hi:x}"
                for cycle, a, b in self.writes
                if start <= cycle <= end and not (lo <= a and b <= hi)]
