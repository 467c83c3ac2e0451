"""The specification's performance targets that make test measures, for report_figures.py.

Each row: the figure's name (as the test writes it), the target as the specification states
it (requirements, "Targets", and the match-search lane's "8 B per cycle" of "Units", with the
bring-up configuration's 4 B lanes), the comparison that meets it ("<=" within, "<" under,
">=" at least), what the specification says, and whether this release meets it ("met" or
"missed", from doc/known_issues.rst). A figure of a met target that misses it fails make
test (a regression); a missed target stays a listed miss; a target whose figure was not
written fails (the check could not run).

Not measured by make test: the output size of lanes=4 with prime=32K against lanes=1 (within
3%), measured by make ratio on a corpus.
"""

SPEC_TARGETS = (
    ("cmp_4k_fixed_latency_server", 1200, "<=",
     "4 KiB compress, lanes=1, 100-cycle memory, huff=fixed: completion within 1,200 cycles",
     "met"),
    ("cmp_4k_dynamic_latency_server", 2400, "<=",
     "4 KiB compress, lanes=1, 100-cycle memory, huff=dynamic: within 2,400 cycles", "met"),
    ("cmp_512k_mix_rate_lanes4_server", 27, ">=",
     "512 KiB mix, level=fast, huff=dynamic, prime=8K: at least 27 input bytes per cycle",
     "missed"),
    ("inflate_rate_l6_2lanes_server", 3, ">=",
     "inflate of zlib level-6 streams of the mix: at least 3 output bytes per cycle per lane, "
     "both lanes busy", "met"),
    ("dbg_trace_on_loss_compress_server", 1, "<",
     "counters and trace enabled: under 1% throughput loss (compress)", "met"),
    ("dbg_trace_on_loss_inflate_server", 1, "<",
     "counters and trace enabled: under 1% throughput loss (inflate)", "met"),
    ("lane_input_rate_server", 8, ">=", "match-search lane, 8 B per cycle", "met"),
    ("lane_input_rate_bringup", 4, ">=", "bring-up match-search lane, 4 B per cycle", "met"),
)


def meets(value: float, target: float, op: str) -> bool:
    """Whether ``value`` meets ``target`` under the comparison ``op``."""
    if op == "<=":
        return value <= target
    if op == "<":
        return value < target
    if op == ">=":
        return value >= target
    raise ValueError(f"unknown comparison {op!r}")
