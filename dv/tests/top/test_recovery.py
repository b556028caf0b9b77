import cocotb

from faults import (
    fault_setup,
    FLIT_DATA,
    Faults,
    UniformLoad,
    accepted_load,
    adopt_labels,
    box_output_links,
    check_no_labels,
    mark_affected,
    published_labels,
    resume_cycles,
)
from tb import TEST_TIMEOUT_US
from uk_model import Label

OFFERED_LOAD = 0.60  # flits per port per cycle at the ingress
RECOVERY_LIMIT = 1500  # cycles, from the requirements
MAKE_TARGET = "make test"
STUCK_BIT = FLIT_DATA + 10


async def recovery_run(dut, seed, name, inject, expected_links):
    tb = await fault_setup(dut, seed=seed)
    tb.board.allow_error_copies = True
    faults = Faults(tb)
    load = UniformLoad(tb, OFFERED_LOAD)
    await tb.cycles(800)
    before = accepted_load(tb, 300, tb.cycle)

    start = tb.cycle
    affected = mark_affected(tb, expected_links)
    inject(faults)
    waited = await adopt_labels(tb, expected_links, limit=RECOVERY_LIMIT)
    await tb.cycles(max(0, start + RECOVERY_LIMIT - tb.cycle))
    after = accepted_load(tb, start, tb.cycle)
    load.stop()
    await tb.drain(limit=15000)
    await faults.stop_all()

    worst = resume_cycles(tb, affected, start)
    offered = load.offered_flits / (tb.num_ports * load.cycles)
    tb.log.info(
        f"recovery after a {name} ({MAKE_TARGET}): {len(affected)} affected flows resumed within "
        f"{worst} cycles (limit {RECOVERY_LIMIT}), labelled after {waited} cycles, offered load "
        f"{offered:.2f}, accepted load {before:.3f} before and {after:.3f} after the fault, "
        f"{len(tb.board.errored_copies)} error-flagged copies discarded"
    )
    assert affected, "no flow had packets outstanding across the fault"
    assert worst <= RECOVERY_LIMIT, f"affected flows resumed after {worst} cycles"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_recovery_link_fault(dut):
    stage, link = 3, 42
    await recovery_run(
        dut, 501, f"link fault on ({stage}, {link})",
        lambda faults: faults.stuck_bit(stage, link, STUCK_BIT, 1),
        {(stage, link)},
    )


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_recovery_box_fault(dut):
    stage, box = 3, 9
    links = {(stage, link) for link in box_output_links(stage, box, 6)}
    await recovery_run(
        dut, 502, f"box fault in stage-{stage} box {box}",
        lambda faults: faults.stuck_box(stage, box, STUCK_BIT, 1),
        links,
    )


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_reset_in_recovery(dut):
    tb = await fault_setup(dut, seed=503)
    tb.board.allow_error_copies = True
    faults = Faults(tb)
    load = UniformLoad(tb, OFFERED_LOAD)
    await tb.cycles(400)
    stage, link = 4, 9
    faults.stuck_bit(stage, link, STUCK_BIT, 1)
    await adopt_labels(tb, {(stage, link)}, limit=RECOVERY_LIMIT)

    # Resends on the new paths are under way when reset comes, and the fault goes with it.
    await tb.cycles(30)
    load.stop()
    await faults.stop_all()
    await tb.reset(cycles=8, abandon=True)
    tb.config.labels = [None] * 8
    assert [label for label in await published_labels(tb) if label] == [], "labels survive reset"
    for name in ("STAGEM_ENABLE", "STAGE0_BYPASS", "CRITERION_FAIL", "FAULT_STATUS"):
        value = await tb.read(name)
        assert value == 0, f"{name} = {value:#x} after reset"

    load = UniformLoad(tb, 0.3)
    await tb.cycles(600)
    load.stop()
    await tb.drain(limit=8000)
    await check_no_labels(tb, "after reset in recovery")
    tb.check()
    assert tb.board.good_copies > 0
    assert Label(stage, link) not in tb.config.labels
