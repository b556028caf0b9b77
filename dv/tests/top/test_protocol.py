import cocotb

from faults import (
    fault_setup,
    FLIT_HEAD,
    FLIT_VC,
    Faults,
    HeadLog,
    Probe,
    bit,
    commit_quietly,
    configure,
    head_header,
    is_valid,
    wait_register,
)
from tb import TEST_TIMEOUT_US
from uk_model import Label, pair_reachable, path_links

STAGE_M = 6
SEQ_MASK = 0xF  # unicast numbers are the low four bits
LONG_WATCHDOG = 4000  # above every hold below


def data_heads_from(source, dest):
    return lambda header, cycle: not header.ack and header.source == source and header.dest == dest


def acks_from(source, dest):
    return lambda header, cycle: header.ack and header.source == source and header.dest == dest


def drop_data(faults, source, select, count=None):
    """Drop worms from a source on both stage-m output links it can use."""
    return [faults.drop_worms(STAGE_M, link, select, count) for link in (source, source ^ 1)]


def dropped(tampers):
    return sorted(
        ((cycle, header) for tamper in tampers for cycle, header in tamper.state["dropped"]),
        key=lambda entry: entry[0],
    )


async def submitted(tb, *frames):
    """Wait until the ingress has offered the first beat of each frame, so it has a record."""
    start = tb.cycle
    while any(frame.record is None for frame in frames):
        assert tb.cycle - start <= 500, "cycle watchdog: frames not offered at the ingress"
        await tb.cycles(1)


async def wait_status(tb, count, limit):
    start = tb.cycle
    while len(tb.status_events) < count:
        assert tb.cycle - start <= limit, f"cycle watchdog: {len(tb.status_events)} of {count} reports after {limit}"
        await tb.cycles(1)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc1_resync_four_ahead(dut):
    tb = await fault_setup(dut, seed=601)
    faults = Faults(tb)
    heads = HeadLog(tb, 0)
    drops = drop_data(faults, 0, data_heads_from(0, 1), count=4)
    lost = [tb.random_packet(0, 1, beats=2) for _ in range(4)]
    await tb.cycles(60)
    assert len(dropped(drops)) == 4, "the four heads were not dropped"
    for frame in lost:
        tb.board.allow_status(frame.record, 5)

    # Stage-m box 0 out and a label on the primary path leave 0 to 1 with no path.
    await tb.commit_faults(labels=[Label(stage=3, link=0)], stagem_box_fault=1, settle=100)
    assert not pair_reachable(tb.config, 0, 1)
    await wait_status(tb, 4, limit=2000)
    assert [(port, code, dest) for _, port, code, dest in tb.status_events] == [(0, 5, 1)] * 4
    await tb.commit_faults(settle=100)

    start = tb.cycle
    fifth = tb.random_packet(0, 1, beats=2)
    sixth = tb.random_packet(0, 1, beats=2)
    await tb.drain(limit=3000)
    first_seq = dropped(drops)[0][1].seq
    sent = heads.to(1, after=start)
    assert sent and sent[0].resync, f"fifth packet sent without the resync flag: {sent[:1]}"
    assert sent[0].seq & SEQ_MASK == (first_seq + 4) & SEQ_MASK, f"fifth number {sent[0].seq}, first {first_seq}"
    assert 1 in fifth.record.delivered and 1 in sixth.record.delivered
    heads.stop()


async def pc2_run(dut, seed, drop_resync):
    tb = await fault_setup(dut, seed=seed)
    faults = Faults(tb)
    await configure(tb, watchdog=LONG_WATCHDOG, timeout=200, retry=1)
    heads = HeadLog(tb, 0)
    first = {}

    # Every copy of A goes; the first resync copy of B goes too, or meets a bump.
    def select(header, cycle):
        seq = header.seq & SEQ_MASK
        first.setdefault("seq", seq)
        if seq == first["seq"]:
            return True
        if seq == (first["seq"] + 1) & SEQ_MASK and header.resync and "resync" not in first:
            first["resync"] = cycle
            return drop_resync
        return False

    drops = drop_data(faults, 0, lambda header, cycle: data_heads_from(0, 1)(header, cycle) and select(header, cycle))
    packet_a = tb.random_packet(0, 1, beats=2)
    packet_b = tb.random_packet(0, 1, beats=2)
    await submitted(tb, packet_a)
    tb.board.allow_status(packet_a.record, 4)
    if not drop_resync:
        start = tb.cycle
        while "resync" not in first:
            assert tb.cycle - start < 6000, "cycle watchdog: no resync copy of B"
            await tb.cycles(1)
        await commit_quietly(tb, labels=[Label(stage=3, link=40)])
    await tb.drain(limit=6000)
    assert [(port, code, dest) for _, port, code, dest in tb.status_events] == [(0, 4, 1)]
    assert 1 in packet_b.record.delivered and 1 not in packet_a.record.delivered
    report = tb.status_events[0][0]
    copies = [(cycle, header) for cycle, header in heads.entries + dropped(drops) if header.dest == 1]
    later = [header for cycle, header in sorted(copies, key=lambda entry: entry[0])
             if cycle >= report and header.seq & SEQ_MASK != first["seq"]]
    assert later and all(header.resync for header in later), f"copies of B after the report: {later}"
    if drop_resync:
        assert len(later) >= 2, "B was delivered from the copy that was dropped"
    else:
        tb.log.info(f"copies of B after the report, generations {[header.gen for header in later]}")
    heads.stop()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc2_resync_on_resend(dut):
    await pc2_run(dut, 602, drop_resync=True)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc2_resync_copy_meets_bump(dut):
    await pc2_run(dut, 603, drop_resync=False)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc3_multicast_to_given_up_member(dut):
    tb = await fault_setup(dut, seed=604)
    faults = Faults(tb)
    await configure(tb, timeout=200, retry=1)
    heads = HeadLog(tb, 0)
    acks = faults.drop_worms(STAGE_M, 3, acks_from(3, 0), vc=1)
    first = tb.random_packet(0, 1, beats=3, tuser=0b000010)
    await submitted(tb, first)
    # The retry limit ends the multicast with one report for tdest and gives up member 3.
    tb.board.allow_status(first.record, 4)
    await wait_status(tb, 1, limit=3000)
    acks.stop()
    assert [(port, code, dest) for _, port, code, dest in tb.status_events] == [(0, 4, 1)], tb.status_events
    assert set(first.record.delivered) == {1, 3}

    start = tb.cycle
    second = tb.random_packet(0, 1, beats=3, tuser=0b000010)
    await tb.drain(limit=4000)
    assert set(second.record.delivered) == {1, 3}
    sent = [header for cycle, header in heads.entries if cycle >= start]
    assert not [header for header in sent if header.bcast], "a tree was sent to a given-up member"
    to_three = [header for header in sent if header.dest == 3]
    assert to_three and all(not header.multicast_space and header.resync for header in to_three), (
        f"copies to port 3: {to_three}"
    )
    heads.stop()


async def held_copy_run(dut, seed, bumps):
    tb = await fault_setup(dut, seed=seed)
    faults = Faults(tb)
    await configure(tb, watchdog=LONG_WATCHDOG)
    source, member, other, filler = 0, 1, 5, 2
    held = (1, 0)  # stage-1 output link 0, on the branch to port 1 after the fork at stage 2
    label = Label(stage=3, link=0)
    assert path_links(source, member, 6)[held[0]] == held[1] == path_links(filler, 0, 6)[held[0]]
    assert path_links(source, member, 6)[label.stage] == label.link
    assert path_links(source, member, 6, secondary=True)[held[0]] != held[1]

    # A worm from port 2 to port 0 takes the link's credits and then holds its output.
    hold = faults.withhold_credits(*held)
    tb.random_packet(filler, 0, beats=16)
    await tb.cycles(80)
    multicast = tb.random_packet(source, member, beats=2, tuser=0b000100)
    await tb.cycles(150)
    assert other in multicast.record.delivered and member not in multicast.record.delivered, (
        f"copy to port 1 not held: delivered at {sorted(multicast.record.delivered)}"
    )

    await commit_quietly(tb, labels=[label])
    await wait_register(tb, "STAGEM_ACTIVE", lambda value: value & 1, limit=1000)
    await tb.cycles(200)
    assert member in multicast.record.delivered, "no fresh copy on the secondary path"
    unicast = tb.random_packet(source, member, beats=2)
    await tb.cycles(150)
    assert member in unicast.record.delivered
    for step in range(bumps - 1):
        await commit_quietly(tb, labels=[] if step % 2 == 0 else [label])
        await tb.cycles(60)
    hold.release()
    await tb.drain(limit=4000)
    assert hold.state["held"] == 0


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc4_stale_multicast_copy(dut):
    await held_copy_run(dut, 605, bumps=1)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc5_generation_three_bumps(dut):
    await held_copy_run(dut, 606, bumps=3)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc6_multicast_numbers(dut):
    tb = await fault_setup(dut, seed=607)
    frames = [tb.random_packet(0, 2 * j, beats=1, tuser=0b000001) for j in range(32)]
    for j in range(16):
        tb.random_packet(0, 4 * j + 2, beats=1)
        tb.random_packet(0, 4 * j + 3, beats=1)
        frames.append(tb.random_packet(0, 4 * j, beats=1, tuser=0b000011))
    frames.append(tb.random_packet(0, 0, beats=1, tuser=0x3F))
    await tb.drain(limit=12000)
    for frame in frames:
        assert set(frame.record.delivered) == set(frame.record.outcome.delivery)
    assert not tb.status_events


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc7_retry_limit_oldest_first(dut):
    tb = await fault_setup(dut, seed=608)
    faults = Faults(tb)
    await configure(tb, timeout=200, retry=2)
    heads = HeadLog(tb, 0)
    first = {}

    # The first copy of A goes through; B and C never do until both are reported.
    def select(header, cycle):
        if not data_heads_from(0, 1)(header, cycle):
            return False
        seq = header.seq & SEQ_MASK
        first.setdefault("seq", seq)
        return seq in ((first["seq"] + 1) & SEQ_MASK, (first["seq"] + 2) & SEQ_MASK)

    drops = drop_data(faults, 0, select)
    ack = faults.drop_worms(STAGE_M, 1, acks_from(1, 0), count=1, vc=1)
    packet_a, packet_b, packet_c = (tb.random_packet(0, 1, beats=2) for _ in range(3))
    await submitted(tb, packet_a, packet_b, packet_c)
    tb.board.allow_status(packet_b.record, 4)
    tb.board.allow_status(packet_c.record, 4)
    await wait_status(tb, 2, limit=6000)
    for tamper in drops:
        tamper.stop()
    assert [(port, code, dest) for _, port, code, dest in tb.status_events] == [(0, 4, 1)] * 2
    assert len(ack.state["dropped"]) == 1

    # After the first report the oldest left is C, so its copies carry the resync flag.
    report = tb.status_events[0][0]
    copies = sorted(heads.entries + dropped(drops), key=lambda entry: entry[0])
    between = [header for cycle, header in copies
               if cycle >= report and header.dest == 1 and header.seq & SEQ_MASK != first["seq"]]
    assert between and between[0].seq & SEQ_MASK == (first["seq"] + 2) & SEQ_MASK and between[0].resync, (
        f"first copy after the first report: {between[:1]}"
    )
    after = tb.random_packet(0, 1, beats=2)
    await tb.drain(limit=3000)
    assert 1 in packet_a.record.delivered and 1 in after.record.delivered
    heads.stop()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_pc8_state_pipeline_back_to_back(dut):
    tb = await fault_setup(dut, seed=609)
    heads = HeadLog(tb, 0)

    # Back-to-back sends, then two with one idle cycle between
    start = tb.cycle
    for _ in range(2):
        tb.random_packet(0, 1, beats=1)
    await tb.drain(limit=500)
    numbers = [header.seq & SEQ_MASK for header in heads.to(1, after=start)]
    assert len(numbers) == 2 and numbers[1] == (numbers[0] + 1) & SEQ_MASK, f"numbers {numbers}"
    tb.random_packet(0, 1, beats=1)
    await tb.cycles(2)
    tb.random_packet(0, 2, beats=1)
    await tb.drain(limit=500)

    # Acknowledgment against timer expiry, around the measured round trip
    acks = []

    def watch_ack(key, value, cycle):
        if is_valid(value) and bit(value, FLIT_HEAD) and bit(value, FLIT_VC) and head_header(value).source == 1:
            acks.append(cycle)

    ack_probe = Probe(tb, {(0, 0): tb.link_flit(0, 0)}, watch_ack)
    start = tb.cycle
    tb.random_packet(0, 1, beats=1)
    await tb.drain(limit=500)
    sent = [cycle for cycle, header in heads.entries if cycle >= start and header.dest == 1]
    assert sent and acks, "no head or acknowledgment seen"
    round_trip = acks[-1] - sent[0]
    tb.log.info(f"round trip of a one-beat packet from 0 to 1: {round_trip} cycles")
    for timeout in range(round_trip - 2, round_trip + 7):
        await configure(tb, timeout=timeout)
        start = tb.cycle
        tb.random_packet(0, 1, beats=1)
        await tb.drain(limit=2000)
        if timeout >= round_trip + 6:
            resent = [header for header in heads.to(1, after=start) if header.retransmit]
            assert not resent, f"timeout {timeout}: resent after the acknowledgment {resent}"
    await configure(tb, timeout=1024)
    for _ in range(8):
        tb.random_packet(0, 1 + tb.random.randrange(3), beats=2)
    await tb.drain(limit=2000)
    ack_probe.stop()

    # A generation bump around the cycles after a head leaves. The commit is started a few
    # cycles before the packet, because a register write and its publication take six.
    label = Label(stage=3, link=40)
    for offset in range(6):
        await tb.write("SW_LABEL0", label.to_register() if offset % 2 == 0 else 0)
        commit = cocotb.start_soon(tb.write("FAULT_COMMIT", 1))
        await tb.cycles(offset)
        start = tb.cycle
        frame = tb.random_packet(0, 1, beats=2)
        await commit
        await tb.drain(limit=2000)
        generation = (offset + 1) % 4
        copies = heads.to(1, after=start)
        assert copies and copies[-1].gen == generation, (
            f"offset {offset}: copies {[(header.gen, header.retransmit) for header in copies]}, "
            f"generation {generation} expected on the last"
        )
        assert 1 in frame.record.delivered
    tb.config.labels = [None] * 8
    await commit_quietly(tb)
    await tb.cycles(100)

    # Multicast after multicast, and two acknowledgments in consecutive cycles
    start = tb.cycle
    first = tb.random_packet(0, 2, beats=1, tuser=0b000001)
    second = tb.random_packet(0, 0, beats=1, tuser=0b000011)
    third = tb.random_packet(0, 2, beats=1, tuser=0b000001)
    follow = tb.random_packet(0, 3, beats=1)
    await tb.drain(limit=2000)
    trees = [header.seq for cycle, header in heads.entries if cycle >= start and header.multicast_space and header.bcast]
    assert len(trees) == 3 and trees[0] != trees[1] != trees[2], f"multicast numbers {trees}"
    for frame in (first, second, third):
        assert set(frame.record.delivered) == set(frame.record.outcome.delivery)
    assert 3 in follow.record.delivered
    heads.stop()
