import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import registers as regs
from tb import (ACK_TIMEOUT, TEST_TIMEOUT_US, Testbench, TestFailure, assert_fault_free, commands_seen, markers_taken,
                setup, unsigned)
from uk_ls_model import Fault, Lockstep, Program, Settings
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
    await check_restarted(tb, 0x777, 0x033, "40 cycles after the restart, expected A and B live and in sync")
    await finish_as_model(tb)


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


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_first_head_after_alignment_timed_by_restart_timeout(dut):
    # A and B corrupt their markers of epochs 0 and 1, so with a rollback limit of 1 the
    # block stops before any commit. The restart aligns again on marker 2, which A and B
    # present together and C 90 cycles later. That is past the skew limit of 16 and within
    # the restart timeout of 400, which times the first head after an alignment, so the
    # vote waits for C and nobody dissents. The testbench makes C late by holding it in
    # front of the marker, and the model is told the same through the late-marker fault.
    late = 90
    program = Program(806, 5, packets=(2, 3))
    faults = [Fault(replica, kinds.CORRUPT_MARKER, epoch=epoch, value=(replica + 1) << 16)
              for replica in (0, 1) for epoch in (0, 1)]
    faults.append(Fault(2, kinds.LATE_MARKER, epoch=2, delay=late))
    settings = Settings(restart_timeout=400, retire_threshold=0, rollback_limit=1)
    tb = Testbench(dut, seed=806, program=program, faults=faults, settings=settings, skew_limit=16, ack_timeout=200)
    assert tb.expected.stopped == "rollback_limit" and tb.expected.egress == []
    hold = (2, len(program.epoch(2)) - 1)
    for replica in tb.replicas:
        replica.hold_position = hold
    markers = []
    cocotb.start_soon(marker_transfers(tb, markers))
    await tb.start()
    await regs.wait_stopped(tb)
    await tb.check_registers()

    tb.model.restart()
    tb.expected = tb.model.run()
    assert tb.expected.counters["timeout"] == 0 and tb.expected.commands == []
    assert tb.expected.insync == (0, 1, 2) and tb.expected.egress == program.stream(3)
    await regs.restart(tb)
    await wait_in_front(tb, hold)
    for replica in tb.replicas[:2]:
        replica.hold_position = None
    await tb.cycles(late)
    tb.replicas[2].hold_position = None
    let_go = tb.cycle
    await tb.cycles(40)

    # stimulus as planned
    checkpoint = program.checkpoint(2)
    accepted = {replica: cycle for cycle, replica, number in markers if number == checkpoint}
    assert 0 in accepted and accepted[0] == accepted.get(1), f"marker 2 accepted in cycles {accepted}"
    assert 60 <= let_go - accepted[0] <= 120, f"C let go {let_go - accepted[0]} cycles after A's and B's markers"
    tb.log.info(f"A and B markers taken in cycle {accepted[0]}, C let go in cycle {let_go}")

    record = await tb.read("DISSENT_RECORD")
    if record:
        tb.error(f"DISSENT_RECORD {record:#010x} after C's late marker, the model records no dissent")
    await finish_as_model(tb)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_restart_held_until_late_acknowledge_released(dut):
    # A and B split in epoch 3 and never answer the rollback. C answers one cycle after its
    # request timed out and holds acknowledge for 16 cycles, so all three are retired and
    # the block stops while C's handshake is still ending. A write that readmits all three
    # and restarts comes as soon as STATUS shows the stop. The APB master fails the test on
    # PSLVERR, and a write taken without it must not be lost: the restart is carried out
    # once C's acknowledge has been low for two cycles, and with no live replica it aligns
    # again with all three live.
    ack_timeout = 40
    ack_high = 16
    epoch = 3
    program = Program(807, 6, packets=(3, 4), beats=(8, 16))
    offset = next(index for index, beat in enumerate(program.data_beats(epoch)) if beat.last) + 1
    split_faults = split(epoch, offset)
    faults = split_faults + [Fault(0, kinds.NO_ACK, request=0), Fault(1, kinds.NO_ACK, request=0),
                             Fault(2, kinds.SLOW_ACK, request=0, delay=ack_timeout - 1)]
    settings = Settings(restart_timeout=400, retire_threshold=0, rollback_limit=4)
    tb = Testbench(dut, seed=807, program=program, faults=faults, settings=settings, ack_timeout=ack_timeout)
    tb.replicas[2].ack_hold = ack_high - 1
    # The model is untimed and an acknowledge after the timeout is none there.
    tb.model = Lockstep(program, split_faults + [Fault(replica, kinds.NO_ACK, request=0) for replica in range(3)],
                       settings)
    tb.expected = tb.model.run()
    assert tb.expected.stopped == "too_few_live" and tb.expected.live == (False, False, False)
    acknowledge, acknowledge_cycle = [], []
    cocotb.start_soon(acknowledge_edges(tb, 2, acknowledge))
    cocotb.start_soon(request_phase_cycle(tb, 2, acknowledge_cycle))
    await tb.start()

    await regs.wait_stopped(tb, limit=2000)
    for replica in range(3):
        tb.model.readmit(replica)
    tb.model.restart()
    tb.expected = tb.model.run()
    assert tb.expected.stopped is None and tb.expected.live == (True, True, True)
    released = program.stream(1, epoch - 1) + program.data_beats(epoch)[:offset]
    assert tb.expected.egress == released + program.stream(epoch + 1)
    await tb.write("COMMAND", 1 << 8 | 0x7)
    written = tb.cycle
    await tb.cycles(60)

    # stimulus as planned
    assert acknowledge_cycle == [ack_timeout + 1], (
        f"C acknowledged in cycle {acknowledge_cycle} of its request phase, not one after its timeout")
    assert len(acknowledge) == 2, f"C's acknowledge edges in cycles {acknowledge}"
    rise, fall = acknowledge
    tb.log.info(f"C's acknowledge high in cycles {rise} to {fall - 1}, COMMAND written in cycle {written}")
    assert fall - rise == ack_high, f"C's acknowledge high for {fall - rise} cycles"
    assert written < fall, f"COMMAND written in cycle {written}, after C's acknowledge fell in cycle {fall}"

    await check_restarted(tb, 0x707, 0x007, "60 cycles after the restart, expected all three live")
    await finish_as_model(tb)


async def check_restarted(tb, mask, expected, context):
    """STATUS is out of the stopped state, with none pending and the masked sets as expected."""
    status = await tb.read("STATUS")
    if status >> 12 & 0x7 == regs.STATE_STOPPED or status & mask != expected:
        tb.error(f"STATUS {status:#010x} {context}, none pending, out of the stopped state")
    tb.check()


async def finish_as_model(tb):
    """The whole egress stream and the registers against the model."""
    await tb.finish()
    assert [beat.stored() for beat in tb.egress] == [beat.stored() for beat in tb.expected.egress]
    await tb.check_registers()


async def wait_in_front(tb, position, limit=2000):
    """Every replica holds in front of position with no beat on its bus."""
    for _ in range(limit):
        if all(replica.beat is None and replica.position >= position for replica in tb.replicas):
            await tb.cycles(8)
            return
        await RisingEdge(tb.dut.clk_i)
    raise TestFailure(f"cycle watchdog: replicas at {[replica.position for replica in tb.replicas]}, "
                      f"not held in front of {position}")


async def marker_transfers(tb, seen):
    """Appends (cycle, replica, checkpoint) for every marker taken at an ingress."""
    while True:
        await FallingEdge(tb.dut.clk_i)
        if tb.in_reset:
            continue
        seen += [(tb.cycle, replica, checkpoint) for replica, checkpoint in markers_taken(tb)]


async def acknowledge_edges(tb, replica, seen):
    """Appends the cycle of every change of the replica's acknowledge at the port."""
    level = 0
    while True:
        await FallingEdge(tb.dut.clk_i)
        bit = unsigned(tb.signal("ack")) >> replica & 1
        if bit != level:
            seen.append(tb.cycle)
            level = bit
