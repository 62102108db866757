# ----------------------------------------------------------------------------
# ovf_top_build.py: top-level build and scenario pool
# ----------------------------------------------------------------------------
import os
from concurrent.futures import ThreadPoolExecutor
from contextlib import contextmanager
from pathlib import Path

from ovf_build import TEST_SIZE as BUILD_SIZE, build_dir_of, build_sim
from ovf_top_bench import REPO, TOP_MONITORS, TOP_PUBLIC_MODULES

BUILD_NAME = "top"


def build_top():
    """Build the top-level simulator with the bound checkers and the bench monitors.

    OVF_TOP_CHECKERS = 0 leaves the checkers out, which is only for timing the
    model without them.
    """
    checkers = sorted((REPO / "dv" / "sva").glob("*.sv")) \
        if os.environ.get("OVF_TOP_CHECKERS", "1") != "0" else []
    build_sim("ovf_top", ["rtl/ovf_top.f"], BUILD_NAME, parameters=BUILD_SIZE,
              extra_sources=checkers + TOP_MONITORS, public_modules=TOP_PUBLIC_MODULES,
              timing=False)


def build_top_unless_built(request):
    """Build unless test_top.py of the same session has built the simulator.

    Building again would only compile the same simulator a second time.
    """
    built = any(Path(str(item.fspath)).name == "test_top.py" for item in request.session.items)
    if not (built and (build_dir_of(BUILD_NAME) / "ovf_top").exists()):
        build_top()


def selected(request, name):
    """Values of one parameter over the selected tests of the requesting module."""
    return [item.callspec.params[name] for item in request.session.items
            if item.module is request.module and hasattr(item, "callspec")]


@contextmanager
def scenario_pool():
    """Threads that each run one simulator process, OVF_TOP_JOBS at a time."""
    jobs = int(os.environ.get("OVF_TOP_JOBS", min(8, os.cpu_count() or 1)))
    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        yield pool
