import cocotb

from partitions import LinkMonitor, command_result, commit_labels, issue_command, read_active_masks, wait_command
from partitions import write_refused
from tb import TEST_TIMEOUT_US, scale, setup
from uk_model import SECONDARY, Label, apply_partition_command, partition_command_error, region_members
from uk_model import select_path, unreachable_pairs
from uk_model.config import PART_ERROR_ABORTED, PART_ERROR_NONE, PART_ERROR_TIMEOUT, region_holds_label
from uk_model.registers import IRQ_PART_DONE, IRQ_PART_ERROR, part_command

# Partitions of 32, 16, 8, 4, 2 and 2 ports
MIXED_MASKS = [0x1F] * 32 + [0x0F] * 16 + [0x07] * 8 + [0x03] * 4 + [0x01] * 4


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_mixed_partitions(dut):
    tb = await setup(dut, seed=201)
    tb.tready_probability = 0.8
    await tb.set_partitions(MIXED_MASKS)
    for port in range(tb.num_ports):
        active = await tb.read(f"PART_MASK_ACTIVE{port}")
        assert active == MIXED_MASKS[port], f"PART_MASK_ACTIVE{port} = {active:#x}"

    per_port = max(1, round(5 * scale()))
    for source in range(tb.num_ports):
        for _ in range(per_port):
            tb.random_packet(source, tb.random.randrange(tb.num_ports))
        inside = sorted(tb.config.partition(source))
        tb.random_packet(source, tb.random.choice(inside), tuser=0x3F)
    await tb.drain(limit=30000)

    refused = [0] * tb.num_ports
    for record in tb.board.records:
        if record.outcome.status:
            assert record.outcome.status == 1
            refused[record.packet.source] += 1
    assert sum(refused) > 0
    for port in range(tb.num_ports):
        count = await tb.read(f"STATUS_COUNT{port}")
        assert count == refused[port], f"STATUS_COUNT{port} = {count}, expected {refused[port]}"
    assert await tb.read("STATUS_COUNT0") == 0, "STATUS_COUNT is not cleared on read"
    tb.log.info(f"{tb.board.good_copies} copies delivered, {sum(refused)} refused outside their partition")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_partition_command_error(dut):
    tb = await setup(dut, seed=202)
    await tb.set_partitions([0x1F] * 64)
    # A 16-port region cuts the current 32-port partition, so the command is refused whole.
    for port in range(32, 48):
        await tb.write(f"PART_MASK{port}", 0x0F)
    await tb.write("PART_CMD", 1 << 31 | 0x0F << 8 | 32)
    status = await tb.wait_partition_command(100)
    assert status & 0x4 and (status >> 8 & 0x3) == 1, f"PART_STATUS {status:#x}"
    assert (await tb.read("IRQ_STATUS")) >> 4 & 1
    for port in range(32, 48):
        assert await tb.read(f"PART_MASK_ACTIVE{port}") == 0x1F
    for source in (33, 40, 47):
        tb.random_packet(source, 60)
        tb.random_packet(source, 5)
    await tb.drain(limit=3000)
    tb.check()


# RECONFIGURATION UNDER TRAFFIC
HALVES = [0x1F] * 32 + [0x0F] * 32  # 0-31, 32-47, 48-63
WHOLE = [0x1F] * 64  # 0-31, 32-63


def inside_traffic(tb, partitions, per_port, beats=None):
    """Packets that stay inside one of the given port sets, so either map delivers them."""
    for members in partitions:
        members = sorted(members)
        for source in members:
            for _ in range(per_port):
                tb.random_packet(source, tb.random.choice(members), beats=beats)


def outstanding_in(tb, ports):
    return sum(len(queue) for (source, dest), queue in tb.board.pending.items() if source in ports)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_split_merge_under_traffic(dut):
    tb = await setup(dut, seed=203)
    tb.tready_probability = 0.8
    await tb.set_partitions(WHOLE)
    monitor = LinkMonitor(tb)
    low, high = range(32, 48), range(48, 64)
    per_port = max(2, round(4 * scale()))

    # Split 32-63 while packets that cross the new boundary are still unacknowledged.
    for port in range(32, 64):
        await tb.write(f"PART_MASK{port}", HALVES[port])
    inside_traffic(tb, [range(0, 32), low, high], per_port)
    crossing = [tb.random_packet(source, source ^ 0x10, beats=16) for source in range(32, 40)]
    while any(frame.record is None for frame in crossing) or any(tb.current[port] for port in range(32, 40)):
        await tb.cycles(1)
    await tb.write("PART_CMD", part_command(32, 0x1F))
    in_flight = [frame for frame in crossing if not frame.record.delivered]
    assert in_flight, "every crossing packet was delivered before the go, so nothing is tested"
    status = await wait_command(tb, 20000)
    assert command_result(status) == (True, False, PART_ERROR_NONE), f"split: PART_STATUS {status:#x}"
    tb.config.free_mask = list(HALVES)
    assert await read_active_masks(tb, (32, 47, 48, 63)) == {32: 0x0F, 47: 0x0F, 48: 0x0F, 63: 0x0F}
    refused = [tb.random_packet(source, source ^ 0x10) for source in (33, 50)]
    inside_traffic(tb, [range(0, 32), low, high], per_port)
    while any(frame.record is None for frame in refused):
        await tb.cycles(1)

    # Merge the halves back while both carry traffic.
    for port in range(32, 64):
        await tb.write(f"PART_MASK{port}", WHOLE[port])
    inside_traffic(tb, [range(0, 32), low, high], per_port)
    await tb.cycles(20)
    assert outstanding_in(tb, range(32, 64)), "region idle at the go, so nothing is tested"
    tb.config.free_mask = list(WHOLE)
    await tb.write("PART_CMD", part_command(32, 0x1F))
    status = await wait_command(tb, 20000)
    assert command_result(status) == (True, False, PART_ERROR_NONE), f"merge: PART_STATUS {status:#x}"
    for source in range(32, 64, 3):
        tb.random_packet(source, source ^ 0x10)
    await tb.drain(limit=20000)
    refused = [record.packet.source for record in tb.board.records if record.outcome.status]
    assert sorted(refused) == [33, 50], f"refused sources {refused}"
    assert monitor.heads > 0
    tb.log.info(f"{tb.board.good_copies} copies delivered, {monitor.heads} heads checked on every link")


# COMMAND ERRORS
async def run_command(tb, base, region, masks, limit=5000):
    """Issue a command whose outcome the model predicts from the shadow read-back."""
    for port in sorted(region_members(base, region, tb.num_ports)):
        await tb.write(f"PART_MASK{port}", masks[port])
    shadow = list(tb.config.free_mask)
    for port in region_members(base, region, tb.num_ports):
        shadow[port] = await tb.read(f"PART_MASK{port}")
    expected = partition_command_error(tb.config, base, region, shadow)
    await tb.write("IRQ_STATUS", IRQ_PART_DONE | IRQ_PART_ERROR)
    await tb.write("PART_CMD", part_command(base, region))
    status = await wait_command(tb, limit)
    done, error, code = command_result(status)
    after = apply_partition_command(tb.config, base, region, shadow)
    irq = await tb.read("IRQ_STATUS")
    if expected:
        assert error and code == expected and not done, f"region {base}/{region:#x}: PART_STATUS {status:#x}, code {expected} expected"
        assert irq & IRQ_PART_ERROR and not irq & IRQ_PART_DONE, f"IRQ_STATUS {irq:#x}"
    else:
        assert done and not error and code == 0, f"region {base}/{region:#x}: PART_STATUS {status:#x}"
        assert irq & IRQ_PART_DONE and not irq & IRQ_PART_ERROR, f"IRQ_STATUS {irq:#x}"
    tb.config.free_mask = after.free_mask
    for port in range(tb.num_ports):
        active = await tb.read(f"PART_MASK_ACTIVE{port}")
        assert active == after.free_mask[port], f"PART_MASK_ACTIVE{port} = {active:#x}, model {after.free_mask[port]:#x}"
    return expected


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_command_region_rules(dut):
    tb = await setup(dut, seed=204)
    await tb.set_partitions(HALVES)
    cases = [
        # A region that cuts the current partition 0-31
        (0, 0x0F, [0x0F] * 64, 1),
        # A new partition 32-63 that reaches outside the region 32-47
        (32, 0x0F, [0x1F] * 64, 1),
        # New masks that disagree inside one new partition
        (48, 0x0F, [0x07] * 56 + [0x0F] * 8, 1),
        # A region mask that fixes bit 0 splits every partition
        (48, 0x0E, [0x0F] * 64, 1),
        # Legal: 48-63 into four partitions of four, then 32-63 back into one
        (48, 0x0F, [0x03] * 64, 0),
        (32, 0x1F, [0x1F] * 64, 0),
    ]
    for base, region, masks, code in cases:
        assert await run_command(tb, base, region, masks) == code, f"model disagrees on case {base}/{region:#x}"

    # Bit 0 of a shadow mask cannot be cleared, so a new mask never fixes bit 0.
    await tb.write("PART_MASK40", 0x1E)
    assert await tb.read("PART_MASK40") == 0x1F

    for source in (3, 40, 60):
        tb.random_packet(source, 63 - source)
        tb.random_packet(source, source ^ 0x12)
    await tb.drain(limit=3000)


async def stalled_region(tb, sources, dests):
    """Traffic that no consumer takes, so the region cannot drain."""
    tb.tready_probability = 0.0
    for source, dest in zip(sources, dests):
        tb.random_packet(source, dest, beats=8)
    await tb.cycles(60)
    assert outstanding_in(tb, set(sources)), "nothing outstanding, so the region would drain"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_command_timeout(dut):
    tb = await setup(dut, seed=205)
    await tb.set_partitions(WHOLE)
    timeout = 300
    await tb.write("PART_TIMEOUT", timeout)
    await stalled_region(tb, range(32, 40), range(48, 56))
    go = await issue_command(tb, HALVES, base=32, region=0x1F)

    # Busy refuses shadow and command writes.
    status = await tb.read("PART_STATUS")
    assert status & 1, f"PART_STATUS {status:#x} right after the go, busy expected"
    assert await write_refused(tb, "PART_MASK40", 0x03), "PART_MASK written while a command is busy"
    assert await write_refused(tb, "PART_CMD", part_command(0, 0x1F)), "PART_CMD taken while a command is busy"
    assert await tb.read("PART_MASK40") == HALVES[40]
    status = await wait_command(tb, 4 * timeout)
    assert command_result(status) == (False, True, PART_ERROR_TIMEOUT), f"PART_STATUS {status:#x}"
    waited = tb.cycle - go
    assert timeout <= waited <= timeout + 100, f"timeout after {waited} cycles, PART_TIMEOUT {timeout}"
    assert await read_active_masks(tb, (32, 48)) == {32: 0x1F, 48: 0x1F}, "a timed-out command switched"

    # The old map still holds: the held packets cross 32-47 and 48-63 and are delivered.
    tb.tready_probability = 1.0
    tb.random_packet(33, 49)
    await tb.drain(limit=5000)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_command_aborted_by_label(dut):
    tb = await setup(dut, seed=206)
    await tb.set_partitions(WHOLE)
    await stalled_region(tb, range(32, 40), range(48, 56))
    await issue_command(tb, HALVES, base=32, region=0x1F)

    # A label outside the region is not serialized behind the command.
    outside = Label(stage=2, link=9)
    assert not region_holds_label(tb.config, outside, 32, 0x1F)
    await tb.commit_faults(labels=[outside], settle=40)
    status = await tb.read("PART_STATUS")
    assert status & 1, f"PART_STATUS {status:#x}: a label outside the region ended the command"

    # The region's links cannot switch while its worms are stalled, so the enables are
    # compared only after the release.
    inside = Label(stage=3, link=44)
    assert region_holds_label(tb.config, inside, 32, 0x1F)
    await commit_labels(tb, [outside, inside])
    status = await wait_command(tb, 200)
    assert command_result(status) == (False, True, PART_ERROR_ABORTED), f"PART_STATUS {status:#x}"
    assert await read_active_masks(tb, (32, 48)) == {32: 0x1F, 48: 0x1F}, "an aborted command switched"
    tb.tready_probability = 1.0
    await tb.drain(limit=5000)
    for name, expected in (("STAGEM_ENABLE", tb.config.stagem_enable_mask()),
                           ("STAGEM_ACTIVE", tb.config.stagem_enable_mask())):
        value = await tb.read(name)
        assert value == expected, f"{name} {value:#x}, model {expected:#x}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_merge_with_label_dr5(dut):
    tb = await setup(dut, seed=207)
    tb.tready_probability = 0.9
    await tb.set_partitions([0x0F] * 32 + [0x1F] * 32)
    # A stage-4 label on link 2 lies in 0-15 and cuts the primary paths from 18 into 0-15.
    label = Label(stage=4, link=2)
    await tb.commit_faults(labels=[label])
    assert await tb.read("STAGEM_ENABLE") == 0x00FF

    await tb.set_partitions([0x1F] * 64, base=0, region=0x1F)
    await tb.cycles(20)
    enable = await tb.read("STAGEM_ENABLE")
    assert enable == tb.config.stagem_enable_mask() == 0xFFFF, f"STAGEM_ENABLE {enable:#x} after the merge"
    merged = range(32)
    assert not [pair for pair in unreachable_pairs(tb.config) if pair[0] in merged], "model: pairs cut"
    detour = [(s, d) for s in merged for d in merged if select_path(tb.config, s, d) == SECONDARY]
    assert any(s >= 16 for s, _ in detour), "no pair from the merged half needs the secondary path"
    for source, dest in detour:
        tb.random_packet(source, dest, beats=2)
    for source in merged:
        tb.random_packet(source, tb.random.choice(merged), beats=4)
    await tb.drain(limit=10000)
    assert not tb.status_events, f"refused {tb.status_events[:5]}"
    tb.log.info(f"{len(detour)} pairs of the merged partition on the secondary path, all delivered")
