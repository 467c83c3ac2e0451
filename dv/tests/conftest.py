"""Markers of the project's tests: ``long`` marks a test too slow for make test (run with
``pytest -m long``, or ``make test-long``)."""


def pytest_configure(config):
    config.addinivalue_line("markers", "long: too slow for make test; run by make test-long")
