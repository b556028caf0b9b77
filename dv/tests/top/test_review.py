import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from faults import (
    fault_setup,
    FLIT_DATA,
    Faults,
    LinkCounter,
    UniformLoad,
    adopt_labels,
    commit_quietly,
    configure,
    covered_links,
    is_valid,
    mark_affected,
    resume_cycles,
    wait_labels,
    wait_register,
)
from tb import TEST_TIMEOUT_US, TestFailure, flit_value, setup, unsigned
from uk_model import SECONDARY, Header, Label, path_links, select_path
from uk_model.registers import part_command


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr6_multicast_trees_fork_and_meet(dut):
    tb = await setup(dut, seed=401)
    # Sources 1 and 3 to {0, 32}: both trees fork at stage 5 and meet in two stage-1 boxes.
    for source in (1, 3):
        for member in (0, 32):
            assert path_links(source, member, 6)[1] == member | 1
    for _ in range(3):
        tb.random_packet(1, 0, beats=16, tuser=0b100000)
        tb.random_packet(3, 0, beats=16, tuser=0b100000)
    await tb.drain(limit=8000)
    assert tb.board.good_copies == 12


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr7_broadcast_heads_compete(dut):
    tb = await setup(dut, seed=402)
    tb.tready_probability = 0.9
    sources = [0, 1, 2, 3, 17, 30, 45, 63]
    for round_index in range(2):
        for source in sources:
            tb.random_packet(source, tb.random.randrange(64), beats=16, tuser=0x3F)
        for source in range(64):
            if source not in sources:
                tb.random_packet(source, tb.random.randrange(64), beats=8)
    await tb.drain(limit=30000)
    assert tb.board.good_copies == 2 * (8 * 64 + 56)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr9_bypassed_stage0_multicast(dut):
    tb = await setup(dut, seed=403)
    await tb.commit_faults(stage0_box_fault=1 << 2)
    leaks = []

    # Stage-1 output link 4 feeds ejection 4 directly while box 2 is bypassed.
    link = tb.link_flit(1, 4)

    def watch(cycle):
        value = unsigned(link)
        valid, vc, head = value >> 38 & 1, value >> 37 & 1, value >> 36 & 1
        if valid and head and not vc:
            header = Header.decode(value >> 1 & 0xFFFFFFFF)
            if header.dest != 4:
                leaks.append((cycle, header.source, header.dest))

    tb.cycle_hooks.append(watch)
    for _ in range(3):
        frame = tb.random_packet(0, 5, tuser=0b000010)
        await tb.drain(limit=4000)
        assert frame.record.outcome.delivery == {5, 7}
        assert set(frame.record.delivered) == {5, 7}
    tb.cycle_hooks.remove(watch)
    assert not leaks, f"heads for another port on the link to port 4: {leaks[:5]}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr13_overlength_packet(dut):
    tb = await setup(dut, seed=404)
    tb.random_packet(10, 20, beats=17)
    await tb.drain(limit=3000)
    assert [(port, code, dest) for _, port, code, dest in tb.status_events] == [(10, 3, 20)]
    frame = tb.random_packet(10, 20, beats=4)
    await tb.drain(limit=3000)
    assert 20 in frame.record.delivered
    # An over-length packet well behind a normal one and followed by another
    tb.random_packet(10, 20, beats=16)
    tb.random_packet(10, 20, beats=20)
    last = tb.random_packet(10, 20, beats=1)
    await tb.drain(limit=3000)
    assert 20 in last.record.delivered
    tb.log.info(f"error-flagged copies seen: {len(tb.board.errored_copies)}")


# FAULT AND RECOVERY FINDINGS
FAST_WATCHDOG = 64
STUCK_BIT = FLIT_DATA + 10
RECOVERY_LIMIT = 1500


async def check_fabric_settled(tb, limit=4000):
    await wait_register(tb, "STAGEM_ACTIVE", lambda value: value == tb.config.stagem_enable_mask(), limit)
    full = (1 << (tb.num_ports // 2)) - 1
    await wait_register(tb, "STAGE0_ACTIVE", lambda value: value == full & ~tb.config.stage0_bypass_mask(), limit)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr1_stage0_fault_with_slow_consumer(dut):
    tb = await fault_setup(dut, seed=411)
    tb.board.allow_error_copies = True
    box, slow = 7, 14  # port 14 is behind the box that is bypassed
    tb.egress_hold = 1 << slow
    load = UniformLoad(tb, 0.25)
    await tb.cycles(200)
    await commit_quietly(tb, stage0_box_fault=1 << box)
    await tb.cycles(3000)
    tb.egress_hold = 0
    await tb.cycles(200)
    load.stop()
    await tb.drain(limit=10000)
    await check_fabric_settled(tb)
    assert not tb.status_events, f"refusals of reachable pairs: {tb.status_events[:5]}"
    assert tb.board.good_copies > 0


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr2_stale_copy_after_four_bumps(dut):
    tb = await fault_setup(dut, seed=412)
    faults = Faults(tb)
    source, member, other = 0, 1, 5
    held_at = 0  # port 0's consumer stops, and worms to it hold stage-1 link 0
    fillers = (6, 10, 14, 18, 22)
    first, second, third = Label(stage=2, link=0), Label(stage=4, link=40), Label(stage=3, link=48)
    for filler in fillers:
        assert path_links(filler, held_at, 6)[1] == 0
        assert all(label.link not in (path_links(filler, held_at, 6)[label.stage],
                                      path_links(held_at, filler, 6)[label.stage])
                   for label in (first, second, third))
    assert path_links(source, member, 6)[first.stage] == first.link

    tb.egress_hold = 1 << held_at
    for filler in fillers:
        tb.random_packet(filler, held_at, beats=16)
    await tb.cycles(150)
    multicast = tb.random_packet(source, member, beats=2, tuser=0b000100)  # members 1 and 5
    await tb.cycles(200)
    assert other in multicast.record.delivered, "the branch to port 5 did not arrive"
    assert member not in multicast.record.delivered, "the copy to port 1 was not held"

    # Bump 1 moves pair 0 to 1 to its secondary path. Its labels wait until the stage-m boxes
    # of the fillers' ports have switched, which is after their consumer starts again.
    await commit_quietly(tb, labels=[first])
    await tb.cycles(300)
    unicast = tb.random_packet(source, member, beats=3)
    await tb.cycles(200)

    # Bumps 2 and 3 by software and bump 4 by an automatic label, all while the stale copy is
    # held. A bump may wait until no head of the previous generation is held.
    tb.board.allow_error_copies = True
    await commit_quietly(tb, labels=[first, second])
    await tb.cycles(100)
    await commit_quietly(tb, labels=[first])
    await tb.cycles(100)
    stuck = faults.stuck_bit(third.stage, third.link, STUCK_BIT, 1)
    for _ in range(6):
        tb.random_packet(16, 50, beats=4)
    await tb.cycles(800)

    # The stale tree copy leaves when port 0's consumer starts again.
    tb.egress_hold = 0
    labels, _ = await wait_labels(tb, covered_links([first, third], 6), limit=2500)
    stuck.stop()
    tb.config.labels = labels
    last = tb.random_packet(source, member, beats=3)
    await tb.drain(limit=8000)
    assert set(multicast.record.delivered) == {member, other}
    assert member in unicast.record.delivered and member in last.record.delivered


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr3_clear_labels_under_traffic(dut):
    tb = await fault_setup(dut, seed=413)
    labels = [Label(stage=3, link=0b001010, box=True), Label(stage=1, link=0b100111), Label(stage=5, link=0b110001)]
    await tb.commit_faults(labels=labels)
    load = UniformLoad(tb, 0.25, beats=(1, 8))
    await tb.cycles(400)
    counter = LinkCounter(tb, [(0, port) for port in range(tb.num_ports)] + [(6, port) for port in range(tb.num_ports)])
    await commit_quietly(tb)
    await tb.cycles(1200)
    load.stop()
    await tb.drain(limit=8000)
    counter.stop()
    await check_fabric_settled(tb)
    tb.log.info(f"{counter.heads} heads counted while the labels were cleared")
    assert counter.heads > 0
    # The fabric may close a worm at a switched stage-m link, but none may reach an egress.
    at_egress = [entry for entry in counter.aborted if entry[1][0] == 0]
    assert not at_egress, f"aborted tails on ejection links: {at_egress[:5]}"
    # Clearing labels bumps the generation, and the sources resend what is outstanding in
    # the new one. No packet may be resent in the generation it was first sent in.
    def send(header):
        return header.source, header.dest, header.seq, header.gen

    first_sends = {send(header) for _, _, header in counter.headers if not header.retransmit}
    old_generation = [(cycle, key, send(header)) for cycle, key, header in counter.headers
                      if header.retransmit and send(header) in first_sends]
    assert not old_generation, f"resent in the generation of a first send: {old_generation[:5]}"
    assert not tb.board.errored_copies


# LINK_EVENT[p]: injection link in [3:0], ejection link in [11:8], each as parity, misroute,
# watchdog and overflow from bit 0 up (register map).
INJECTION_WATCHDOG = 1 << 2
EJECTION_OVERFLOW = 1 << 11


def event_register(tb, port):
    """The per-port link event register that the map gives for a port."""
    name = f"LINK_EVENT{port}"
    if name not in tb.registers:
        raise TestFailure(f"the register map has no {name}")
    return name


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr4_injection_watchdog_counted(dut):
    tb = await fault_setup(dut, seed=414)
    faults = Faults(tb)
    await configure(tb, watchdog=FAST_WATCHDOG)
    port = 9
    name = event_register(tb, port)
    before = await tb.read(name)
    dead = faults.dead_link(6, port)
    for _ in range(3):
        tb.random_packet(port, 40, beats=8)
    await tb.cycles(6 * FAST_WATCHDOG)
    await dead.finish()
    after = await tb.read(name)
    assert not before & INJECTION_WATCHDOG and after & INJECTION_WATCHDOG, \
        f"{name} did not record the injection-link watchdog ({before:#x} then {after:#x})"
    await tb.drain(limit=6000)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr4_ejection_overflow_counted(dut):
    tb = await fault_setup(dut, seed=415)
    port = 27
    name = event_register(tb, port)
    before = await tb.read(name)
    tb.egress_hold = 1 << port
    for source in (1, 2, 3, 4):
        tb.random_packet(source, port, beats=16)
    await tb.cycles(300)
    injected = Faults(tb)._start(
        0, port, "flit", lambda value, cycle: None if is_valid(value) else flit_value(0x5A5A5A5A), 1, "extra"
    )
    await injected.task
    await tb.cycles(4)
    after = await tb.read(name)
    assert injected.changed == 1
    assert not before & EJECTION_OVERFLOW and after & EJECTION_OVERFLOW, \
        f"{name} did not record the flit at a full receiver ({before:#x} then {after:#x})"
    tb.egress_hold = 0
    tb.board.allow_error_copies = True
    await tb.drain(limit=6000)


async def raw_write(tb, name, value):
    """One privileged APB write driven directly, returning PSLVERR, so a refusal is seen either way."""
    dut = tb.dut
    await FallingEdge(dut.clk_i)
    dut.apb_psel_i.value = 1
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 1
    dut.apb_paddr_i.value = tb.registers[name].address
    dut.apb_pwdata_i.value = value
    dut.apb_pstrb_i.value = 0xF
    dut.apb_pprot_i.value = 0b011
    await FallingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1
    # PREADY is sampled in the middle of the cycle, so the transfer is held through the
    # edge that completes it.
    for _ in range(16):
        await ReadOnly()
        if unsigned(dut.apb_pready_o):
            error = unsigned(dut.apb_pslverr_o)
            break
        await FallingEdge(dut.clk_i)
    else:
        raise TestFailure(f"cycle watchdog: no PREADY for a write to {name}")
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 0
    return error


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr6_watchdog_zero_refused(dut):
    tb = await fault_setup(dut, seed=416)
    await tb.commit_faults(labels=[Label(stage=2, link=17)])
    await tb.write("WATCHDOG_LIMIT", 0)
    # The shadow takes the value, and the commit that would put it in use is refused.
    refused = await raw_write(tb, "CFG_COMMIT", 1)
    await tb.write("WATCHDOG_LIMIT", 512)
    await tb.write("CFG_COMMIT", 1)

    # The other order: a label published while the watchdog is off is refused too.
    await tb.commit_faults()
    await tb.write("WATCHDOG_LIMIT", 0)
    await tb.write("CFG_COMMIT", 1)
    await tb.write("SW_LABEL0", Label(stage=2, link=17).to_register())
    refused_label = await raw_write(tb, "FAULT_COMMIT", 1)
    await tb.cycles(8)
    published = await tb.read("LABEL0")
    assert refused, "CFG_COMMIT of watchdog limit 0 with a label held answered without PSLVERR"
    assert refused_label and published == 0, (
        f"FAULT_COMMIT of a label with the watchdog off: PSLVERR {refused_label}, LABEL0 {published:#x}"
    )


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr1_enable_stagem_under_traffic(dut):
    tb = await fault_setup(dut, seed=421)
    tb.tready_probability = 0.7
    for source in range(tb.num_ports):
        for _ in range(3):
            tb.random_packet(source, source ^ 5, beats=16)
            tb.random_packet(source, tb.random.randrange(tb.num_ports), beats=8)
    await tb.cycles(150)
    await commit_quietly(tb, labels=[Label(stage=4, link=21)])
    await tb.drain(limit=15000)
    await check_fabric_settled(tb)
    assert not tb.status_events


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr2_bypass_behind_full_receiver(dut):
    tb = await fault_setup(dut, seed=422)
    tb.board.allow_error_copies = True  # worms cut by the switch end with the error flag and are resent
    box, port = 1, 2
    tb.egress_hold = 1 << port
    for source in range(0, tb.num_ports, 4):
        tb.random_packet(source, port, beats=16)
        tb.random_packet(source, port + 1, beats=16)
    await tb.cycles(200)
    await commit_quietly(tb, stage0_box_fault=1 << box)
    await tb.cycles(400)
    tb.egress_hold = 0
    await tb.drain(limit=8000)
    await check_fabric_settled(tb)
    assert not tb.status_events


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr4_fault_beside_waiting_partition_command(dut):
    tb = await fault_setup(dut, seed=423)
    await tb.set_partitions([0x1F] * 64)
    tb.board.allow_error_copies = True
    faults = Faults(tb)
    slow = 3
    tb.egress_hold = 1 << slow
    for source in range(0, 32, 2):
        tb.random_packet(source, slow, beats=16)
    load = UniformLoad(tb, 0.3, ports=range(32, 64))
    await tb.cycles(300)

    # The command on half 0 waits for port 3, and a label in half 1 must not wait behind it.
    for port in range(32):
        await tb.write(f"PART_MASK{port}", 0x1F)
    await tb.write("PART_CMD", part_command(0, 0x1F))
    stage, link = 3, 0b101101
    start = tb.cycle
    affected = mark_affected(tb, {(stage, link)})
    faults.stuck_bit(stage, link, STUCK_BIT, 1)
    await adopt_labels(tb, {(stage, link)}, limit=RECOVERY_LIMIT)
    await tb.cycles(max(0, start + RECOVERY_LIMIT - tb.cycle))
    load.stop()
    worst = resume_cycles(tb, affected, start)
    tb.log.info(f"half 1 resumed within {worst} cycles beside the waiting command (make test)")
    assert worst <= RECOVERY_LIMIT
    tb.egress_hold = 0
    await tb.drain(limit=8000)
    await faults.stop_all()
    status = await tb.wait_partition_command(200)
    assert status & 0x7 == 0x2, f"PART_STATUS {status:#x}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr5_merge_recomputes_enables(dut):
    tb = await fault_setup(dut, seed=424)
    await tb.set_partitions([0x1F] * 64)
    await tb.commit_faults(labels=[Label(stage=1, link=2)])
    assert await tb.read("STAGEM_ENABLE") == 0xFFFF
    await tb.set_partitions([0x3F] * 64)
    await check_fabric_settled(tb)
    assert await tb.read("STAGEM_ENABLE") == tb.config.stagem_enable_mask() == 0xFFFFFFFF
    for source in range(32, 64, 2):
        for dest in (2, 3):
            assert select_path(tb.config, source, dest) == SECONDARY
            tb.random_packet(source, dest, beats=4)
    await tb.drain(limit=6000)
    assert not tb.status_events, f"refusals after the merge: {tb.status_events[:5]}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_dr12_frozen_receiver_labelled(dut):
    tb = await fault_setup(dut, seed=425)
    faults = Faults(tb)
    await configure(tb, watchdog=FAST_WATCHDOG)
    tb.board.allow_error_copies = True
    stage, link = 3, 22
    # The receiver keeps what it holds and neither takes a flit nor returns a credit.
    frozen = [faults.frozen_receiver(stage, link), faults.dead_link(stage, link)]
    crossing = [(source, dest) for source in range(6, 64, 8) for dest in range(16, 24)]
    assert all(path_links(source, dest, 6)[stage] == link for source, dest in crossing)
    for source, dest in crossing[::3]:
        tb.random_packet(source, dest, beats=8)
    waited = await adopt_labels(tb, {(stage, link)}, limit=4000)
    tb.log.info(f"frozen receiver on ({stage}, {link}) labelled after {waited} cycles")
    await tb.drain(limit=8000)
    for tamper in frozen:
        tamper.stop()
