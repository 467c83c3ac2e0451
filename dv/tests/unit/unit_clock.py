"""Core-clock period and the current cycle number of the unit testbenches."""

from cocotb.simtime import get_sim_time

PERIOD_PS = 2000  # clk_i, 500 MHz; the clock starts low, rising edges at odd half periods


def cycle() -> int:
    """The number of the rising edge at or just before now (events a fraction of a step after
    an edge count to that edge)."""
    return int((get_sim_time(unit="ps") + PERIOD_PS // 2) // PERIOD_PS)
