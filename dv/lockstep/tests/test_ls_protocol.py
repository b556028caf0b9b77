import cocotb

import registers as regs
from tb import ACK_TIMEOUT, TEST_TIMEOUT_US, assert_fault_free, commands_seen, setup
from uk_ls_model import Fault, Program
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import split

# C disagrees on its first data beat and never answers either resync, so it is retired.
RETIRE_C = [Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=0), Fault(2, kinds.NO_ACK, request=0),
            Fault(2, kinds.NO_ACK, request=1)]
# A and B split at offset 1 of epoch 3.
SPLIT_AB = split(3, 1)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_stop_during_ack(dut):
    # LS-1: with C retired, A and B split. B never answers the rollback, and A raises its
    # acknowledge in the last counted cycle of the timeout, the cycle B times out in. A's
    # acknowledge is taken, B is retired, and the controller stops with A alone once A's
    # handshake has ended.
    faults = RETIRE_C + SPLIT_AB + [Fault(1, kinds.NO_ACK, request=0),
                                    Fault(0, kinds.SLOW_ACK, request=0, delay=ACK_TIMEOUT - 2)]
    tb = await setup(dut, seed=801, faults=faults, program=Program(801, 8, packets=(2, 4)))
    assert tb.expected.stopped == "too_few_live" and tb.expected.live == (True, False, False)
    await tb.finish()
    await regs.wait_stopped(tb)
    assert tb.replicas[0].acknowledge == 0 and not tb.requests[0], "A's handshake did not end"
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_start_marker_skew(dut):
    # LS-2: C stalls before its first marker, and B offers a copy of the previous marker
    # before its own first marker. The first vote sees two markers an epoch apart. The
    # older head is dropped and B seeks on, so the first commit is made and C is
    # resynchronized from it. Epochs of more than 32 beats keep B's own marker out of its
    # FIFO when the vote splits.
    program = Program(802, 8, packets=(3, 4), beats=(12, 16))
    faults = [Fault(2, kinds.STALL, epoch=0, offset=0), Fault(1, kinds.EXTRA_MARKER, epoch=0, offset=3)]
    tb = await setup(dut, seed=802, program=program, faults=faults)
    # Dropping the older first marker is no split: no record, count or interrupt.
    assert tb.expected.stopped is None and tb.expected.counters["rollback"] == 0
    assert "SPLIT" not in tb.expected.records
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(2, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_restart_readmit(dut):
    # LS-3: C retired, then A and B split and A never answers the rollback, so B alone
    # stops the block. C is readmitted and the block restarted, and B answers its
    # rollback in the last cycle of the timeout. C's resync copies B's restored state, so
    # it can complete only after B's rollback, and C must come back.
    faults = RETIRE_C + SPLIT_AB + [Fault(0, kinds.NO_ACK, request=0),
                                    Fault(1, kinds.SLOW_ACK, request=1, delay=ACK_TIMEOUT - 2)]
    program = Program(803, 8, packets=(2, 4))
    tb = await setup(dut, seed=803, program=program, faults=faults)
    assert tb.expected.stopped == "too_few_live" and tb.expected.live == (False, True, False)
    await tb.finish()
    await regs.wait_stopped(tb)
    await tb.check_registers()

    tb.model.readmit(2)
    tb.model.restart()
    tb.expected = tb.model.run()
    assert tb.expected.stopped is None and tb.expected.live == (False, True, True)
    await regs.readmit(tb, 2)
    await regs.restart(tb)
    await tb.finish()
    assert_fault_free(tb)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_restart_one_live(dut):
    # LS-4: C retired, B retired at the rollback after a split, A alone stops the block.
    # A restart with C readmitted rolls A back and then resynchronizes C, and the
    # controller runs with two live replicas instead of stopping at once.
    faults = RETIRE_C + SPLIT_AB + [Fault(1, kinds.NO_ACK, request=0)]
    program = Program(804, 8, packets=(2, 4))
    tb = await setup(dut, seed=804, program=program, faults=faults)
    assert tb.expected.stopped == "too_few_live" and tb.expected.live == (True, False, False)
    await tb.finish()
    await regs.wait_stopped(tb)
    await tb.check_registers()

    tb.model.readmit(2)
    tb.model.restart()
    tb.expected = tb.model.run()
    assert tb.expected.stopped is None and tb.expected.live == (True, False, True)
    await regs.readmit(tb, 2)
    await regs.restart(tb)
    await tb.finish()
    assert_fault_free(tb)
    await tb.check_registers()
