"""Shared pytest setup for unit, top-level and model tests."""

import sys
from pathlib import Path

import pytest

TESTS_DIR = Path(__file__).resolve().parent
MODEL_DIR = TESTS_DIR.parent / "model"

for directory in (TESTS_DIR, MODEL_DIR):
    if str(directory) not in sys.path:
        sys.path.insert(0, str(directory))


def pytest_collection_modifyitems(config, items):
    # A known issue still runs. It is reported as XFAIL while it fails and as
    # XPASS once it passes, without failing the run, so that the mark can be
    # removed in the change that fixes it.
    for item in items:
        marker = item.get_closest_marker("known_issue")
        if marker is None:
            continue
        reason = marker.kwargs.get("reason") or (marker.args[0] if marker.args else "")
        if not reason:
            raise pytest.UsageError(f"{item.nodeid}: known_issue needs a reason")
        item.add_marker(pytest.mark.xfail(reason=f"known issue: {reason}", strict=False, run=True))
