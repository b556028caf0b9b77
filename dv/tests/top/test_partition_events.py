import cocotb
from cocotb.triggers import FallingEdge

from partitions import FLIT_HEAD, FLIT_TAIL, FLIT_VALID, FLIT_VC, ApbPort, command_result, wait_command
from tb import TEST_TIMEOUT_US, TestFailure, setup, unsigned
from uk_model import Header, Label
from uk_model.config import (
    COMMIT_STEP_ONE_EDGE,
    HOLD_EDGE,
    PART_ERROR_ABORTED,
    SWITCH_EDGE_IDLE,
    label_commit_outcomes,
    partition_command_outcome,
    region_holds_label,
)
from uk_model.registers import ABORT_RESULT_EDGE, IRQ_PART_DONE, IRQ_PART_ERROR, part_abort, part_command

SPLIT = [0x1F] * 64  # 0-31 and 32-63
UPPER_QUARTERS = [0x1F] * 32 + [0x0F] * 32  # 0-31, 32-47 and 48-63
REGION_BASE, REGION_MASK = 32, 0x1F
WATCHED = (32, 47, 48, 63)
QUIET_CYCLES = 8

# Stalled pair 33 to 34 and a label on stage 2 link 60, inside the region and off the
# pair's paths, so the label cannot purge the held packet or its acknowledgment.
STALL_SOURCE, STALL_DEST = 33, 34
REGION_LABEL = Label(stage=2, link=60)


# EVENT CYCLES
# A cycle is named by the rising edge that closes it, counted from the edge that completes
# the go. The hold begins on edge 2, so hold cycle j closes on edge 2 + j.
def abort_cycle(write_edge):
    """A software abort reaches the controller in the cycle after the write's access phase."""
    return write_edge + 1


def expiry_cycle(timeout):
    """Cycle after the T hold cycles in which the switch was not taken."""
    return HOLD_EDGE + timeout + 1


def label_abort_cycle(commit_edge):
    """First wait cycle in which a commit's step one is out (after its 6th edge)."""
    return max(commit_edge + COMMIT_STEP_ONE_EDGE + 1, HOLD_EDGE + 1)


def meeting_outcome(config, masks, abort=None, expiry=None, switch=None):
    """Outcome of the earliest of the command's events. Events of one cycle meet, and the
    model decides between them (an abort wins over an expiry, an expiry over the switch)."""
    events = {name: cycle for name, cycle in (("abort", abort), ("expiry", expiry), ("switch", switch))
              if cycle is not None}
    first = min(events.values())
    winners = {name for name, cycle in events.items() if cycle == first}
    return partition_command_outcome(config, REGION_BASE, REGION_MASK, masks,
                                     aborted="abort" in winners, timed_out="expiry" in winners)


# HELPERS
async def write_region_masks(tb, masks):
    for port in range(REGION_BASE, 64):
        await tb.write(f"PART_MASK{port}", masks[port])


async def check_active_masks(tb, expected, text):
    for port in WATCHED:
        value = await tb.read(f"PART_MASK_ACTIVE{port}")
        assert value == expected[port], f"{text}: PART_MASK_ACTIVE{port} {value:#x}, model {expected[port]:#x}"


async def stall_region(tb):
    """Park one packet at a stalled consumer of the region, so the region never drains."""
    tb.egress_hold = 1 << STALL_DEST
    tb.random_packet(STALL_SOURCE, STALL_DEST, beats=1)
    await tb.cycles(60)


async def release_region(tb):
    tb.egress_hold = 0
    await tb.drain(limit=2000)


async def publish_and_clear_label(tb, label, text):
    """Wait for the label to be published as the model expects, then clear it again."""
    for _ in range(100):
        if await tb.read("LABEL0") == label.to_register():
            break
    else:
        raise TestFailure(f"{text}: label not published after 100 reads")
    await tb.cycles(30)
    for name in ("STAGEM_ENABLE", "STAGEM_ACTIVE"):
        value = await tb.read(name)
        expected = tb.config.stagem_enable_mask()
        assert value == expected, f"{text}: {name} {value:#x}, model {expected:#x}"
    await tb.write("SW_LABEL0", 0)
    await tb.write("FAULT_COMMIT", 1)
    tb.config.labels = [None] * 8
    await tb.cycles(150)
    assert await tb.read("LABEL0") == 0 and await tb.read("STAGEM_ENABLE") == 0, f"{text}: label not cleared"


def cross_traffic(tb, sources=(33, 40, 50, 60)):
    for source in sources:
        tb.random_packet(source, source ^ 0x10, beats=2)
        tb.random_packet(source, source ^ 0x04, beats=2)


# SOFTWARE ABORT AGAINST TIMEOUT
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_software_abort_against_timeout(dut):
    """Abort writes swept across the expiry of a short PART_TIMEOUT on an idle region.

    An abort that reaches the controller in the expiry cycle wins with code 3. One cycle
    later the command has already timed out (code 2) and the abort does nothing. With
    PART_TIMEOUT at 4 the expiry, the switch and the abort all meet, and the abort wins.
    """
    tb = await setup(dut, seed=721)
    apb = ApbPort(tb)
    await tb.set_partitions(SPLIT)
    await write_region_masks(tb, UPPER_QUARTERS)
    command = tb.registers["PART_CMD"].address
    outcomes = {}
    for timeout, write_edge in ((2, 3), (2, 4), (2, 5), (3, 5), (3, 6), (4, 6), (4, 7)):
        text = f"PART_TIMEOUT {timeout}, abort on edge {write_edge}"
        await tb.write("PART_TIMEOUT", timeout)
        code, after = meeting_outcome(tb.config, UPPER_QUARTERS, abort=abort_cycle(write_edge),
                                      expiry=expiry_cycle(timeout), switch=SWITCH_EDGE_IDLE)
        _, error, start = await apb.access(command, write=True, data=part_command(REGION_BASE, REGION_MASK))
        assert not error, f"{text}: go refused"
        _, error, edge = await apb.access(command, write=True, data=part_abort(), at=start + write_edge)
        assert not error and edge == start + write_edge, f"{text}: PSLVERR {error} at edge {edge - start}"
        status = await wait_command(tb, 300)
        outcomes[(timeout, write_edge)] = command_result(status)[2]
        assert command_result(status) == (code == 0, code != 0, code), \
            f"{text}: PART_STATUS {status:#x}, model code {code}"
        await check_active_masks(tb, after.free_mask, text)
        tb.config.free_mask = list(after.free_mask)
    tb.log.info(f"result code by (PART_TIMEOUT, abort edge): {outcomes}")

    await tb.write("PART_TIMEOUT", 0)
    cross_traffic(tb)
    await tb.drain(limit=3000)


# LABEL ABORT AGAINST TIMEOUT
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_label_abort_against_timeout(dut):
    """FAULT_COMMITs of a label in the region swept across the expiry of PART_TIMEOUT.

    The region is held undrained by a stalled consumer, so only the expiry or the label ends
    the command. A label whose step one is first out in the expiry cycle wins with code 3,
    one a cycle later finds the command timed out (code 2) and is published as usual.
    """
    tb = await setup(dut, seed=722)
    apb = ApbPort(tb)
    await tb.set_partitions(SPLIT)
    await write_region_masks(tb, UPPER_QUARTERS)
    assert region_holds_label(tb.config, REGION_LABEL, REGION_BASE, REGION_MASK)
    command = tb.registers["PART_CMD"].address
    commit = tb.registers["FAULT_COMMIT"].address
    timeout = 20
    outcomes = {}
    for commit_edge in (timeout - 5, timeout - 4, timeout - 3):
        text = f"PART_TIMEOUT {timeout}, commit on edge {commit_edge}"
        await tb.write("PART_TIMEOUT", timeout)
        await tb.write("SW_LABEL0", REGION_LABEL.to_register())
        await stall_region(tb)
        code, after = meeting_outcome(tb.config, UPPER_QUARTERS, abort=label_abort_cycle(commit_edge),
                                      expiry=expiry_cycle(timeout))
        _, error, start = await apb.access(command, write=True, data=part_command(REGION_BASE, REGION_MASK))
        assert not error, f"{text}: go refused"
        _, error, edge = await apb.access(commit, write=True, data=1, at=start + commit_edge)
        assert not error and edge == start + commit_edge, f"{text}: PSLVERR {error} at edge {edge - start}"
        tb.config.labels = [REGION_LABEL] + [None] * 7
        status = await wait_command(tb, 300)
        outcomes[commit_edge] = command_result(status)[2]
        assert command_result(status) == (code == 0, code != 0, code), \
            f"{text}: PART_STATUS {status:#x}, model code {code}"
        await check_active_masks(tb, after.free_mask, text)
        tb.config.free_mask = list(after.free_mask)

        await release_region(tb)
        await publish_and_clear_label(tb, REGION_LABEL, text)
    tb.log.info(f"result code by FAULT_COMMIT edge after the go, PART_TIMEOUT {timeout}: {outcomes}")

    await tb.write("PART_TIMEOUT", 0)
    cross_traffic(tb)
    await tb.drain(limit=3000)


# BOTH ABORTS
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_software_and_label_abort_together(dut):
    """A software abort and a label abort of a waiting command, the abort write swept from
    one cycle ahead of the label to one cycle behind it.

    Every case gives one result: code 3 from the 2nd edge after the abort write, the error
    interrupt once and never the done one, the old masks, the hold released and the next
    command running normally.
    """
    tb = await setup(dut, seed=723)
    apb = ApbPort(tb)
    await tb.set_partitions(SPLIT)
    await write_region_masks(tb, UPPER_QUARTERS)
    command = tb.registers["PART_CMD"].address
    commit = tb.registers["FAULT_COMMIT"].address
    status_address = tb.registers["PART_STATUS"].address
    commit_edge = 4
    label_cycle = label_abort_cycle(commit_edge)
    offsets = {}
    for write_edge in (label_cycle - 2, label_cycle - 1, label_cycle):
        text = f"commit on edge {commit_edge}, abort on edge {write_edge}"
        offsets[write_edge] = abort_cycle(write_edge) - label_cycle
        await tb.write("SW_LABEL0", REGION_LABEL.to_register())
        await tb.write("IRQ_STATUS", 0x1FF)
        await stall_region(tb)
        code, after = meeting_outcome(tb.config, UPPER_QUARTERS, abort=min(label_cycle, abort_cycle(write_edge)))
        assert code == PART_ERROR_ABORTED
        _, error, start = await apb.access(command, write=True, data=part_command(REGION_BASE, REGION_MASK))
        assert not error, f"{text}: go refused"
        _, error, edge = await apb.access(commit, write=True, data=1, at=start + commit_edge)
        assert not error and edge == start + commit_edge, f"{text}: commit PSLVERR {error} at edge {edge - start}"
        tb.config.labels = [REGION_LABEL] + [None] * 7
        _, error, edge = await apb.access(command, write=True, data=part_abort(), at=start + write_edge)
        assert not error and edge == start + write_edge, f"{text}: abort PSLVERR {error} at edge {edge - start}"

        status, _, _ = await apb.access(status_address, at=edge + ABORT_RESULT_EDGE + 1)
        assert command_result(status) == (False, True, code) and not status & 1, \
            f"{text}: PART_STATUS {status:#x} {ABORT_RESULT_EDGE + 1} edges after the abort write"
        irq = await tb.read("IRQ_STATUS")
        assert irq & IRQ_PART_ERROR and not irq & IRQ_PART_DONE, f"{text}: IRQ_STATUS {irq:#x}"
        await tb.write("IRQ_STATUS", IRQ_PART_ERROR)
        await tb.cycles(40)
        irq = await tb.read("IRQ_STATUS")
        later = await tb.read("PART_STATUS")
        assert not irq & (IRQ_PART_ERROR | IRQ_PART_DONE), f"{text}: a second result, IRQ_STATUS {irq:#x}"
        assert later == status, f"{text}: PART_STATUS {status:#x} became {later:#x}"
        await check_active_masks(tb, after.free_mask, text)

        # The hold is released and the old partition 32-63 still carries traffic.
        await release_region(tb)
        cross_traffic(tb)
        await tb.drain(limit=3000)
        await publish_and_clear_label(tb, REGION_LABEL, text)
    tb.log.info(f"abort cycle relative to the label abort cycle, by abort edge: {offsets}")

    # The next command runs to done.
    await tb.write("IRQ_STATUS", 0x1FF)
    await tb.write("PART_CMD", part_command(REGION_BASE, REGION_MASK))
    status = await wait_command(tb, 300)
    assert command_result(status) == (True, False, 0), f"command after the aborts: PART_STATUS {status:#x}"
    tb.config.free_mask = list(UPPER_QUARTERS)
    await check_active_masks(tb, UPPER_QUARTERS, "command after the aborts")
    cross_traffic(tb)
    await tb.drain(limit=3000)


# MULTICAST TOKENS
class TreeMonitor:
    """Multicast trees (data heads with a broadcast mask) on every fabric link.

    A tree starts with its head on the stage-m output link of its source, and its later
    worms are the tree worms of that source, since a source has one multicast outstanding.
    Every tree keeps the cycles of its first and last flit on any link and the partition
    of its source under the map in force when it started. The test replaces the map when a
    command reports done, because the region is drained before the switch and held until
    done.
    """

    def __init__(self, tb, config):
        self.tb = tb
        self.config = config
        self.m = tb.config.m
        self.handles = [(level, link, tb.link_flit(level, link))
                        for level in range(self.m + 1) for link in range(tb.num_ports)]
        self.open = {}  # (level, link, vc) -> source of an open tree worm, or None
        self.current = {}  # source -> its latest tree
        self.trees = []  # dicts of source, partition, first, last
        tb.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        if self.tb.in_reset:
            self.open.clear()
            return
        for level, link, handle in self.handles:
            value = unsigned(handle)
            if not value >> FLIT_VALID & 1:
                continue
            key = (level, link, value >> FLIT_VC & 1)
            if value >> FLIT_HEAD & 1:
                header = Header.decode(value >> 1 & 0xFFFFFFFF)
                tree = not value >> FLIT_VC & 1 and not header.ack and header.bcast
                self.open[key] = header.source if tree else None
                if tree and (level == self.m or header.source not in self.current):
                    self.current[header.source] = {"source": header.source, "first": cycle, "last": cycle,
                                                   "partition": frozenset(self.config.partition(header.source))}
                    self.trees.append(self.current[header.source])
            source = self.open.get(key)
            if source is not None:
                self.current[source]["last"] = cycle
            if value >> FLIT_TAIL & 1:
                self.open.pop(key, None)
        for source in self.open.values():
            if source is not None:
                self.current[source]["last"] = cycle

    def meeting(self, tree, other):
        return tree["partition"] & other["partition"] and \
            tree["first"] <= other["last"] and other["first"] <= tree["last"]

    def overlaps(self):
        return [(tree["source"], tree["first"], other["source"], other["first"])
                for index, tree in enumerate(self.trees) for other in self.trees[index + 1:]
                if self.meeting(tree, other)]

    def gaps(self):
        """(source, first cycle, cycles since the last flit of the partition's previous tree)."""
        result = []
        for tree in self.trees:
            earlier = [other["last"] for other in self.trees if other is not tree
                       and other["partition"] & tree["partition"] and other["last"] < tree["first"]]
            if earlier:
                result.append((tree["source"], tree["first"], tree["first"] - max(earlier)))
        return result

    def parallel(self, first_partition, second_partition):
        """Cycles in which trees of the two partitions were both in the fabric."""
        cycles = set()
        for tree in self.trees:
            if tree["partition"] != first_partition:
                continue
            for other in self.trees:
                if other["partition"] == second_partition:
                    cycles |= set(range(max(tree["first"], other["first"]), min(tree["last"], other["last"]) + 1))
        return len(cycles)


def queue_trees(tb, trees, beats=16):
    """(source, dest, broadcast mask) multicasts, twice each."""
    frames = []
    for _ in range(2):
        for source, dest, bcast in trees:
            frames.append(tb.random_packet(source, dest, beats=beats, tuser=bcast))
    return frames


async def wait_accepted(tb, limit):
    start = tb.cycle
    while not tb.idle():
        if tb.cycle - start > limit:
            raise TestFailure(f"cycle watchdog: ingress still busy after {limit} cycles")
        await tb.cycles(1)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_multicast_tokens_across_split_and_merge(dut):
    """Multicasts from several sources of 32-63 before a split, in both halves after it and
    across the merge back, with 0-31 beside them.

    At most one tree is in the fabric per partition in every cycle, the next tree of a
    partition enters at least 9 cycles after the last flit of its previous tree left the
    links (8 quiet cycles after the release, and at least one more to reach the first link),
    and separate partitions carry trees at the same time, also the two halves right after
    the split. Every copy is checked against the model.
    """
    tb = await setup(dut, seed=724)
    await tb.set_partitions(SPLIT)
    monitor = TreeMonitor(tb, tb.config.copy())
    command_cycles = {}
    crossing = {}  # trees of the region still to finish at the go
    lower, upper = frozenset(range(32, 48)), frozenset(range(48, 64))
    low_half, whole_region = frozenset(range(32)), frozenset(range(32, 64))

    async def command(masks, name, trees):
        """Queue trees after the shadow masks, so they are still pending or in flight at the go."""
        await write_region_masks(tb, masks)
        queue_trees(tb, trees)
        await wait_accepted(tb, 2000)
        start = tb.cycle
        await tb.write("PART_CMD", part_command(REGION_BASE, REGION_MASK))
        go = tb.cycle
        status = await wait_command(tb, 3000)
        assert command_result(status) == (True, False, 0), f"{name}: PART_STATUS {status:#x}"
        command_cycles[name] = tb.cycle - start
        tb.config.free_mask[REGION_BASE:] = masks[REGION_BASE:]
        monitor.config = tb.config.copy()
        await check_active_masks(tb, masks, name)
        later = [tree for tree in monitor.trees if tree["last"] >= go and min(tree["partition"]) >= REGION_BASE]
        assert later, f"{name}: no tree of the region left at the go on edge {go}"
        crossing[name] = len(later)

    # One partition 32-63 with trees that span both later halves, and 0-31 beside it.
    whole = [(33, 36, 0b010011), (40, 57, 0b010101), (50, 34, 0b011001), (61, 44, 0b010110),
             (2, 20, 0b010011), (25, 9, 0b001101)]
    await command(UPPER_QUARTERS, "split", whole)
    await tb.drain(limit=5000)
    before_split = len(monitor.trees)

    # After the split every half has its own token.
    halves = [(33, 36, 0b0011), (40, 45, 0b0101), (50, 49, 0b1001), (61, 56, 0b0110)]
    queue_trees(tb, halves)
    await tb.drain(limit=5000)

    # Trees pending in both halves when the merge is issued, then the merged partition.
    await command(SPLIT, "merge", halves)
    queue_trees(tb, whole)
    await tb.drain(limit=5000)

    counts = {name: sum(1 for tree in monitor.trees if tree["partition"] == members)
              for name, members in (("0-31", low_half), ("32-63", whole_region), ("32-47", lower), ("48-63", upper))}
    overlaps = monitor.overlaps()
    gaps = monitor.gaps()
    short = [gap for gap in gaps if gap[2] <= QUIET_CYCLES]
    halves_parallel = monitor.parallel(lower, upper)
    beside = monitor.parallel(low_half, whole_region)
    tb.log.info(f"trees by partition {counts}, smallest gap {min(gap for _, _, gap in gaps)} cycles, "
                f"cycles with trees in both halves {halves_parallel}, in 0-31 and 32-63 {beside}, "
                f"command cycles {command_cycles}, trees left at the go {crossing}")
    tb.log.info("trees (source, first, last, partition): " + ", ".join(
        f"({tree['source']}, {tree['first']}, {tree['last']}, {min(tree['partition'])}-{max(tree['partition'])})"
        for tree in monitor.trees))
    assert before_split >= 2 * len(whole) and counts["32-47"] and counts["48-63"], f"trees by partition {counts}"
    assert not overlaps, f"(source, first cycle) pairs of trees in one partition at once: {overlaps[:10]}"
    assert not short, f"(source, first cycle, gap) of trees entering within the quiet time: {short[:10]}"
    assert halves_parallel, "the two halves never carried trees at the same time after the split"
    assert beside, "0-31 and 32-63 never carried trees at the same time"


# LABEL ABORT AGAINST SWITCH
RELEASE_EDGE = 20  # the stalled consumer takes its packet from this edge after the go


async def release_at(tb, edge):
    """Raise the stalled consumer's tready right after rising edge `edge`."""
    while tb.cycle < edge - 1:
        await FallingEdge(tb.dut.clk_i)
    tb.egress_hold = 0


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_label_abort_against_switch(dut):
    """A label whose step one is first out in the switch cycle aborts the command.

    On an idle region that would need a FAULT_COMMIT completing on the go's own edge, which
    one APB port cannot do, so the switch is moved later instead: the region holds a packet
    at a stalled consumer that is released on the 20th edge after the go. Calibration rounds
    find the switch edge S from reads of PART_MASK_ACTIVE48 at exact edges (old up to edge
    S, new from S + 1). Identical rounds then commit a region label on edges S - 8, S - 7,
    S - 6 and S - 5 after the go, whose step one is first out in the cycle before the switch,
    in the switch cycle, and one and two cycles after it. The model allows either result
    for S - 6 (step one on the switch edge). The label's dead marks and the new masks then
    come out on the same edge, so the two meet in one cycle and the notes' table gives the
    abort.
    """
    tb = await setup(dut, seed=725)
    apb = ApbPort(tb)
    await tb.set_partitions(SPLIT)
    assert region_holds_label(tb.config, REGION_LABEL, REGION_BASE, REGION_MASK)
    command = tb.registers["PART_CMD"].address
    commit = tb.registers["FAULT_COMMIT"].address
    active48 = tb.registers["PART_MASK_ACTIVE48"].address
    old, new = SPLIT[48], UPPER_QUARTERS[48]
    shadow = [None]

    async def stalled_round(commit_edge=None, read_edges=(), poll_from=None):
        """One command from SPLIT to UPPER_QUARTERS. Returns PART_STATUS and the
        (edge, PART_MASK_ACTIVE48) reads."""
        if shadow[0] != UPPER_QUARTERS:
            await write_region_masks(tb, UPPER_QUARTERS)
            shadow[0] = UPPER_QUARTERS
        await stall_region(tb)
        _, error, start = await apb.access(command, write=True, data=part_command(REGION_BASE, REGION_MASK))
        assert not error, "go refused"
        cocotb.start_soon(release_at(tb, start + RELEASE_EDGE))
        reads = []
        if commit_edge is not None:
            _, error, edge = await apb.access(commit, write=True, data=1, at=start + commit_edge)
            assert not error and edge == start + commit_edge, f"commit PSLVERR {error} at edge {edge - start}"
            tb.config.labels = [REGION_LABEL] + [None] * 7
        for edge in read_edges:
            value, _, _ = await apb.access(active48, at=start + edge)
            reads.append((edge, value))
        if poll_from is not None:
            edge = poll_from
            while not reads or reads[-1][1] != new:
                if edge > 400:
                    raise TestFailure(f"cycle watchdog: PART_MASK_ACTIVE48 reads {reads[-3:]}")
                value, _, _ = await apb.access(active48, at=start + edge)
                reads.append((edge, value))
                edge += 3
        status = await wait_command(tb, 2000)
        code = command_result(status)[2]
        if code == 0:
            tb.config.free_mask = list(UPPER_QUARTERS)
            await check_active_masks(tb, UPPER_QUARTERS, f"round with commit {commit_edge}")
        await tb.drain(limit=2000)
        if code == 0:
            await write_region_masks(tb, SPLIT)
            shadow[0] = SPLIT
            await tb.write("PART_CMD", part_command(REGION_BASE, REGION_MASK))
            assert command_result(await wait_command(tb, 300)) == (True, False, 0), "return to SPLIT"
            tb.config.free_mask = list(SPLIT)
        return status, reads

    # Calibration: the switch edge S of this round.
    status, reads = await stalled_round(poll_from=SWITCH_EDGE_IDLE)
    assert command_result(status) == (True, False, 0), f"calibration: PART_STATUS {status:#x}"
    assert all(value in (old, new) for _, value in reads), f"calibration reads {reads}"
    first_new = reads[-1][0]
    assert len(reads) > 1 and reads[-2][1] == old, f"calibration reads {reads}"
    switch_edge = first_new - 1
    for edge in (first_new - 2, first_new - 1):
        status, probe = await stalled_round(read_edges=(edge,))
        assert command_result(status) == (True, False, 0), f"calibration at {edge}: PART_STATUS {status:#x}"
        if probe[0][1] == new:
            switch_edge = edge - 1
            break
    tb.log.info(f"switch on edge {switch_edge} after the go with the consumer released on edge {RELEASE_EDGE}, "
                f"reads {reads}")

    # The round of edge S - 6, whose step one meets the switch, goes last.
    outcomes = {}
    for commit_edge in (switch_edge - 8, switch_edge - 7, switch_edge - 5, switch_edge - 6):
        text = f"switch on edge {switch_edge}, commit on edge {commit_edge}"
        await tb.write("SW_LABEL0", REGION_LABEL.to_register())
        # The new masks are read from the cycle after edge S, like step one after its edge.
        code, after = meeting_outcome(tb.config, UPPER_QUARTERS, abort=label_abort_cycle(commit_edge),
                                      switch=switch_edge + 1)
        shifted = commit_edge - (switch_edge - SWITCH_EDGE_IDLE)
        allowed = [allowed_code for allowed_code, _ in
                   label_commit_outcomes(tb.config, REGION_BASE, REGION_MASK, UPPER_QUARTERS, REGION_LABEL, shifted)]
        assert code in allowed, f"{text}: code {code} from the note's edges, model allows {allowed}"
        tb.log.info(f"{text}: round from cycle {tb.cycle}, expected code {code}, model allows {allowed}")
        status, _ = await stalled_round(commit_edge=commit_edge)
        outcomes[commit_edge - switch_edge] = command_result(status)[2]
        assert command_result(status) == (code == 0, code != 0, code), \
            f"{text}: PART_STATUS {status:#x}, model code {code}"
        if code:
            await check_active_masks(tb, after.free_mask, text)
        await publish_and_clear_label(tb, REGION_LABEL, text)
    tb.log.info(f"result code by FAULT_COMMIT edge relative to the switch edge: {outcomes}")

    cross_traffic(tb)
    await tb.drain(limit=3000)
