"""Marks shared by every test folder: ``long`` selects the tests that make test leaves out for
its time (CI) and make test-long runs.

CPU time: each test's processor seconds (its own and those of the processes it waited for,
the simulations and builds) are kept as the ``cpu_seconds`` property of its report (so also in
the results XML), and the run ends with the tests that took most and the sum over all tests
(``--cpu-durations=N``, default 25; 0 lists none). CPU seconds are steadier than wall-clock
durations on a shared machine; a test that makes a build counts the build's time."""

import os

import pytest

CPU_PROPERTY = "cpu_seconds"


def pytest_addoption(parser):
    parser.addoption("--cpu-durations", type=int, default=25, metavar="N",
                     help="list the N tests that took most CPU seconds (0: none)")


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "long: a long simulation that make test leaves out and make test-long runs")


def _cpu(times) -> float:
    return times.user + times.system + times.children_user + times.children_system


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    start = _cpu(os.times())
    item.user_properties.append((CPU_PROPERTY, start))
    yield


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    if report.when != "teardown":
        return
    props = dict(item.user_properties)
    start = props.get(CPU_PROPERTY)
    if start is None:
        return
    cpu = round(_cpu(os.times()) - start, 2)
    item.user_properties[:] = [(k, v) for k, v in item.user_properties if k != CPU_PROPERTY]
    item.user_properties.append((CPU_PROPERTY, cpu))
    report.user_properties = list(item.user_properties)


def pytest_terminal_summary(terminalreporter, exitstatus, config):
    count = config.getoption("--cpu-durations")
    if count <= 0:
        return
    cpu = {}
    for reports in terminalreporter.stats.values():
        for report in reports:
            if getattr(report, "when", None) != "teardown":
                continue
            value = dict(getattr(report, "user_properties", ())).get(CPU_PROPERTY)
            if value is not None:
                cpu[report.nodeid] = value
    if not cpu:
        return
    terminalreporter.write_sep("=", f"most CPU seconds (test with its builds and simulations)")
    for nodeid, value in sorted(cpu.items(), key=lambda kv: -kv[1])[:count]:
        terminalreporter.write_line(f"{value:9.2f}s cpu {nodeid}")
    terminalreporter.write_line(f"{sum(cpu.values()):9.2f}s cpu in all, {len(cpu)} tests")
