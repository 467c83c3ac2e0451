#!/usr/bin/env python3
"""Sign-off check of `make pnr`: for each unit laid out by the stock flow, no router DRC
violation and no negative setup or hold slack (the flow itself stops on an unrouted net).

Reads the flow's metric files (logs/asap7/<design>/base/*.json) under BUILD/<unit>_c<config>.
A unit whose metrics are missing fails, as does a missing metric.

usage: pnr_check.py BUILD CONFIG UNIT [UNIT ...]
"""

import json
import sys
from pathlib import Path


def unit_metrics(work: Path, nick: str) -> dict:
    merged = {}
    for path in sorted((work / "logs" / "asap7" / nick / "base").glob("*.json")):
        merged.update(json.loads(path.read_text()))
    return merged


def worst(metrics: dict, prefix: str):
    values = [v for k, v in metrics.items() if k.startswith(prefix) and
              isinstance(v, (int, float))]
    return min(values) if values else None


def main(argv) -> int:
    build, config, units = Path(argv[1]), argv[2], argv[3:]
    failed = 0
    print(f"{'unit':28} {'DRC':>5} {'setup WS (ps)':>14} {'hold WS (ps)':>13}  result")
    for unit in units:
        nick = f"{unit}_c{config}"
        metrics = unit_metrics(build / nick, nick)
        drc = metrics.get("detailedroute__route__drc_errors")
        setup = worst(metrics, "finish__timing__setup__ws")
        hold = worst(metrics, "finish__timing__hold__ws")
        missing = [name for name, v in (("DRC", drc), ("setup", setup), ("hold", hold))
                   if v is None]
        ok = not missing and drc == 0 and setup >= 0 and hold >= 0
        failed += not ok
        note = "pass" if ok else ("FAIL: no metric " + ", ".join(missing) if missing else "FAIL")
        print(f"{unit:28} {str(drc):>5} {str(setup):>14} {str(hold):>13}  {note}")
    print(f"pnr: {len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
