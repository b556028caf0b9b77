import cocotb

import registers as regs
from tb import TEST_TIMEOUT_US, Testbench, setup
from uk_ls_model.schedules import split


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


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reset_during_rollback_handshake(dut):
    # A and B split and every replica is asked to roll back. The block alone is reset while
    # the requests are high: each replica finishes its restore on its own, and the block
    # aligns on their next markers.
    faults = split(3, 1)
    tb = await setup(dut, seed=604, faults=faults, ack_delay=(20, 30))
    while not any(tb.requests):
        await tb.cycles(1)
    await tb.cycles(3)
    await tb.reset(cycles=3, quiet=False)
    await tb.configure()
    await tb.finish()
    first = min(tb.expected.epoch_map.values())
    assert tb.expected.egress == tb.program.stream(first + 1)
    await tb.check_registers()
