import cocotb
import registers as regs
from tb import TEST_TIMEOUT_US, assert_fault_free, check_stopped_ports, commands_seen, setup
from uk_ls_model import Beat, Fault, Program, Settings
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import split


async def single_fault(dut, seed, fault, program=None):
    tb = await setup(dut, seed=seed, faults=[fault], program=program)
    await tb.finish()
    assert_fault_free(tb)
    resyncs = [command for command in tb.command_log if command[1] == fault.replica]
    assert commands_seen(tb) == [(fault.replica, "resync")], f"commands {tb.command_log}"
    # Resynced at the commit that closes the faulty epoch, from a healthy source.
    _, _, _, epoch, source = resyncs[0]
    assert epoch == tb.program.checkpoint(fault.epoch)
    assert source != fault.replica
    await tb.check_registers()
    return tb


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_corrupted_beat(dut):
    await single_fault(dut, 201, Fault(1, kinds.CORRUPT_BEAT, epoch=4, offset=3, value=0x0001_0000))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_corrupted_marker_signature(dut):
    await single_fault(dut, 202, Fault(2, kinds.CORRUPT_MARKER, epoch=3, value=0x0100_0000))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_corrupted_marker_checkpoint(dut):
    await single_fault(dut, 203, Fault(0, kinds.CORRUPT_MARKER, epoch=5, value=0x0000_0001))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_missing_beat(dut):
    await single_fault(dut, 204, Fault(0, kinds.MISSING_BEAT, epoch=2, offset=1))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_stall_past_skew_limit(dut):
    await single_fault(dut, 205, Fault(2, kinds.STALL, epoch=5, offset=0))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_marker_without_last(dut):
    await single_fault(dut, 206, Fault(1, kinds.FRAMING, epoch=3, offset=2))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_marker_inside_packet(dut):
    # Every replica sends its marker after a beat without last, so the framing error is the
    # only difference: all three heads differ, every rollback repeats it, and the block
    # stops at the rollback limit.
    program = Program(207, 6)
    items = program.epoch(3)
    broken = list(items)
    broken[-2] = Beat(items[-2].data, 0, items[-2].dest, items[-2].user)
    program.patch(3, broken)
    tb = await setup(dut, seed=207, program=program)
    assert tb.expected.stopped == "rollback_limit"
    await tb.finish()
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_packet_over_length_limit(dut):
    # 257 beats of one packet in every replica is a framing error in each: all three differ,
    # every rollback repeats it and the block stops at the rollback limit.
    program = Program(208, 4, packets=(1, 1), beats=(257, 257))
    tb = await setup(dut, seed=208, program=program)
    assert tb.expected.stopped == "rollback_limit"
    await tb.finish(limit=40000)
    # The last commands and the empty egress are complete one replay before the stop.
    await regs.wait_stopped(tb)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_no_acknowledge_resync(dut):
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1)]
    tb = await setup(dut, seed=209, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(2, "resync"), (2, "resync")]
    assert tb.expected.live == (True, True, False)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_no_acknowledge_rollback(dut):
    faults = [*split(3, 1), Fault(2, kinds.NO_ACK, request=0)]
    tb = await setup(dut, seed=210, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    assert tb.expected.live == (True, True, False)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_epoch_overflow(dut):
    # Epochs of 24 beats against an epoch limit of 20: the 21st agreed beat overflows,
    # which is a split in which nobody leaves sync, and every re-execution overflows again
    # until the rollback limit stops the controller with the sink back-pressured.
    program = Program(211, 5, packets=(3, 3), beats=(8, 8))
    settings = Settings(epoch_limit=20, rollback_limit=2, restart_timeout=300)
    tb = await setup(dut, seed=211, program=program, settings=settings, tready=0.3)
    assert tb.expected.stopped == "rollback_limit"
    assert tb.expected.egress == program.data_beats(1)[:20]
    await tb.finish()
    await check_stopped_ports(tb)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_fault_acknowledge_held_high(dut):
    # A and B split, and C answers its rollback but never lowers acknowledge: the release
    # phase times out and C is retired, while A and B go on.
    faults = [*split(3, 1), Fault(2, kinds.HELD_ACK, request=0)]
    tb = await setup(dut, seed=212, faults=faults)
    assert tb.expected.live == (True, True, False)
    await tb.finish()
    assert_fault_free(tb)
    assert sorted(commands_seen(tb)) == [(0, "rollback"), (1, "rollback"), (2, "rollback")]
    await tb.check_registers()
