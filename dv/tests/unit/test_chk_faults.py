"""Planted-fault tests of checkers in dv/assertions (the bus protocol checkers, and the checkers
whose properties the SymbiYosys proofs also prove: round-robin arbiter, credit counter, read-DMA
ID rule): each fault of the harnesses in dv/tests/unit/chk breaks one rule and must make the
named assertion fire and stop the run; the legal traffic of each harness must run to its end
with no assertion."""

import fcntl
import os
import subprocess
from pathlib import Path

import pytest

import unit_sim

CHK_DIR = Path(__file__).resolve().parent / "chk"
RUN_TIMEOUT = 60
BUILD_TIMEOUT = 900

HARNESSES = {
    "tb_axi4_mgr_chk_fault": ("dv/assertions/amp_axi4_mgr_chk.sv", (0, 1), ()),
    "tb_axil_sub_chk_fault": ("dv/assertions/amp_axil_sub_chk.sv", (None,), ()),
    "tb_arb_rr_chk_fault": ("dv/assertions/amp_arb_rr_chk.sv", (None,),
                            ("rtl/common/amp_arb_rr.sv",)),
    "tb_credit_cnt_chk_fault": ("dv/assertions/amp_credit_cnt_chk.sv", (None,),
                                ("rtl/common/amp_credit_cnt.sv",)),
    "tb_rdma_id_chk_fault": ("dv/assertions/amp_rdma_id_chk.sv", (None,), ()),
}

AXI4_FAULTS = {
    "valid_in_reset": "IdleInReset_A",
    "ar_drop": "ArValidHeld_A",
    "ar_change": "ArStable_A",
    "ar_len9": "ArLen_A",
    "ar_4k": "Ar4k_A",
    "ar_wrap": "ArIncr_A",
    "ar_size": "ArSize_A",
    "ar_cache": "ArAttr_A",
    "rd_over": "RdOutstanding_A",
    "ar_id_busy": "ArIdFree_A",
    "r_stray": "RIdInFlight_A",
    "r_last_early": "RLastPlace_A",
    "r_last_missing": "RLastPlace_A",
    "r_change": "RStable_A",
    "aw_drop": "AwValidHeld_A",
    "aw_len9": "AwLen_A",
    "aw_4k": "Aw4k_A",
    "w_change": "WStable_A",
    "wlast_early": "WLastPlace_A",
    "wlast_missing": "WLastPlace_A",
    "w_beats": "WBeats_A",
    "wr_over": "WrOutstanding_A",
    "b_stray": "BIdInFlight_A",
}

ARB_FAULTS = {
    "sticky": "GrantModel_A",
    "two_hot": "GrantOneHot_A",
    "idx": "GrantIdx_A",
    "accept_idle": "AcceptWithGrant_A",
    "mask_frozen": "MaskModel_A",
    "fixed_prio": "GrantModel_A",
}

CREDIT_FAULTS = {
    "take_empty": "NoTakeEmpty_A",
    "give_full": "NoGiveFull_A",
    "avail": "Avail_A",
    "count": "CountModel_A",
}

RDMA_ID_FAULTS = {
    "busy_id": "AllocFree_A",
    "over_cap": "IdCap_A",
    "starve": "MinGranted_A",
    "above_first": "ShortFirst_A",
}

AXIL_FAULTS = {
    "valid_in_reset": "IdleInReset_A",
    "aw_drop": "AwValidHeld_A",
    "w_change": "WStable_A",
    "ar_change": "ArStable_A",
    "b_early": "BAfterRequest_A",
    "r_stray": "RAfterRequest_A",
    "two_reads": "OneRead_A",
    "two_writes": "OneWrite_A",
    "r_decerr": "RNoDecerr_A",
    "b_change": "BStable_A",
    "r_drop": "RValidHeld_A",
}


def build(harness: str, config) -> Path:
    """Verilator --binary build of one harness (assertions on), once per test run."""
    checker, _configs, extra = HARNESSES[harness]
    tag = "" if config is None else f"_cfg{config}"
    out = unit_sim.build_root() / f"chk_{harness}{tag}"
    out.mkdir(parents=True, exist_ok=True)
    exe = out / "obj" / f"V{harness}"
    run_id = os.environ.get("PYTEST_XDIST_TESTRUNUID", f"pid{os.getpid()}")
    stamp = out / "built.stamp"
    with open(out / "build.lock", "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == run_id and exe.is_file():
            return exe
        cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-j", str(unit_sim.BUILD_JOBS), "--top-module", harness,
               "-Mdir", str(out / "obj")]
        if config is not None:
            cmd.append(f"-GConfig={config}")
        cmd += [str(unit_sim.REPO / "rtl/pkg/amp_cfg_pkg.sv")]
        cmd += [str(unit_sim.REPO / path) for path in extra]
        cmd += [str(unit_sim.REPO / checker), str(CHK_DIR / f"{harness}.sv")]
        res = subprocess.run(cmd, capture_output=True, text=True, timeout=BUILD_TIMEOUT,
                             check=False)
        (out / "build.log").write_text(res.stdout + res.stderr)
        assert res.returncode == 0 and exe.is_file(), \
            f"build of {harness} failed (log {out / 'build.log'}):\n{res.stderr[-2000:]}"
        stamp.write_text(run_id)
    return exe


def run(exe: Path, fault: str):
    res = subprocess.run([str(exe), f"+fault={fault}"], capture_output=True, text=True,
                         timeout=RUN_TIMEOUT, check=False)
    return res.returncode, res.stdout + res.stderr


def cases():
    out = []
    for harness, faults in (("tb_axi4_mgr_chk_fault", AXI4_FAULTS),
                            ("tb_axil_sub_chk_fault", AXIL_FAULTS),
                            ("tb_arb_rr_chk_fault", ARB_FAULTS),
                            ("tb_credit_cnt_chk_fault", CREDIT_FAULTS),
                            ("tb_rdma_id_chk_fault", RDMA_ID_FAULTS)):
        for config in HARNESSES[harness][1]:
            out.append((harness, config, "none", None))
            for f, a in faults.items():
                if f == "rd_over" and config == 0:
                    # 64 reads outstanding use all 64 IDs: the 65th AR reuses a busy ID, and
                    # that check fires one cycle before the outstanding count does.
                    a = "ArIdFree_A"
                out.append((harness, config, f, a))
    return out


@pytest.mark.parametrize("harness,config,fault,assertion", cases())
def test_chk_fault(harness, config, fault, assertion):
    exe = build(harness, config)
    rc, text = run(exe, fault)
    fired = sorted({ln.split("Assertion failed in ")[1].split(":")[0]
                    for ln in text.splitlines() if "Assertion failed in " in ln})
    if assertion is None:
        assert rc == 0 and f"CHK_CLEAN {fault}" in text and not fired, \
            f"{harness} config {config}: legal traffic was flagged (rc {rc}): {fired}\n" \
            + text[-1500:]
    else:
        assert rc != 0, f"{harness} config {config}, fault {fault}: the run did not stop"
        assert any(name.endswith("." + assertion) for name in fired), \
            f"{harness} config {config}, fault {fault}: expected {assertion}, fired {fired}\n" \
            + text[-1500:]
        assert f"CHK_CLEAN {fault}" not in text
