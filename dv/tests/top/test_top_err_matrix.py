"""AXI error matrix and abort matrix at the top level (tc_err_matrix.TcErrMatrix).

Errors: every requester (compress source and its re-read, destination of compress and of
decompress, context restore and save, MSI, trace ring, gather list, segment move, descriptor
fetch, completion record) x SLVERR and DECERR x the first, middle and last beat of a burst,
both configurations; a requester whose bursts have fewer beats runs the positions that
exist. Aborts: every job kind
(compress, two-segment compress, decompress, stateful middle job, gather) at every phase
(fetched but not dispatched, reads in flight, writes waiting for responses, a move's reads
in flight, not yet fetched). The move cases take a two-segment job whose second segment
outgrows its lane's output hold, so that it is staged and moved.
Each failed job's counts and checksum are checked against the model (AmpPartial).

make test runs one case of each requester and configuration, and a few aborts; make
test-long runs the rest of both matrices."""

import os

import pytest

import amp_sim
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# The requesters (``where`` of TcErrMatrix), job kinds and abort phases.
REQUESTERS = ("cmp_src", "cmp_reread", "dst", "ctx_restore", "ctx_save", "msi", "trace",
              "gather_list", "move", "desc", "cmpl", "inf_dst")
KINDS = ("compress", "multi", "decompress", "stateful", "gather")
PHASES = ("queued", "reads", "writes", "move", "unfetched")
BEATS = ("first", "middle", "last")
# Bursts of these requesters have 1 beat (32 or 4 bytes on 256 bits), 2 in bring-up (128
# bits); a descriptor fetch of one 64-byte descriptor has 2 and 4.
SHORT_BURSTS = {"msi": (1, 1), "trace": (1, 2), "cmpl": (1, 2), "desc": (2, 4)}


# Requesters whose error cases fail on this build (expected failures, each with the failure
# that the short case showed; the long variants carry the same mark).
XFAIL = {}


def beats_of(where: str, config: int) -> tuple:
    beats = SHORT_BURSTS.get(where, (8, 8))[config]
    return {1: ("first",), 2: ("first", "last")}.get(beats, BEATS)


def _axi_cases():
    short, long_ = [], []
    for config in (0, 1):
        for where in REQUESTERS:
            beats = beats_of(where, config)
            pick = ("SLVERR", "DECERR")[config], beats[len(beats) // 2]
            for resp in ("SLVERR", "DECERR"):
                for beat in beats:
                    marks = [pytest.mark.xfail(strict=True, raises=AssertionError,
                                               reason=XFAIL[where])] if where in XFAIL else []
                    case = pytest.param(config, where, resp, beat, marks=marks,
                                        id=f"cfg{config}-{where}-{resp}-{beat}")
                    (short if (resp, beat) == pick else long_).append(case)
    return short, long_


def _abort_cases():
    short_set = {(0, "compress", "reads"), (0, "multi", "move"), (0, "decompress", "writes"),
                 (0, "stateful", "reads"), (0, "gather", "reads"), (0, "compress", "queued"),
                 (1, "decompress", "reads"), (1, "multi", "reads"),
                 (0, "decompress", "unfetched"), (1, "stateful", "queued")}
    short, long_ = [], []
    for config in (0, 1):
        for kind in KINDS:
            for phase in PHASES:
                if phase == "move" and kind != "multi" \
                        or phase == "unfetched" and kind != "decompress":
                    continue
                case = pytest.param(config, kind, phase,
                                    id=f"cfg{config}-{kind}-{phase}")
                (short if (config, kind, phase) in short_set else long_).append(case)
    return short, long_


AXI_SHORT, AXI_LONG = _axi_cases()
ABORT_SHORT, ABORT_LONG = _abort_cases()


def _run_axi(top_build, config, where, resp, beat):
    seed = SEED_OFFSET + 401 + config + 2 * REQUESTERS.index(where) + 40 * BEATS.index(beat)
    amp_sim.run(top_build(config), "tc_err_matrix", "TcErrMatrix",
                {"config": config, "mode": "axi", "where": where, "resp": resp,
                 "beat": beat}, seed=seed, name=f"err_matrix_{where}_{resp}_{beat}_cfg{config}")


def _run_abort(top_build, config, kind, phase):
    seed = SEED_OFFSET + 501 + config + 2 * KINDS.index(kind) + 20 * PHASES.index(phase)
    amp_sim.run(top_build(config), "tc_err_matrix", "TcErrMatrix",
                {"config": config, "mode": "abort", "kind": kind, "phase": phase},
                seed=seed, name=f"abort_matrix_{kind}_{phase}_cfg{config}")


@pytest.mark.parametrize("config,where,resp,beat", AXI_SHORT)
def test_top_err_matrix(top_build, config, where, resp, beat):
    _run_axi(top_build, config, where, resp, beat)


@pytest.mark.long
@pytest.mark.parametrize("config,where,resp,beat", AXI_LONG)
def test_top_err_matrix_long(top_build, config, where, resp, beat):
    _run_axi(top_build, config, where, resp, beat)


@pytest.mark.parametrize("config,kind,phase", ABORT_SHORT)
def test_top_abort_matrix(top_build, config, kind, phase):
    _run_abort(top_build, config, kind, phase)


@pytest.mark.long
@pytest.mark.parametrize("config,kind,phase", ABORT_LONG)
def test_top_abort_matrix_long(top_build, config, kind, phase):
    _run_abort(top_build, config, kind, phase)
