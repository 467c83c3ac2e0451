"""Compress files that a user names: AMP_CMP_FILES lists them (separated by the path
separator), each run in the server configuration with gzip, fixed Huffman, level fast and
lanes = 1. Without AMP_CMP_FILES the generated text case of gen_cases.py, written into
$AMP_BUILD/cases, is the file."""

import os
import subprocess
import sys
from pathlib import Path

import pytest

import amp_sim

FILES = [f for f in os.environ.get("AMP_CMP_FILES", "").split(os.pathsep) if f]


def _default_file() -> Path:
    cases = amp_sim.build_root() / "cases"
    path = cases / "text100000.txt"
    if not path.is_file():
        subprocess.run([sys.executable, str(amp_sim.CASES_DIR / "gen_cases.py"), str(cases)],
                       check=True, stdout=subprocess.DEVNULL)
    return path


@pytest.mark.parametrize("index", range(max(1, len(FILES))))
def test_top_compress_file(top_build, index):
    path = Path(FILES[index]) if FILES else _default_file()
    if not path.is_file():
        raise AssertionError(f"AMP_CMP_FILES names {path}, which is not a file")
    jobs = [{"input": f"file:{path.resolve()}", "fmt": "gzip", "huff": "fixed",
             "level": "fast"}]
    amp_sim.run(top_build(0), "tc_cmp_jobs", "TcCmpJobs", {"config": 0, "jobs": jobs},
                seed=92 + index, name=f"cmp_file_{index}_{path.name}")
