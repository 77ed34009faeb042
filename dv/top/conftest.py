# =============================================================================
# conftest.py : markers of the top-level tests
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_configure(config):
    config.addinivalue_line("markers", "long: 20,000-cycle target runs, enabled by NFM_LONG=1")
