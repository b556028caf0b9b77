import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tb import unsigned
from uk_model import SECONDARY, Header, Label, insert_bit, path_links, select_path

# FLIT AND RESPONSE BITS
FLIT_VALID = 38
FLIT_VC = 37
FLIT_HEAD = 36
FLIT_TAIL = 35
FLIT_POISON = 34
FLIT_FRAME_PARITY = 33
FLIT_DATA = 1
FLIT_DATA_PARITY = 0
DATA_MASK = 0xFFFFFFFF
RSP_CREDIT = 4
RSP_EMPTY = 2
RSP_BLOCKED = 0


def bit(value, position):
    return value >> position & 1


def flit_data(value):
    return value >> FLIT_DATA & DATA_MASK


def is_valid(value):
    return bool(bit(value, FLIT_VALID))


def is_data_head(value):
    return is_valid(value) and bit(value, FLIT_HEAD) and not bit(value, FLIT_VC)


def is_poisoned_tail(value):
    return is_valid(value) and bit(value, FLIT_TAIL) and bit(value, FLIT_POISON)


def head_header(value):
    return Header.decode(flit_data(value))


def with_data(value, data):
    """Replace the data word and keep its parity good."""
    parity = 1 ^ (bin(data & DATA_MASK).count("1") & 1)
    value &= ~((DATA_MASK << FLIT_DATA) | 1)
    return value | (data & DATA_MASK) << FLIT_DATA | parity


# LINKS OF A BOX
def box_output_links(stage, box, m):
    """Output links of a box: they differ in bit `stage`, or in bit 0 at stages m and 0."""
    if stage >= m or stage == 0:
        return (2 * box, 2 * box + 1)
    low = insert_bit(box, stage, 0)
    return (low, low | 1 << stage)


def box_label(stage, box, m):
    return Label(stage=stage, link=box_output_links(stage, box, m)[0], box=True)


def covered_links(labels, m):
    links = set()
    for label in labels:
        if label is not None and 1 <= label.stage <= m:
            links |= {(label.stage, link) for link in label.links(m)}
    return links


class Tamper:
    """Rewrites the flit or response ("flit", "rsp") of one fabric link once per cycle, at the
    falling edge, through a function.

    The function takes the signal's own value and the cycle and returns the value to force,
    or None to leave the signal alone in that cycle. The link is exempt from the credit
    checks from the first forced cycle until its credits are home after the tamper ends.
    """

    def __init__(self, tb, level, link, kind, rewrite, cycles=None, name=""):
        self.tb = tb
        self.key = (level, link, kind)
        self.handle = tb.link_flit(level, link) if kind == "flit" else tb.link_rsp(level, link)
        self.rewrite = rewrite
        self.cycles = cycles
        self.name = name
        self.changed = 0
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        forced = False
        marked = False
        count = 0
        while self.running and (self.cycles is None or count < self.cycles):
            await FallingEdge(self.tb.dut.clk_i)
            if forced:
                self.handle.value = Release()
                forced = False
            await Timer(1, unit="ps")
            if not self.running:
                break
            value = unsigned(self.handle)
            new = self.rewrite(value, self.tb.cycle)
            if new is not None and new != value:
                if not marked:
                    self.tb.mark_forced(*self.key)
                    marked = True
                self.handle.value = Force(new)
                forced = True
                self.changed += 1
            count += 1
        if forced:
            await FallingEdge(self.tb.dut.clk_i)
            self.handle.value = Release()
        if marked:
            self.tb.mark_forced(*self.key, forced=False)
        self.running = False

    def stop(self):
        self.running = False

    async def finish(self):
        self.running = False
        await self.task


class Probe:
    """Reads a set of fabric links at every falling edge and passes each value to a function."""

    def __init__(self, tb, handles, watch):
        self.tb = tb
        self.handles = handles  # {key: handle}
        self.watch = watch
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await FallingEdge(self.tb.dut.clk_i)
            await Timer(2, unit="ps")
            for key, handle in self.handles.items():
                self.watch(key, unsigned(handle), self.tb.cycle)

    def stop(self):
        self.running = False


class HeadLog:
    """Heads of one VC that a port sends, seen on the stage-m output links it can use."""

    def __init__(self, tb, port, ack=False):
        self.port = port
        self.ack = ack
        self.entries = []
        self.listeners = []
        stage_m = tb.config.m
        handles = {link: tb.link_flit(stage_m, link) for link in (port, port ^ 1)}
        self.probe = Probe(tb, handles, self._watch)

    def _watch(self, key, value, cycle):
        if is_valid(value) and bit(value, FLIT_HEAD) and bit(value, FLIT_VC) == int(self.ack):
            header = head_header(value)
            if header.source == self.port:
                self.entries.append((cycle, header))
                for listener in self.listeners:
                    listener(cycle, header)

    def to(self, dest, after=0):
        return [header for cycle, header in self.entries if header.dest == dest and cycle >= after]

    def new(self):
        return [(cycle, header) for cycle, header in self.entries if not header.retransmit]

    def resent(self, dest):
        return [(cycle, header) for cycle, header in self.entries if header.retransmit and header.dest == dest]

    def stop(self):
        self.probe.stop()


async def fault_setup(dut, seed):
    from tb import TestFailure, setup

    tb = await setup(dut, seed)
    checker = tb.fabric_checker()
    if checker is not None and not unsigned(checker.credit_check_enable):
        raise TestFailure("credit conservation switched off in the fabric checker")
    return tb


class Faults:
    """Fault injection by forcing the fabric's link signals from outside the design."""

    def __init__(self, tb):
        self.tb = tb
        self.m = tb.config.m
        self.tampers = []

    def _start(self, level, link, kind, rewrite, cycles, name):
        tamper = Tamper(self.tb, level, link, kind, rewrite, cycles, name)
        self.tampers.append(tamper)
        return tamper

    async def stop_all(self):
        for tamper in self.tampers:
            tamper.stop()
        for tamper in self.tampers:
            await tamper.task
        self.tampers = []

    # FORWARD WIRES
    def flip_flits(self, level, link, mask, count=1, select=is_valid):
        """Flip `mask` on the next `count` flits that `select` picks (an upset on the wires)."""
        left = [count]

        def rewrite(value, cycle):
            if left[0] <= 0 or not select(value):
                return None
            left[0] -= 1
            if left[0] == 0:
                tamper.stop()
            return value ^ mask

        tamper = self._start(level, link, "flit", rewrite, None, f"flip {level}/{link}")
        return tamper

    def stuck_bit(self, level, link, position, level_value=0, cycles=None):
        """A wire stuck at one value whenever a flit is on the link."""

        def rewrite(value, cycle):
            if not is_valid(value):
                return None
            return value & ~(1 << position) | level_value << position

        return self._start(level, link, "flit", rewrite, cycles, f"stuck {level}/{link}")

    def dead_link(self, level, link, cycles=None):
        """Nothing arrives at the receiver: every flit is lost."""
        return self._start(level, link, "flit", lambda value, cycle: 0, cycles, f"dead {level}/{link}")

    def drop_flits(self, level, link, select, count=None):
        """Drop the flits that `select` picks, at most `count` of them."""
        left = [count]

        def rewrite(value, cycle):
            if not is_valid(value) or not select(value):
                return None
            if left[0] is not None:
                if left[0] <= 0:
                    return None
                left[0] -= 1
            return 0

        return self._start(level, link, "flit", rewrite, None, f"drop {level}/{link}")

    def misroute_heads(self, level, link, count=1):
        """Give the next data heads a destination that link cannot reach, with good parity."""
        left = [count]
        if level >= self.m:
            from tb import TestFailure

            raise TestFailure(f"misroute_heads at level {level}: a stage-m link reaches every destination")

        def rewrite(value, cycle):
            if left[0] <= 0 or not is_data_head(value):
                return None
            left[0] -= 1
            header = head_header(value)
            # Stage-i output link j only reaches destinations that agree with j in bits m-1..i.
            header.dest ^= 1 << (self.m - 1)
            header.bcast = 0
            return with_data(value, header.encode())

        return self._start(level, link, "flit", rewrite, None, f"misroute {level}/{link}")

    def drop_worms(self, level, link, select, count=None, vc=0):
        """Drop whole worms whose head `select` picks, and return their credits as a receiver would.

        select(header, cycle) sees each head on that VC. The dropped headers are kept in order.
        """
        state = {"left": count, "open": False, "owed": 0, "dropped": []}

        def rewrite(value, cycle):
            if not is_valid(value) or bit(value, FLIT_VC) != vc:
                return None
            if bit(value, FLIT_HEAD) and not state["open"]:
                header = head_header(value)
                if state["left"] == 0 or not select(header, cycle):
                    return None
                if state["left"] is not None:
                    state["left"] -= 1
                state["dropped"].append((cycle, header))
                state["open"] = not bit(value, FLIT_TAIL)
            elif state["open"]:
                state["open"] = not bit(value, FLIT_TAIL)
            else:
                return None
            state["owed"] += 1
            return 0

        def give_back(value, cycle):
            if not state["owed"] or bit(value, RSP_CREDIT + vc):
                return None
            state["owed"] -= 1
            return value | 1 << (RSP_CREDIT + vc)

        tamper = self._start(level, link, "flit", rewrite, None, f"drop worms {level}/{link}")
        credits = self._start(level, link, "rsp", give_back, None, f"credits {level}/{link}")
        tamper.state = state
        tamper.companion = credits
        return tamper

    # BACKWARD WIRES
    def drop_credits(self, level, link, vc=0, count=1):
        left = [count]

        def rewrite(value, cycle):
            if left[0] <= 0 or not bit(value, RSP_CREDIT + vc):
                return None
            left[0] -= 1
            if left[0] == 0:
                tamper.stop()
            return value & ~(1 << (RSP_CREDIT + vc))

        tamper = self._start(level, link, "rsp", rewrite, None, f"credit {level}/{link}")
        return tamper

    def withhold_credits(self, level, link, vc=0):
        """Keep a link's credits from its sender; release() returns them one per cycle."""
        state = {"held": 0, "holding": True}

        def rewrite(value, cycle):
            credit = bit(value, RSP_CREDIT + vc)
            if state["holding"]:
                if credit:
                    state["held"] += 1
                    return value & ~(1 << (RSP_CREDIT + vc))
                return None
            if state["held"] and not credit:
                state["held"] -= 1
                return value | 1 << (RSP_CREDIT + vc)
            if not state["held"]:
                tamper.stop()
            return None

        tamper = self._start(level, link, "rsp", rewrite, None, f"withhold {level}/{link}")
        tamper.state = state
        tamper.release = lambda: state.update(holding=False)
        return tamper

    def frozen_receiver(self, level, link, cycles=None):
        """The receiver of a link stops: no credit, not empty and not blocked."""
        return self._start(level, link, "rsp", lambda value, cycle: 0, cycles, f"frozen {level}/{link}")

    # BOXES
    def dead_box(self, stage, box, cycles=None):
        """Both output links of a box carry nothing, as when its crossbar has failed.

        An aborted tail still passes, because at a stage-0 bypass the fabric itself drives
        one onto the ejection link, behind the box.
        """

        def rewrite(value, cycle):
            return None if is_poisoned_tail(value) else 0

        return [
            self._start(stage, link, "flit", rewrite, cycles, f"dead box {stage}/{link}")
            for link in box_output_links(stage, box, self.m)
        ]

    def stuck_box(self, stage, box, position=FLIT_DATA + 7, level_value=1, cycles=None):
        """A data bit stuck in a box's crossbar, seen on both of its output links."""
        return [
            self.stuck_bit(stage, link, position, level_value, cycles) for link in box_output_links(stage, box, self.m)
        ]


class LinkCounter:
    """Counts data heads and aborted tails on a set of links and keeps the heads' headers."""

    def __init__(self, tb, links):
        self.heads = 0
        self.aborted = []
        self.headers = []
        handles = {key: tb.link_flit(*key) for key in links}
        self.probe = Probe(tb, handles, self._watch)

    def _watch(self, key, value, cycle):
        if not is_valid(value):
            return
        if is_data_head(value):
            header = head_header(value)
            self.heads += 1
            self.headers.append((cycle, key, header))
        if is_poisoned_tail(value) and not bit(value, FLIT_VC):
            self.aborted.append((cycle, key))

    def stop(self):
        self.probe.stop()


async def wait_register(tb, name, condition, limit, step=8):
    """Poll a register until condition(value) holds; the cycle watchdog fails the test."""
    start = tb.cycle
    while tb.cycle - start <= limit:
        value = await tb.read(name)
        if condition(value):
            return value, tb.cycle - start
        for _ in range(step):
            await RisingEdge(tb.dut.clk_i)
    from tb import TestFailure

    raise TestFailure(f"cycle watchdog: {name} = {value:#x} still not as expected after {limit} cycles")


async def published_labels(tb):
    labels = []
    for index in range(8):
        labels.append(Label.from_register(await tb.read(f"LABEL{index}")))
    return labels


async def wait_labels(tb, expected_links, limit):
    """Wait until the published labels cover exactly the expected (stage, link) set."""
    start = tb.cycle
    while True:
        labels = await published_labels(tb)
        covered = covered_links(labels, tb.config.m)
        if covered == set(expected_links):
            return labels, tb.cycle - start
        if tb.cycle - start > limit:
            from tb import TestFailure

            raise TestFailure(
                f"cycle watchdog: labels cover {sorted(covered)} after {limit} cycles, "
                f"expected {sorted(expected_links)}"
            )
        await tb.cycles(8)


# CONFIGURATION
async def configure(tb, watchdog=None, timeout=None, retry=None, threshold=None, leak=None):
    """Write the timer and threshold registers that are given and commit them."""
    for name, value in (
        ("WATCHDOG_LIMIT", watchdog),
        ("RETRANS_TIMEOUT", timeout),
        ("RETRY_LIMIT", retry),
        ("FAULT_THRESHOLD", threshold),
        ("LEAK_PERIOD", leak),
    ):
        if value is not None:
            await tb.write(name, value)
    await tb.write("CFG_COMMIT", 1)


async def check_no_labels(tb, where=""):
    labels = [label for label in await published_labels(tb) if label is not None]
    if labels:
        tb.board.error(f"{where}: labels {labels} published where no fault was lasting")
    if (await tb.read("IRQ_STATUS")) >> 1 & 1:
        tb.board.error(f"{where}: label event interrupt status set")


async def adopt_labels(tb, expected_links, limit):
    """Wait for the automatic labels of a fault, then mirror them in the model."""
    labels, waited = await wait_labels(tb, expected_links, limit)
    tb.config.labels = labels
    return waited


async def commit_quietly(tb, labels=(), stage0_box_fault=0, stagem_box_fault=0):
    """FAULT_COMMIT without waiting for the fabric, mirrored in the model."""
    slots = list(labels) + [None] * (8 - len(labels))
    for index, label in enumerate(slots):
        await tb.write(f"SW_LABEL{index}", label.to_register() if label else 0)
    await tb.write("STAGEM_BOX_FAULT", stagem_box_fault)
    await tb.write("STAGE0_BOX_FAULT", stage0_box_fault)
    await tb.write("FAULT_COMMIT", 1)
    tb.config.labels = slots
    tb.config.stage0_box_fault = stage0_box_fault
    tb.config.stagem_box_fault = stagem_box_fault


# LOAD AND RECOVERY
class UniformLoad:
    """Bernoulli packet arrivals to uniform destinations; a tile holds at most `depth` packets."""

    def __init__(self, tb, load, depth=2, beats=(1, 16), ports=None):
        self.tb = tb
        self.ports = list(ports) if ports is not None else list(range(tb.num_ports))
        self.beats = beats
        self.depth = depth
        self.rate = load / ((beats[0] + beats[1]) / 2 + 2)
        self.offered_flits = 0
        self.held_flits = 0
        self.cycles = 0
        self.running = True
        tb.cycle_hooks.append(self.tick)

    def tick(self, cycle):
        if not self.running:
            return
        tb = self.tb
        self.cycles += 1
        draw = tb.random.random
        for port in self.ports:
            if draw() >= self.rate:
                continue
            beats = tb.random.randint(*self.beats)
            self.offered_flits += beats + 2
            if len(tb.queues[port]) < self.depth:
                tb.random_packet(port, tb.random.choice(self.ports), beats=beats)
            else:
                self.held_flits += beats + 2

    def stop(self):
        self.running = False
        if self.tick in self.tb.cycle_hooks:
            self.tb.cycle_hooks.remove(self.tick)


def accepted_load(tb, first, last):
    """Delivered data-packet flits per egress port per cycle between two cycles."""
    flits = 0
    for record in tb.board.records:
        for cycle in record.delivered.values():
            if first <= cycle < last:
                flits += len(record.packet.payload) + 2
    return flits / (tb.num_ports * max(1, last - first))


def crosses(config, source, dest, links):
    for first, second in ((source, dest), (dest, source)):
        secondary = select_path(config, first, second) == SECONDARY
        path = path_links(first, second, config.m, secondary)
        if any((stage, link) in links for stage, link in path.items() if stage >= 1):
            return True
    return False


def mark_affected(tb, links):
    """Pairs crossing the fault with packets outstanding, each given a next packet at once."""
    affected = {}
    for (source, dest), queue in tb.board.pending.items():
        if queue and crosses(tb.config, source, dest, links):
            affected[(source, dest)] = list(queue)
    for (source, dest), records in affected.items():
        frame = tb.random_packet(source, dest, beats=4)
        tb.queues[source].remove(frame)
        tb.queues[source].appendleft(frame)
        records.append(frame)
    return affected


def resume_cycles(tb, affected, start):
    worst = 0
    for (source, dest), items in affected.items():
        for item in items:
            record = item.record if hasattr(item, "record") else item
            delivered = record.delivered.get(dest)
            assert delivered is not None, f"packet {record.packet.ident} from {source} to {dest} not delivered"
            worst = max(worst, delivered - start)
    return worst
