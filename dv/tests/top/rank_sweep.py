"""RANK_DEFICIENT capture sweeps of both tops"""

import os

import pytest

import pmd_sim
import test_top_cpe
import test_top_hs

TOPS = {"cpe": test_top_cpe, "hs": test_top_hs}


@pytest.mark.parametrize("build", TOPS)
def test_rank_sweep(build):
    print(f"rank sweep of the {build} top, points: {os.environ.get('PMD_RANK_POINTS') or 'the default cross'}")
    pmd_sim.run(
        toplevel=f"pmd_top_{build}_tb",
        sources=TOPS[build].sources(),
        test_module=f"test_top_{build}",
        build_name=f"top_{build}",
        testcase="rank_sweep",
    )
