"""Shared pytest setup for unit, top-level and model tests."""

import os
import sys
from pathlib import Path

import pytest

TESTS_DIR = Path(__file__).resolve().parent
MODEL_DIR = TESTS_DIR.parent / "model"

for directory in (TESTS_DIR, MODEL_DIR):
    if str(directory) not in sys.path:
        sys.path.insert(0, str(directory))

import pmd_sim  # noqa: E402  (found through the path above)

# Items that start first in the two passes of make test, longest first, by
# node ID prefix. The rest follow in collection order. The top-level models
# take longest to build, and the CPE unit benches take longest to run.
BUILD_FIRST = (
    "dv/tests/top/test_top_cpe.py::",
    "dv/tests/top/test_top_hs.py::",
    "dv/tests/unit/test_qrd.py::test_qrd[cpe]",
    "dv/tests/unit/test_kbest.py::test_kbest[cpe]",
    "dv/tests/unit/test_qrd.py::test_qrd[hs]",
    "dv/tests/unit/test_kbest.py::test_kbest[hs]",
)
START_FIRST = (
    "dv/tests/unit/test_kbest.py::test_kbest[cpe]",
    "dv/tests/unit/test_qrd.py::test_qrd[cpe]",
    "dv/tests/unit/test_rinv.py::test_rinv[cpe]",
    "dv/tests/unit/test_kbest.py::test_kbest[hs]",
    "dv/tests/unit/test_rinv.py::test_rinv[hs]",
    "dv/tests/top/test_top_cpe.py::",
    "dv/tests/top/test_top_hs.py::",
)


def pytest_collection_modifyitems(config, items):
    # A known issue still runs. It is reported as XFAIL only while it fails on the
    # KnownShortfall that its own figure check raises, and as XPASS once it passes,
    # so that the mark can be removed in the change that fixes it. Any other
    # failure of a marked case fails the run.
    for item in items:
        marker = item.get_closest_marker("known_issue")
        if marker is None:
            continue
        reason = marker.kwargs.get("reason") or (marker.args[0] if marker.args else "")
        if not reason:
            raise pytest.UsageError(f"{item.nodeid}: known_issue needs a reason")
        item.add_marker(
            pytest.mark.xfail(reason=f"known issue: {reason}", raises=pmd_sim.KnownShortfall, strict=False, run=True)
        )

    # Keep the items that build a model for the build pass of make test
    first = START_FIRST
    if os.environ.get("PMD_BUILD_ONLY") == "1":
        first = BUILD_FIRST
        builds = [getattr(item.module, "pmd_sim", None) is not None for item in items]
        config.hook.pytest_deselected(items=[item for item, kept in zip(items, builds) if not kept])
        items[:] = [item for item, kept in zip(items, builds) if kept]

    # Deal the longest items out first, so that no worker is left with one at the end
    position = {item.nodeid: index for index, item in enumerate(items)}
    items.sort(key=lambda item: (_first_rank(item.nodeid, first), position[item.nodeid]))


def _first_rank(nodeid, first):
    for rank, prefix in enumerate(first):
        if nodeid.startswith(prefix):
            return rank
    return len(first)
