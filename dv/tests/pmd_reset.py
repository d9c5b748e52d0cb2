"""Reset from time zero."""

from cocotb.handle import HierarchyArrayObject, HierarchyObject, Immediate
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

SCOPES = (HierarchyObject, HierarchyArrayObject)


def _resets(scope):
    for child in scope:
        if isinstance(child, SCOPES):
            yield from _resets(child)
        elif child._name == "rst_n":
            yield child


async def check_reset_held(dut):
    """Fail unless the bench holds its logic in reset before the first clock edge.

    Call this first in a test, before the clock starts and before the test drives rst_n.
    At time zero the rst_n pin is set high before the first evaluation, as the random
    initial state may leave it, and kept high for one time step. The bench's unit_rst_n
    and every rst_n below the top level must still read 0. The pin is then left to the
    test. Only the first test of a simulation starts at time zero, and later ones start
    from the state that the one before left, so the check is not made for them.
    """
    if get_sim_time() != 0:
        dut._log.info("reset check: not at time zero, so left to the first test of this run")
        return

    # Set the pin at once, because Verilator takes a random clk of 1 at the first
    # evaluation as a rising edge, and a scheduled write would land after that edge
    dut.rst_n.value = Immediate(1)
    await Timer(1, unit="step")

    # Collect the bench's own reset and every reset below it
    assert hasattr(dut, "unit_rst_n"), f"{dut._name} has no unit_rst_n to hold its logic in reset"
    resets = [dut.unit_rst_n]
    for child in dut:
        if isinstance(child, SCOPES):
            resets += _resets(child)

    # Check that none of them follows the pin
    released = [handle._path for handle in resets if str(handle.value) != "0"]
    assert not released, f"out of reset at time zero with rst_n high: {', '.join(released)}"
    dut._log.info("reset check: %d resets held low at time zero with the rst_n pin high", len(resets))
