import cocotb
from cocotb.triggers import FallingEdge

import registers as regs
from tb import TEST_TIMEOUT_US, Testbench, assert_fault_free, setup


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
    tb.release()
    value = await read
    expected = regs.reset_value(regs.FIRST_READ)
    assert value == expected, f"{regs.FIRST_READ} read {value:#x} in the first access, reset value {expected:#x}"
    tb.log.info(f"first APB read done {tb.cycle - tb.reset_release_cycle} cycles after the release")
    await tb.finish()
    assert_fault_free(tb)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reset_values(dut):
    tb = Testbench(dut, seed=602)
    await tb.start(configure=False)
    await regs.check_reset_values(tb)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reset_during_handshake_free_traffic(dut):
    # Reset twice, the second time right after the first commit.
    tb = await setup(dut, seed=603, tready=0.7)
    while len(tb.egress) < 30:
        await tb.cycles(1)
    await tb.reset(cycles=2)
    await tb.configure()
    while not tb.egress:
        await tb.cycles(1)
    await tb.reset(cycles=5)
    await tb.configure()
    await tb.finish()
    first = min(tb.expected.epoch_map.values())
    assert tb.expected.egress == tb.program.stream(first + 1)
