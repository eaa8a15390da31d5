import json
import os

from cocotb import regression
from cocotb.utils import get_sim_steps


def _arm():
    # listed after the test modules, so every discovered test is already queued here;
    # a hung mutant then fails on simulated time rather than on the wall clock
    limits = json.loads(os.environ.get("GLG_WATCHDOG_NS", "{}"))
    for queued in regression._manager_inst._test_queue:
        limit = limits.get(queued.name)
        if limit is None:
            continue
        if queued.timeout is not None and get_sim_steps(*queued.timeout) <= get_sim_steps(
            limit, "ns"
        ):
            continue
        queued.timeout = (int(limit), "ns")



def _stop_at_first_failure():
    # a mutant is killed by its first failing test, so the tests queued behind it are skipped
    manager = regression._manager_inst
    record = manager._record_test_failed

    def recorded(*args, **kwargs):
        record(*args, **kwargs)
        for queued in manager._test_queue:
            queued.skip = True

    manager._record_test_failed = recorded


_arm()
if os.environ.get("GLG_MUTANT_RUN"):
    _stop_at_first_failure()
