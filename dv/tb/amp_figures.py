"""Measured figures: one JSON line per figure in $AMP_BUILD/figures/<name>.jsonl."""

import json
import time
from pathlib import Path


class AmpFigures:
    """Writes a measured figure (name, value, unit, target, met, note) for report_figures.py.

    ``better`` says which way the target goes: "low" (a latency: met when value <= target) or
    "high" (a rate: met when value >= target); a figure with no target is informative."""

    def __init__(self, build_dir: str):
        self.dir = Path(build_dir) / "figures"

    def write(self, name: str, value, unit: str, target=None, better: str = "low",
              note: str = "") -> dict:
        if target is None:
            met = None
        elif better == "low":
            met = value <= target
        else:
            met = value >= target
        fig = {"name": name, "value": value, "unit": unit, "target": target, "met": met,
               "better": better, "note": note, "time": time.time()}
        self.dir.mkdir(parents=True, exist_ok=True)
        with open(self.dir / f"{name}.jsonl", "a", encoding="utf-8") as handle:
            handle.write(json.dumps(fig) + "\n")
        state = "no target" if met is None else ("met" if met else "missed")
        target_txt = "" if target is None else f" (target {target} {unit}: {state})"
        print(f"FIGURE {name}: {value} {unit}{target_txt} {note}")
        return fig
