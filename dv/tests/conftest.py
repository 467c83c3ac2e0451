"""Marks shared by every test folder: ``long`` selects the tests that make test leaves out for
its time (CI) and make test-long runs."""


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "long: a long simulation that make test leaves out and make test-long runs")
