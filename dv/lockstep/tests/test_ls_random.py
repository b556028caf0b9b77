import random

import cocotb

from tb import TEST_TIMEOUT_US, assert_fault_free, scale, setup
from uk_ls_model import Fault, Program, Settings
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import command_faults, random_schedule

ACK_DELAYS = (1, 60)
SETTINGS = dict(rollback_limit=8, restart_timeout=300)


def epochs():
    return max(6, int(16 * scale()))


async def random_run(dut, seed, live, tready, extra=(), single=False):
    rng = random.Random(seed)
    program = Program(seed, epochs(), packets=(1, 5))
    schedule = list(extra) + random_schedule(rng, program, live=live, first_epoch=2 if live < 3 else 1)
    settings = Settings(single_allowed=single, **SETTINGS)
    tb = await setup(dut, seed=seed, program=program, faults=schedule, settings=settings, tready=tready,
                     jitter=0.1, ack_delay=ACK_DELAYS)
    tb.log.info(f"schedule: {schedule}")
    assert tb.expected.stopped is None, f"schedule stops the model: {tb.expected.stopped}"
    await tb.finish(limit=60000)
    assert_fault_free(tb)
    await tb.check_registers()
    return tb


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_random_three_live(dut):
    await random_run(dut, 401, live=3, tready=0.6)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_random_three_live_second_seed(dut):
    await random_run(dut, 402, live=3, tready=0.4)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_random_three_live_ready_sink(dut):
    await random_run(dut, 403, live=3, tready=1.0)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_random_three_live_unanswered_requests(dut):
    seed = 404
    rng = random.Random(seed + 1000)
    await random_run(dut, seed, live=3, tready=0.7, extra=command_faults(rng, requests=6, rate=0.15))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_random_two_live(dut):
    # C disagrees on the first marker and never answers either resync, so it is retired
    # before the first data beat.
    retire_c = [Fault(2, kinds.CORRUPT_MARKER, epoch=0, value=1 << 20), Fault(2, kinds.NO_ACK, request=0),
                Fault(2, kinds.NO_ACK, request=1)]
    tb = await random_run(dut, 405, live=2, tready=0.6, extra=retire_c)
    assert tb.expected.live == (True, True, False)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_random_one_live(dut):
    # B and C disagree with A and with each other on the first data beat, and neither
    # answers the rollback, so A runs alone in single-replica operation.
    retire_bc = [Fault(1, kinds.CORRUPT_BEAT, epoch=1, offset=0, value=1),
                 Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=0, value=2),
                 Fault(1, kinds.NO_ACK, request=0), Fault(2, kinds.NO_ACK, request=0)]
    tb = await random_run(dut, 406, live=1, tready=0.6, extra=retire_bc, single=True)
    assert tb.expected.live == (True, False, False)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_random_reset_mid_traffic(dut):
    seed = 407
    rng = random.Random(seed)
    program = Program(seed, epochs() + 6, packets=(1, 5))
    schedule = random_schedule(rng, program)
    tb = await setup(dut, seed=seed, program=program, faults=schedule, tready=0.6, jitter=0.1,
                     ack_delay=ACK_DELAYS, settings=Settings(**SETTINGS))
    target = len(tb.expected.egress) // 3 + rng.randrange(20)
    while len(tb.egress) < target:
        await tb.cycles(1)
    await tb.reset(cycles=rng.randint(1, 6))
    await tb.configure()
    await tb.finish(limit=60000)
    first = min(tb.expected.epoch_map.values())
    assert tb.expected.egress == program.stream(first + 1)
    await tb.check_registers()
