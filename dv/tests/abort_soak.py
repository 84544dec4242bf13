from __future__ import annotations

import os

from itc_env import run

OPERATIONS_VARIABLE = "ITC_ABORT_OPERATIONS"


def test_abort_soak():
    run("test_abort_restart", testcase="soak", extra_env={
        OPERATIONS_VARIABLE: os.environ.get(OPERATIONS_VARIABLE, "200"),
        "ITC_ABORT_SEED": os.environ.get("ITC_ABORT_SEED", "1700")})
