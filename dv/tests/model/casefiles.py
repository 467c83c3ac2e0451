"""Test inputs: read from dv/tests/cases/ when the file is there, else generated once into the
build folder (``$AMP_BUILD/cases``, default ``build/cases`` at the repository root)."""

import os
from functools import lru_cache
from pathlib import Path

import gen_cases

CASES_DIR = Path(__file__).resolve().parents[1] / "cases"
REPO = Path(__file__).resolve().parents[3]
CASE_NAMES = tuple(gen_cases.CASES)


def build_dir() -> Path:
    return Path(os.environ.get("AMP_BUILD", REPO / "build")) / "cases"


@lru_cache(maxsize=None)
def case(name: str) -> bytes:
    """The bytes of a case file."""
    committed = CASES_DIR / name
    if committed.is_file():
        return committed.read_bytes()
    generated = build_dir() / name
    if generated.is_file():
        return generated.read_bytes()
    data = gen_cases.case_bytes(name)
    generated.parent.mkdir(parents=True, exist_ok=True)
    tmp = generated.with_suffix(generated.suffix + f".{os.getpid()}.tmp")
    tmp.write_bytes(data)
    tmp.replace(generated)
    return data
