import cocotb

from tb import TEST_TIMEOUT_US, assert_fault_free, commands_seen, setup
from uk_ls_model import Fault, Program, Settings
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import split


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_three_equal(dut):
    tb = await setup(dut, seed=101)
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == []
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_two_equal_one_dissent(dut):
    tb = await setup(dut, seed=102, faults=[Fault(2, kinds.CORRUPT_BEAT, epoch=3, offset=2, value=0x10)])
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(2, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_three_different_split(dut):
    faults = split(3, 1)
    tb = await setup(dut, seed=103, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    assert sorted(commands_seen(tb)) == [(0, "rollback"), (1, "rollback"), (2, "rollback")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_pair_agrees_one_timed_out(dut):
    tb = await setup(dut, seed=104, faults=[Fault(1, kinds.STALL, epoch=2, offset=3)])
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(1, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_pair_differs_one_timed_out(dut):
    faults = [Fault(1, kinds.STALL, epoch=2, offset=3), Fault(0, kinds.CORRUPT_BEAT, epoch=2, offset=3)]
    tb = await setup(dut, seed=105, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    assert sorted(commands_seen(tb)) == [(0, "rollback"), (1, "rollback"), (2, "rollback")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_two_in_sync_differ(dut):
    # C leaves sync at offset 0, then A and B disagree later in the same epoch.
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=3, offset=0), Fault(0, kinds.CORRUPT_BEAT, epoch=3, offset=4)]
    program = Program(106, 8, packets=(2, 4))
    tb = await setup(dut, seed=106, program=program, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    assert sorted(commands_seen(tb)) == [(0, "rollback"), (1, "rollback"), (2, "rollback")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_lone_head_of_three_discarded(dut):
    program = Program(107, 8, long_gaps=[(3, 2)])
    tb = await setup(dut, seed=107, program=program,
                     faults=[Fault(0, kinds.EXTRA_BEAT, epoch=3, offset=2, value=0xDEADBEEF)])
    assert tb.expected.counters[("lone_discard", 0)] == 1
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(0, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_lone_head_of_two_splits(dut):
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=3, offset=0), Fault(1, kinds.STALL, epoch=3, offset=2)]
    program = Program(108, 8, packets=(2, 4))
    tb = await setup(dut, seed=108, program=program, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    assert sorted(commands_seen(tb)) == [(0, "rollback"), (1, "rollback"), (2, "rollback")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_single_replica(dut):
    # B and C never answer the rollback after a split and are retired; A goes on alone.
    faults = [*split(2, 0),
              Fault(1, kinds.NO_ACK, request=0), Fault(2, kinds.NO_ACK, request=0)]
    tb = await setup(dut, seed=109, faults=faults, settings=Settings(single_allowed=True, restart_timeout=300))
    assert tb.expected.live == (True, False, False)
    await tb.finish()
    assert_fault_free(tb)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_every_field_compared(dut):
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=2, offset=0, value=1, field="last"),
              Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=1, value=0x20, field="dest"),
              Fault(2, kinds.CORRUPT_BEAT, epoch=4, offset=2, value=0x20, field="user"),
              Fault(0, kinds.CORRUPT_BEAT, epoch=5, offset=0, value=0x8000_0000)]
    tb = await setup(dut, seed=110, faults=faults)
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(0, "resync"), (1, "resync"), (2, "resync"), (0, "resync")]
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_vote_two_of_two_equal(dut):
    # C disagrees on the first marker and never answers its resyncs, so it is retired and
    # every later beat is voted by A and B alone.
    faults = [Fault(2, kinds.CORRUPT_MARKER, epoch=0, value=1 << 20), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1)]
    tb = await setup(dut, seed=111, faults=faults)
    assert tb.expected.live == (True, True, False)
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == [(2, "resync"), (2, "resync")]
    await tb.check_registers()
