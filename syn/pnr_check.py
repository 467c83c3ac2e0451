#!/usr/bin/env python3
"""Sign-off check of `make pnr`: for each unit laid out by the stock flow, no router DRC
violation and no negative setup or hold slack (the flow itself stops on an unrouted net).

Reads the flow's metric files (logs/asap7/<design>/base/*.json) under BUILD/<unit>_c<config>
that the run started at the unit's stamp (BUILD/<unit>_c<config>/pnr_start, written by
syn/Makefile's pnr target) wrote, none older, and prints a line a unit: cells, area (um2),
utilisation, router DRC count, worst setup and hold slack (the flow's finish metrics, the
worst over its corners: setup at the slow corner WC, hold at the fast corner BC, as the
finish report's paths show), and the wall time of the run's steps (the sum of their "Elapsed
time" lines). A unit with no stamp fails, as does a missing metric.

usage: pnr_check.py BUILD CONFIG UNIT [UNIT ...]
"""

import json
import re
import sys
from pathlib import Path


STAMP = "pnr_start"


def run_files(work: Path, nick: str, pattern: str) -> list:
    """Files of the flow's log folder matching ``pattern`` written since the run's stamp
    (none when there is no stamp)."""
    stamp = work / STAMP
    if not stamp.exists():
        return []
    start = stamp.stat().st_mtime_ns
    return [path for path in sorted((work / "logs" / "asap7" / nick / "base").glob(pattern))
            if path.stat().st_mtime_ns >= start]


def unit_metrics(work: Path, nick: str) -> dict:
    merged = {}
    for path in run_files(work, nick, "*.json"):
        merged.update(json.loads(path.read_text()))
    return merged


def wall_minutes(work: Path, nick: str):
    """Sum of the run's step times, from the "Elapsed time: [h:]m:s" lines of its logs."""
    total = 0.0
    for path in run_files(work, nick, "*.log"):
        for m in re.finditer(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec", path.read_text()):
            parts = [float(x) for x in m.group(1).split(":")]
            total += sum(v * 60 ** i for i, v in enumerate(reversed(parts)))
    return total / 60 if total else None


def worst(metrics: dict, prefix: str):
    values = [v for k, v in metrics.items() if k.startswith(prefix) and
              isinstance(v, (int, float))]
    return min(values) if values else None


def main(argv) -> int:
    build, config, units = Path(argv[1]), argv[2], argv[3:]
    failed = 0
    print(f"{'unit':24} {'cells':>8} {'um2':>9} {'util':>6} {'DRC':>4} {'setup ps':>9} "
          f"{'hold ps':>8} {'minutes':>8}  result")
    for unit in units:
        nick = f"{unit}_c{config}"
        stamped = (build / nick / STAMP).exists()
        metrics = unit_metrics(build / nick, nick)
        drc = metrics.get("detailedroute__route__drc_errors")
        setup = worst(metrics, "finish__timing__setup__ws")
        hold = worst(metrics, "finish__timing__hold__ws")
        cells = metrics.get("finish__design__instance__count__stdcell")
        area = metrics.get("finish__design__instance__area")
        util = metrics.get("finish__design__instance__utilization")
        minutes = wall_minutes(build / nick, nick)
        missing = [name for name, v in (("DRC", drc), ("setup", setup), ("hold", hold))
                   if v is None]
        ok = not missing and drc == 0 and setup >= 0 and hold >= 0
        failed += not ok
        if not stamped:
            note = f"FAIL: no {STAMP} stamp (no run of syn/Makefile's pnr)"
        elif missing:
            note = "FAIL: no metric " + ", ".join(missing) + " from this run"
        else:
            note = "pass" if ok else "FAIL"
        fmt = lambda v, f: "-" if v is None else format(v, f)  # noqa: E731
        print(f"{unit:24} {fmt(cells, ',d'):>8} {fmt(area, ',.0f'):>9} {fmt(util, '.1%'):>6} "
              f"{str(drc):>4} {fmt(setup, '.1f'):>9} {fmt(hold, '.1f'):>8} "
              f"{fmt(minutes, '.0f'):>8}  {note}")
    print(f"pnr: {len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
