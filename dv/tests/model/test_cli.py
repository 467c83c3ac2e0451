"""The command line: compress and decompress files and print the completion fields."""

import subprocess
import sys
import zlib
from pathlib import Path

from casefiles import case

MODEL = Path(__file__).resolve().parents[2] / "model"


def run_cli(args, cwd):
    return subprocess.run([sys.executable, "-m", "ampmodel", *args], cwd=MODEL,
                          capture_output=True, text=True, timeout=120)


def test_compress_and_decompress(tmp_path):
    src = tmp_path / "in.txt"
    src.write_bytes(case("text100000.txt")[:30000])
    gz = tmp_path / "out.gz"
    res = run_cli(["compress", "--fmt", "gzip", "--level", "fast", "--huff", "fixed", "--lanes",
                   "1", "--prime", "0", str(src), str(gz)], tmp_path)
    assert res.returncode == 0, res.stderr
    assert "err_code         0x00 NONE" in res.stdout
    assert "consumed         30000" in res.stdout
    assert "bank_drops=" in res.stdout and "tokens=" in res.stdout
    assert zlib.decompress(gz.read_bytes(), 31) == src.read_bytes()

    zfile = tmp_path / "out.z"
    res = run_cli(["compress", "--fmt", "zlib", "--level", "default", "--huff", "stored",
                   "--lanes", "0", "--prime", "4096", "--config", "bringup", str(src),
                   str(zfile)], tmp_path)
    assert res.returncode == 0, res.stderr
    back = tmp_path / "back.bin"
    res = run_cli(["decompress", "--fmt", "zlib", str(zfile), str(back)], tmp_path)
    assert res.returncode == 0, res.stderr
    assert back.read_bytes() == src.read_bytes()
    assert f"produced         {len(src.read_bytes())}" in res.stdout


def test_decompress_error_exit(tmp_path):
    bad = tmp_path / "bad.raw"
    bad.write_bytes(b"\x07")
    res = run_cli(["decompress", "--fmt", "raw", str(bad), str(tmp_path / "o")], tmp_path)
    assert res.returncode == 1
    assert "0x26 BLOCK_TYPE" in res.stdout
