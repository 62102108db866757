# ----------------------------------------------------------------------------
# conftest.py: worker grouping of the top-level entries
# ----------------------------------------------------------------------------
from pathlib import Path

import pytest

TOP_FOLDER = Path(__file__).resolve().parent / "top"


def pytest_collection_modifyitems(config, items):
    # The top-level modules share one build of ovf_top, and each starts all
    # of its scenarios from a module fixture, so their entries must stay on
    # one pytest-xdist worker (--dist loadgroup).
    for item in items:
        if TOP_FOLDER in item.path.resolve().parents:
            item.add_marker(pytest.mark.xdist_group("top"))
