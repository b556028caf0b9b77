import cocotb
from cocotb.triggers import FallingEdge

import registers as regs
from tb import TEST_TIMEOUT_US, Testbench, assert_fault_free


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reset_access_first_cycle(dut):
    # The replicas offer beats and the APB master starts a read from the first cycle after
    # the release. Neither may be accepted in that cycle (checked on every edge), and both
    # must then complete.
    tb = Testbench(dut, seed=601)
    await tb.start(configure=False)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    tb.in_reset = True
    await tb.cycles(3)
    await FallingEdge(dut.clk_i)
    read = cocotb.start_soon(tb.read(regs.FIRST_READ))
    dut.rst_ni.value = 1
    tb.in_reset = False
    tb.reset_release_cycle = tb.cycle + 1
    tb.first_open = [None, None]
    tb.release()
    value = await read
    expected = regs.reset_value(regs.FIRST_READ)
    assert value == expected, f"{regs.FIRST_READ} read {value:#x} in the first access, reset value {expected:#x}"
    await tb.cycles(4)
    tb.log.info(f"tready and pready first high at edges {tb.first_open} after the release (edge 0 the first)")
    # The cycle after the 3rd edge (edge 2 here) accepts both. An aligning ingress has
    # tready high, and pready is high in an access phase, which this read may reach later.
    assert tb.first_open[0] == 3, f"tready first high at edge {tb.first_open[0]}, the interface note says 3"
    assert tb.first_open[1] is not None and tb.first_open[1] >= 3
    await tb.finish()
    assert_fault_free(tb)
