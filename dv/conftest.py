# ============================================================================
# conftest.py : pytest set-up for the testbench
# ============================================================================

import sys
import threading
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE / "lib"))

# ----------------------------------------------------------------------------
# Order of the run
# ----------------------------------------------------------------------------
# Top-level cases go last, so the workers take the unit and model tests while
# the two mrx_top models are built once, in the background, by the session.
# The large build is built first, so its cases come first, and the cases that
# ran longest in full runs start before the others, so none of them is left
# to end the run alone.
LONG_CASES = (
    "test_throughput",
    "test_size_sequence_guard32",
    "test_size_decrease_traffic",
    "test_ml_error_variance",
    "test_backpressure_drop",
    "test_latency_sink_ready",
    "test_power_sparse_allocation",
    "test_commit_frame_start",
    "test_dma_ring_wrap",
    "test_dma_crosses_4k",
)


def top_build(nodeid):
    if not nodeid.startswith("dv/top/"):
        return None
    return "small" if "small" in nodeid else "large"


def order(nodeid):
    build = top_build(nodeid)
    if build is None:
        return (0, 0)
    name = nodeid.split("::")[-1].split("[")[0]
    return ({"large": 1, "small": 2}[build], 0 if name in LONG_CASES else 1)


def pytest_collection_modifyitems(session, config, items):
    items.sort(key=lambda item: order(item.nodeid))


# ----------------------------------------------------------------------------
# Background build of mrx_top
# ----------------------------------------------------------------------------
def build_tops(builds):
    sys.path.insert(0, str(HERE / "top"))
    import top_env

    for build in ("large", "small"):
        if build in builds:
            top_env.build_top(build)


def start_top_builds(nodeids):
    builds = {top_build(nodeid) for nodeid in nodeids} - {None}
    if builds:
        threading.Thread(target=build_tops, args=(builds,), daemon=True).start()


class TopBuilds:
    """Started once per session, from the first worker's collection under
    xdist, or from the collection of a single process."""

    def __init__(self):
        self.started = False

    @pytest.hookimpl(optionalhook=True)
    def pytest_xdist_node_collection_finished(self, node, ids):
        if not self.started:
            self.started = True
            start_top_builds(ids)

    def pytest_collection_finish(self, session):
        if not self.started and not session.config.pluginmanager.has_plugin("dsession"):
            self.started = True
            start_top_builds([item.nodeid for item in session.items])


def pytest_configure(config):
    if not hasattr(config, "workerinput"):
        config.pluginmanager.register(TopBuilds(), "mrx_top_builds")
