"""Shared pytest settings"""


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long run, left out of CI with -m 'not slow'")
