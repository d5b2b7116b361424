"""Shared pytest settings"""

# Files whose cases run longest, started first so that parallel workers finish together
LONG_FIRST = ["test_acq_top.py", "test_carrier_top.py", "test_idle_top.py", "test_pwr_top.py",
              "test_acq_target_top.py", "test_top.py", "test_mon_top.py", "test_adapt_top.py"]


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long run, left out of CI with -m 'not slow'")


def pytest_collection_modifyitems(config, items):
    def rank(item):
        name = item.path.name
        return LONG_FIRST.index(name) if name in LONG_FIRST else len(LONG_FIRST)

    items.sort(key=rank)
