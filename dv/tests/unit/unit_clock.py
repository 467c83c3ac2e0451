"""Core-clock period, the current cycle number and the cycle watchdog of the unit
testbenches."""

import traceback

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, First

PERIOD_PS = 2000  # clk_i, 500 MHz; the clock starts low, rising edges at odd half periods


def cycle() -> int:
    """The number of the rising edge at or just before now (events a fraction of a step after
    an edge count to that edge)."""
    return int((get_sim_time(unit="ps") + PERIOD_PS // 2) // PERIOD_PS)


async def run_with_watchdog(clk, limit: int, body):
    """Runs the coroutine function ``body`` until it returns or ``limit`` rising edges of
    ``clk`` have passed, whichever comes first; a body still running then is cancelled.
    Returns ``(finished, error)``: ``finished`` is False when the cycles ran out, ``error`` the
    traceback of an exception the body raised (None otherwise)."""
    done = Event()
    fired = Event()
    error = None

    async def run_body():
        nonlocal error
        try:
            await body()
        except Exception:  # reported by the caller with its seed
            error = traceback.format_exc()
        done.set()

    async def watchdog():
        await ClockCycles(clk, limit)
        fired.set()

    task = cocotb.start_soon(run_body())
    wd = cocotb.start_soon(watchdog())
    await First(done.wait(), fired.wait())
    if not done.is_set():
        task.cancel()
    wd.cancel()
    return done.is_set(), error
