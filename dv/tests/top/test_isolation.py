import random

import cocotb

from partitions import EgressRecorder, LinkMonitor, command_result, commit_labels, inject_exchange_head
from partitions import issue_command, wait_command
from tb import TEST_TIMEOUT_US, TestFailure, scale, setup
from uk_model import Label

# Partition P (0 to 15) is watched. Q (16 to 31) and R (32 to 63) are its neighbours.
WATCHED = range(0, 16)
NEIGHBOUR_Q = range(16, 32)
NEIGHBOUR_R = range(32, 64)
MASKS = [0x0F] * 32 + [0x1F] * 32
R_SPLIT = [0x0F] * 64

# Idle neighbours whose stage-m output links carry the injected exchange heads: 20 to 4
# meets the forced stage-4 box {4, 20}, 40 to 8 the forced stage-5 box {8, 40}.
INJECTORS = {20: 4, 40: 8}
R_LABEL = Label(stage=3, link=0b110010)
START = 40  # cycles after the partition setup at which the watched traffic starts


def watched_schedule(seed, length):
    """Fixed traffic of P over about 500 cycles: (cycle offset, source, dest, payload, mask)."""
    rng = random.Random(seed)
    schedule = []
    serial = 0
    for source in WATCHED:
        cycle = rng.randrange(16)
        for _ in range(length):
            beats = rng.randint(1, 16)
            dest = rng.choice(WATCHED)
            tuser = 0x3 if rng.random() < 0.1 else 0
            serial += 1
            payload = [serial << 8 | source] + [rng.getrandbits(32) for _ in range(beats - 1)]
            schedule.append((cycle, source, dest, payload, tuser))
            cycle += beats + rng.randrange(4, 64)
    return sorted(schedule, key=lambda entry: (entry[0], entry[1]))


def neighbour_traffic(tb, rng, per_port):
    """Saturating 16-beat traffic in Q and in the halves of R, with hot spots."""
    for source in list(NEIGHBOUR_Q) + list(NEIGHBOUR_R):
        if source in INJECTORS:
            continue
        half = range(32, 48) if source < 48 else range(48, 64)
        # An injector's own link is forced, so it neither sends nor answers anything.
        inside = [port for port in (NEIGHBOUR_Q if source < 32 else half) if port not in INJECTORS]
        for index in range(per_port):
            dest = inside[0] if index % 2 else rng.choice(inside)
            tuser = 0x1 if source < 32 and index == 1 and dest ^ 1 not in INJECTORS else 0
            tb.send(source, dest, [rng.getrandbits(32) for _ in range(16)], tuser)


class Scheduler:
    """Queues scheduled packets from the ingress loop itself, so both runs offer them alike."""

    def __init__(self, tb, schedule):
        self.tb = tb
        self.schedule = list(schedule)
        self.origin = None
        tb.cycle_hooks.append(self.sample)

    def start(self, origin):
        self.origin = origin
        self.next = 0

    def sample(self, cycle):
        if self.origin is None:
            return
        while self.next < len(self.schedule) and self.origin + self.schedule[self.next][0] <= cycle:
            _, source, dest, payload, tuser = self.schedule[self.next]
            self.tb.send(source, dest, payload, tuser)
            self.next += 1

    def done(self):
        return self.origin is not None and self.next == len(self.schedule)


async def watched_run(tb, scheduler, recorder, busy):
    """One run from reset: partition setup, the watched traffic, and the neighbours' work."""
    await tb.reset(cycles=5, abandon=True)
    tb.config.free_mask = [0x3F] * 64
    tb.config.labels = [None] * 8
    await tb.cycles(5)
    await tb.set_partitions(MASKS)
    origin = tb.reset_release_cycle + 400
    while tb.cycle < origin - START:
        await tb.cycles(1)
    scheduler.start(origin)
    recorder.start(origin)
    failure = None
    try:
        if busy:
            await neighbours_busy(tb)
        while not scheduler.done():
            await tb.cycles(10)
        await tb.drain(limit=8000)
    except TestFailure as error:
        # The neighbours' failure is reported after the isolation figure.
        failure = error
    recorder.enabled = False
    scheduler.origin = None
    return failure


async def neighbours_busy(tb):
    rng = random.Random(811)
    neighbour_traffic(tb, rng, per_port=max(4, round(8 * scale())))
    await tb.cycles(30)

    # Firewall drops in forced boxes that P shares
    for source, dest in INJECTORS.items():
        tb.monitor.injected.add(source)
        await inject_exchange_head(tb, source, dest)

    # A fault in R, then a split and a merge of R
    await commit_labels(tb, [R_LABEL])
    # A label update still in progress aborts a command on its region, so the split waits
    # for the label to be published.
    start = tb.cycle
    while await tb.read("LABEL0") != R_LABEL.to_register():
        if tb.cycle - start > 3000:
            tb.board.error("label of R not published after 3000 cycles")
            break
    await issue_command(tb, R_SPLIT, base=32, region=0x1F)
    status = await wait_command(tb, 5000)
    done, error, code = command_result(status)
    if not done or error:
        tb.board.error(f"split of R: PART_STATUS {status:#x}")
    else:
        tb.config.free_mask = MASKS[:32] + R_SPLIT[32:]
    neighbour_traffic(tb, rng, per_port=2)
    tb.config.free_mask = list(MASKS)
    await issue_command(tb, MASKS, base=32, region=0x1F)
    status = await wait_command(tb, 5000)
    done, error, code = command_result(status)
    if not done or error:
        tb.board.error(f"merge of R: PART_STATUS {status:#x}")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cycle_identical_delivery(dut):
    tb = await setup(dut, seed=901)
    tb.monitor = LinkMonitor(tb)
    schedule = watched_schedule(seed=902, length=max(4, round(10 * scale())))
    scheduler = Scheduler(tb, schedule)
    recorder = EgressRecorder(tb, WATCHED)

    failure = await watched_run(tb, scheduler, recorder, busy=False)
    if failure:
        raise failure
    alone_beats, alone_accepted = list(recorder.beats), list(recorder.accepted)
    alone_delivered = tb.board.good_copies
    failure = await watched_run(tb, scheduler, recorder, busy=True)
    busy_beats, busy_accepted = list(recorder.beats), list(recorder.accepted)
    assert alone_beats, "the watched partition delivered nothing"
    differ = sum(1 for first, second in zip(alone_beats, busy_beats) if first != second)
    differ += abs(len(alone_beats) - len(busy_beats))
    shift = max((abs(a[0] - b[0]) for a, b in zip(alone_beats, busy_beats) if a[1:] == b[1:]), default=0)
    tb.log.info(
        f"isolation: {len(alone_beats)} egress beats and {len(alone_accepted)} ingress beats of partition "
        f"0-15 in {len(schedule)} packets ({alone_delivered} copies); {differ} egress beats differ, "
        f"largest shift {shift} cycles; neighbours delivered {tb.board.good_copies} copies; "
        f"{tb.monitor.heads} heads checked on the links"
    )
    assert differ == 0, f"{differ} egress beats of the watched partition moved (first at {first_difference(alone_beats, busy_beats)})"
    assert alone_accepted == busy_accepted, "ingress acceptance of the watched partition moved"
    if failure:
        raise failure

    firewall = await tb.read("FIREWALL_EVENT")
    assert firewall >> 31 & 1 and firewall & 0xF == len(INJECTORS) - 1, f"FIREWALL_EVENT {firewall:#x}"
    for name in ("STAGEM_ENABLE", "STAGEM_ACTIVE"):
        value = await tb.read(name)
        assert value == tb.config.stagem_enable_mask() == 0xFFFF0000, f"{name} {value:#x}"
    tb.check()


def first_difference(first, second):
    for index, (one, other) in enumerate(zip(first, second)):
        if one != other:
            return f"beat {index}: alone {one}, busy {other}"
    return f"lengths {len(first)} and {len(second)}"
