import cocotb

import registers as regs
from tb import TEST_TIMEOUT_US, assert_fault_free, check_stopped_ports, commands_seen, setup
from uk_ls_model import Fault, Program, Settings
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import split


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr1_every_stored_field_kept(dut):
    # A and B agree on a beat whose dest differs from the right one and it is released.
    # They split on the next beat, and the re-execution of the right beat at the released
    # offset must stop the block with a replay mismatch, so dest is stored and compared.
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=3, offset=1, value=0x20, field="dest"),
              Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=1, value=0x20, field="dest"),
              *split(3, 2)]
    program = Program(301, 6, packets=(2, 4))
    tb = await setup(dut, seed=301, program=program, faults=faults)
    assert tb.expected.stopped == "replay_mismatch"
    tb.tready_probability = 0.3
    await tb.finish()
    await check_stopped_ports(tb)
    assert tb.egress[-1].dest == program.data_beats(3)[1].dest ^ 0x20
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr2_slow_restart_within_restart_timeout(dut):
    # First beat 200 cycles after the resync, past the skew limit of 64 and within the
    # restart timeout of 300: the restored replica stays in sync.
    faults = [Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(1, kinds.SLOW_RESTART, request=0, delay=200)]
    tb = await setup(dut, seed=302, faults=faults, settings=Settings(restart_timeout=300))
    assert tb.expected.counters["timeout"] == 0
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(1, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr2_slow_restart_past_restart_timeout(dut):
    faults = [Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(1, kinds.SLOW_RESTART, request=0, delay=400)]
    tb = await setup(dut, seed=303, faults=faults, settings=Settings(restart_timeout=300))
    assert tb.expected.counters[("timeout", 1)] == 1
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(1, "resync"), (1, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr3_first_beat_with_falling_acknowledge(dut):
    # Every replica presents its first beat in the cycle its acknowledge falls, after a
    # rollback and after a resync.
    faults = [*split(2, 1),
              Fault(2, kinds.CORRUPT_BEAT, epoch=4, offset=0)]
    tb = await setup(dut, seed=304, faults=faults, eager=True, ack_delay=(1, 1))
    await tb.finish()
    assert_fault_free(tb)
    assert sorted(commands_seen(tb)) == [(0, "rollback"), (1, "rollback"), (2, "resync"), (2, "rollback")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr4_restart_brings_back_three(dut):
    # C is retired when its resync twice goes unanswered, B when it leaves a rollback
    # unanswered, and A alone stops the block. Software readmits B and C and restarts.
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=0), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1),
              *split(3, 2), Fault(1, kinds.NO_ACK, request=0)]
    program = Program(305, 8, packets=(2, 4))
    tb = await setup(dut, seed=305, program=program, faults=faults)
    assert tb.expected.stopped == "too_few_live"
    await tb.finish()
    await regs.wait_stopped(tb)
    await tb.check_registers()

    tb.model.readmit(1)
    tb.model.readmit(2)
    tb.model.restart()
    tb.expected = tb.model.run()
    assert tb.expected.stopped is None and tb.expected.live == (True, True, True)
    # One write readmits both and restarts, readmitting first.
    await tb.write("COMMAND", 1 << 8 | 1 << 2 | 1 << 1)
    await tb.finish()
    assert_fault_free(tb)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr5_reset_mid_epoch(dut):
    program = Program(306, 12, packets=(3, 5))
    tb = await setup(dut, seed=306, program=program, tready=0.8)
    while len(tb.egress) < len(program.stream(1, 4)) + 7:
        await tb.cycles(1)
    await tb.reset()
    first = min(tb.expected.epoch_map.values())
    assert tb.expected.egress == program.stream(first + 1)
    await tb.configure()
    await tb.finish()
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr6_spurious_beat_outvoted(dut):
    program = Program(307, 8, long_gaps=[(4, 0), (6, 3)])
    faults = [Fault(1, kinds.EXTRA_BEAT, epoch=4, offset=0, value=0x1234_5678)]
    tb = await setup(dut, seed=307, program=program, faults=faults)
    assert tb.expected.counters["rollback"] == 0
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(1, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_lr7_resync_retried_from_other_source(dut):
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(0, kinds.BAD_SOURCE)]
    tb = await setup(dut, seed=308, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    sources = [source for _, replica, _, _, source in tb.command_log]
    assert commands_seen(tb) == [(2, "resync"), (2, "resync")] and sources == [0, 1]
    assert tb.expected.live == (True, True, True)
    await tb.check_registers()
