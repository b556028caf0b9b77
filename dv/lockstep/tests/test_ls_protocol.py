import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import registers as regs
from tb import ACK_TIMEOUT, TEST_TIMEOUT_US, Testbench, TestFailure, assert_fault_free, commands_seen, setup, unsigned
from uk_ls_model import Fault, Lockstep, Program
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


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_restart_no_live_replica(dut):
    # A and B split at the first beat of the second packet of epoch 2. Neither answers the
    # rollback, and C answers one cycle after its timeout, so all three are retired and the
    # controller stops with none live. Ten cycles later one write readmits A and B and
    # restarts. With no live replica the restart aligns again with A and B live, and the
    # stream goes on from their next agreed marker, after the whole packet released before
    # the split.
    ack_timeout = 40
    epoch = 2
    program = Program(805, 6, packets=(3, 4), beats=(8, 16))
    offset = next(index for index, beat in enumerate(program.data_beats(epoch)) if beat.last) + 1
    split_faults = split(epoch, offset)
    faults = split_faults + [Fault(0, kinds.NO_ACK, request=0), Fault(1, kinds.NO_ACK, request=0),
                             Fault(2, kinds.SLOW_ACK, request=0, delay=ack_timeout - 1)]
    tb = Testbench(dut, seed=805, program=program, faults=faults, ack_timeout=ack_timeout)
    # The model is untimed, and an acknowledge after the timeout is none (interface note,
    # Acknowledge timeout), so C is a replica without acknowledge there.
    tb.model = Lockstep(program, split_faults + [Fault(replica, kinds.NO_ACK, request=0) for replica in range(3)],
                       tb.settings)
    tb.expected = tb.model.run()
    assert tb.expected.stopped == "too_few_live" and tb.expected.live == (False, False, False)
    acknowledge_cycle = []
    cocotb.start_soon(request_phase_cycle(tb, 2, acknowledge_cycle))
    await tb.start()

    for _ in range(5000):
        if int(dut.irq_o.value):
            break
        await RisingEdge(dut.clk_i)
    else:
        raise TestFailure(f"cycle watchdog: no stop interrupt, commands {tb.command_log}; errors {tb.errors[:5]}")
    stop_cycle = tb.cycle
    status = await tb.read("STATUS")
    assert status & 0x3_7777 == 0x3_4000, f"STATUS {status:#010x}, expected stopped for too few live, none live"
    assert acknowledge_cycle == [ack_timeout + 1], (
        f"C acknowledged in cycle {acknowledge_cycle} of its request phase, not one after its timeout")
    # A and B have not passed the marker of the split epoch, which the model aligns them on.
    assert all(tb.replicas[replica].position[0] == epoch for replica in (0, 1)), (
        f"positions {[replica.position for replica in tb.replicas]}")

    tb.model.readmit(0)
    tb.model.readmit(1)
    tb.model.restart()
    tb.expected = tb.model.run()
    assert tb.expected.stopped is None and tb.expected.live == (True, True, False)
    released = program.stream(1, epoch - 1) + program.data_beats(epoch)[:offset]
    assert tb.expected.egress == released + program.stream(epoch + 1)
    await tb.cycles(stop_cycle + 10 - tb.cycle)
    await tb.write("COMMAND", 1 << 8 | 1 << 1 | 1 << 0)

    await tb.cycles(40)
    status = await tb.read("STATUS")
    if status >> 12 & 0x7 == regs.STATE_STOPPED or status & 0x777 != 0x033:
        tb.error(f"STATUS {status:#010x} 40 cycles after the restart, expected A and B live and in sync, "
                 f"none pending, out of the stopped state")
    tb.check()
    await tb.finish()
    assert [beat.stored() for beat in tb.egress] == [beat.stored() for beat in tb.expected.egress]
    await tb.check_registers()


async def request_phase_cycle(tb, replica, seen):
    """Appends the cycle of the request phase, counted from 1, in which the replica's acknowledge rises."""
    phase = 0
    while not seen:
        await FallingEdge(tb.dut.clk_i)
        if tb.in_reset:
            continue
        request = unsigned(tb.signal("request")) >> replica & 1
        acknowledge = unsigned(tb.signal("ack")) >> replica & 1
        if request and not phase:
            phase = 1
        elif phase:
            phase += 1
        if phase and acknowledge:
            seen.append(phase)
