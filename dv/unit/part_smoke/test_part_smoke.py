"""Partition reconfiguration tests of uk_part_ctl at 64 ports against a cycle model of its rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

NUM_PORTS = 64
LOG_PORTS = 6
NUM_BOXES = NUM_PORTS // 2
ALL_FREE = 0x3F
ALL_PORTS = (1 << NUM_PORTS) - 1
QUIET_CYCLES = 5
# Cycles from the switch pulse to the publication pulse of the bench's fault manager,
# unless a test sets another delay. The region is then held for 8 cycles after the switch.
PUBLISH_DELAY = 7
HELD_AFTER_SWITCH = PUBLISH_DELAY + 1
TOKEN_QUIET_CYCLES = 8

ERROR_REGION = 1
ERROR_TIMEOUT = 2
ERROR_ABORT = 3


# RULES
def same_partition(port, other, free_mask):
    return ((port ^ other) & ~free_mask & ALL_FREE) == 0


def region_ports(base, mask):
    return [port for port in range(NUM_PORTS) if same_partition(port, base, mask)]


def port_vector(ports):
    value = 0
    for port in ports:
        value |= 1 << port
    return value


def command_valid(current, new, base, mask):
    """Pairwise form of the region rules: whole current and new partitions, bit 0 free."""
    region = set(region_ports(base, mask))
    for port in region:
        if not new[port] & 1:
            return False
        for other in range(NUM_PORTS):
            if same_partition(port, other, current[port]) and other not in region:
                return False
            if same_partition(port, other, new[port]) and (other not in region
                                                           or new[other] != new[port]):
                return False
    return True


def forced_bits(masks):
    """A stage-i box is forced straight when its two links lie in different partitions."""
    value = 0
    for stage in range(1, LOG_PORTS):
        for box in range(NUM_BOXES):
            upper = ((box >> stage) << (stage + 1)) | (box & ((1 << stage) - 1))
            lower = upper | (1 << stage)
            if not (same_partition(upper, lower, masks[upper])
                    and same_partition(lower, upper, masks[lower])):
                value |= 1 << (stage * NUM_BOXES + box)
    return value


def random_masks(rng, base, mask, current):
    """Random whole partitions inside a region, keeping the masks outside it."""
    masks = list(current)
    ports = region_ports(base, mask)
    pending = set(ports)
    while pending:
        port = min(pending)
        free = mask & rng.randrange(ALL_FREE + 1) | 1
        members = [other for other in ports if same_partition(other, port, free)]
        if any(other not in pending for other in members):
            free = 1
            members = [port, port ^ 1]
        for other in members:
            masks[other] = free
            pending.discard(other)
    return masks


def pack_masks(masks):
    value = 0
    for port, free in enumerate(masks):
        value |= (free & ALL_FREE) << (6 * port)
    return value


def unpack_masks(value):
    return [(value >> (6 * port)) & ALL_FREE for port in range(NUM_PORTS)]


# CYCLE MODEL
class PartModel:
    """The command sequence of the interface specification, one call per clock cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.phase = "idle"
        self.masks = [ALL_FREE] * NUM_PORTS
        self.forced = 0
        self.base = 0
        self.mask = 0
        self.wait = 0
        self.quiet_run = 0
        self.pulses = {"done": 0, "error": 0, "switch": 0}
        self.code = 0

    def outputs(self):
        region = port_vector(region_ports(self.base, self.mask))
        held = self.phase in ("drain", "publish")
        return {
            "busy": int(self.phase != "idle"),
            "hold": region if held else 0,
            "region_valid": int(self.phase == "drain"),
            "switch": self.pulses["switch"],
            "done": self.pulses["done"],
            "error": self.pulses["error"],
            "masks": list(self.masks),
            "forced": self.forced,
        }

    def step(self, inputs):
        pulses = {"done": 0, "error": 0, "switch": 0}
        if self.phase == "idle":
            if inputs["command"] is not None:
                self.base, self.mask = inputs["command"]
                self.phase = "check"
        elif self.phase == "check":
            if inputs["user_abort"]:
                self.phase = "idle"
                pulses["error"], self.code = 1, ERROR_ABORT
            elif command_valid(self.masks, inputs["shadow"], self.base, self.mask):
                self.phase = "drain"
                self.wait = 0
                self.quiet_run = 0
            else:
                self.phase = "idle"
                pulses["error"], self.code = 1, ERROR_REGION
        elif self.phase == "drain":
            region = region_ports(self.base, self.mask)
            quiet = all((inputs["tx_idle"] >> port) & 1 and (inputs["rx_idle"] >> port) & 1
                        for port in region)
            self.quiet_run = self.quiet_run + 1 if quiet else 0
            timeout = inputs["timeout"]
            if inputs["abort"] or inputs["user_abort"]:
                self.phase = "idle"
                pulses["error"], self.code = 1, ERROR_ABORT
            elif timeout and self.wait >= timeout:
                self.phase = "idle"
                pulses["error"], self.code = 1, ERROR_TIMEOUT
            elif self.quiet_run >= QUIET_CYCLES and inputs["drained"] and not inputs["abort_next"]:
                for port in region:
                    self.masks[port] = inputs["shadow"][port]
                self.forced = forced_bits(self.masks)
                self.phase = "publish"
                pulses["switch"] = 1
            else:
                self.wait += 1
        elif self.phase == "publish":
            # The publication that follows the switch comes after the switch pulse.
            if inputs["published"] and not self.pulses["switch"]:
                self.phase = "idle"
                pulses["done"], self.code = 1, 0
        self.pulses = pulses


# BENCH
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = PartModel()
        self.check_model = True
        self.cycle = 0
        self.command = None
        self.shadow = [ALL_FREE] * NUM_PORTS
        self.timeout = 0
        self.tx_idle = ALL_PORTS
        self.rx_idle = ALL_PORTS
        self.abort = 0
        self.abort_next = 0
        self.user_abort = 0
        self.publish_delay = PUBLISH_DELAY
        self.publish_at = None
        self.stray_published = set()
        self.request = 0
        self.release = 0
        self.present = 0
        # Drain bit from the bench's own fabric occupancy, with the fabric's lag
        self.fabric_busy_until = [0] * NUM_PORTS
        self.drained_override = None
        self.idle_history = []
        self.trace = []
        self.out = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        self.dut.rst_ni.value = 1
        self.drive()
        await Timer(3, "ns")
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.model.reset()
        self.command = None
        self.abort = 0
        self.user_abort = 0
        self.publish_at = None
        self.idle_history = []
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await ReadOnly()
        self.sample()
        self.check_reset_values()
        await Timer(1, "ns")
        self.dut.rst_ni.value = 1
        self.drive()

    def check_reset_values(self):
        out = self.out
        assert out["masks"] == [ALL_FREE] * NUM_PORTS, "masks not at reset value"
        assert out["forced"] == 0 and out["hold"] == 0 and out["busy"] == 0
        assert out["switch"] == 0 and out["done"] == 0 and out["error"] == 0
        assert out["region_valid"] == 0 and out["grant"] == 0

    def region_idle_now(self):
        base, mask = self.model.base, self.model.mask
        return all(self.fabric_busy_until[port] <= self.cycle for port in region_ports(base, mask))

    def drained(self):
        if self.drained_override is not None:
            return self.drained_override
        # The last entry is the current cycle, so these are cycles t-4 and t-3.
        history = self.idle_history
        if len(history) < 5:
            return 0
        return int(history[-5] and history[-4])

    def published(self):
        """The bench's fault manager: one pulse a set delay after the switch pulse."""
        return int(self.cycle == self.publish_at or self.cycle in self.stray_published)

    def drive(self):
        dut = self.dut
        dut.csr_part_command_valid_i.value = int(self.command is not None)
        base, mask = self.command if self.command is not None else (0, 0)
        dut.csr_part_region_base_i.value = base
        dut.csr_part_region_mask_i.value = mask
        dut.csr_part_free_mask_i.value = pack_masks(self.shadow)
        dut.csr_part_timeout_i.value = self.timeout
        dut.tx_part_idle_i.value = self.tx_idle
        dut.rx_part_idle_i.value = self.rx_idle
        dut.fabric_part_drained_i.value = self.drained()
        dut.fault_part_abort_i.value = self.abort
        dut.fault_part_abort_next_i.value = self.abort_next
        dut.csr_part_abort_i.value = self.user_abort
        dut.fault_part_published_i.value = self.published()
        dut.tx_part_token_request_i.value = self.request
        dut.tx_part_token_release_i.value = self.release
        dut.fabric_part_mcast_present_i.value = self.present
        dut.rx_part_mcast_present_i.value = 0

    def sample(self):
        dut = self.dut
        self.out = {
            "cycle": self.cycle,
            "busy": int(dut.part_csr_busy_o.value),
            "hold": int(dut.part_tx_hold_o.value),
            "region_valid": int(dut.part_fault_region_valid_o.value),
            "switch": int(dut.part_fault_switch_o.value),
            "done": int(dut.part_csr_done_o.value),
            "error": int(dut.part_csr_error_o.value),
            "code": int(dut.part_csr_error_code_o.value),
            "masks": unpack_masks(int(dut.part_all_free_mask_o.value)),
            "forced": int(dut.part_fabric_forced_o.value),
            "grant": int(dut.part_tx_token_grant_o.value),
        }

    def compare(self):
        expected = self.model.outputs()
        for key, value in expected.items():
            assert self.out[key] == value, (
                f"cycle {self.cycle}: {key} is {self.out[key]!r}, expected {value!r}")
        if expected["done"] or expected["error"]:
            assert self.out["code"] == self.model.code, (
                f"cycle {self.cycle}: code {self.out['code']}, expected {self.model.code}")

    async def tick(self):
        """One clock cycle: drive this cycle's inputs, step the model, sample the next cycle."""
        self.idle_history.append(self.region_idle_now())
        self.drive()
        inputs = {"command": self.command, "shadow": list(self.shadow), "timeout": self.timeout,
                  "tx_idle": self.tx_idle, "rx_idle": self.rx_idle, "drained": self.drained(),
                  "abort": self.abort, "abort_next": self.abort_next, "user_abort": self.user_abort,
                  "published": self.published()}
        self.model.step(inputs)
        await RisingEdge(self.dut.clk_i)
        await ReadOnly()
        self.cycle += 1
        self.sample()
        self.trace.append(self.out)
        if self.out["switch"]:
            self.publish_at = self.cycle + self.publish_delay
        if self.check_model:
            self.compare()
        await Timer(1, "ns")
        self.command = None
        self.release = 0

    async def run_command(self, base, mask, masks, ports=None, limit=400):
        """Issues a command with the given shadow masks and returns (result, code, cycles)."""
        self.shadow = list(masks)
        self.command = (base, mask)
        start = self.cycle
        for _ in range(limit):
            if ports is not None:
                ports(self)
            await self.tick()
            if self.out["done"] or self.out["error"]:
                result = "done" if self.out["done"] else "error"
                return result, self.out["code"], self.cycle - start
        raise AssertionError(f"command on region ({base}, {mask:#x}) did not end")


def traffic(rng, busy_ports, until_low=2, until_high=40, fabric_extra=4):
    """Ports that stay busy for a random time after the command starts, as a port callback."""
    plan = {}

    def apply(bench):
        if not plan:
            for port in busy_ports:
                tx_end = bench.cycle + rng.randint(until_low, until_high)
                rx_end = bench.cycle + rng.randint(until_low, until_high)
                plan[port] = (tx_end, rx_end)
                bench.fabric_busy_until[port] = max(tx_end, rx_end) + rng.randint(0, fabric_extra)
        tx_idle, rx_idle = ALL_PORTS, ALL_PORTS
        for port, (tx_end, rx_end) in plan.items():
            if bench.cycle < tx_end:
                tx_idle &= ~(1 << port)
            if bench.cycle < rx_end:
                rx_idle &= ~(1 << port)
        bench.tx_idle, bench.rx_idle = tx_idle, rx_idle

    return apply


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


async def idle_cycles(bench, count):
    for _ in range(count):
        await bench.tick()


# TESTS
@cocotb.test()
async def test_split_and_merge(dut):
    """Split the network into halves and quarters under traffic and merge it back."""
    rng = random.Random(11)
    bench = await new_bench(dut)
    await idle_cycles(bench, 5)

    # Whole network into two halves of 32
    split = [0x1F] * NUM_PORTS
    result, code, _ = await bench.run_command(0, 0x3F, split,
                                              traffic(rng, range(NUM_PORTS)))
    assert (result, code) == ("done", 0)
    assert bench.out["masks"] == split
    assert bench.out["forced"] == forced_bits(split)
    await idle_cycles(bench, 3)

    # Lower half into quarters while the upper half never goes idle
    # The upper half's shadow masks differ from its active masks and must be ignored
    quarters = [0x0F if port < 32 else 0x07 for port in range(NUM_PORTS)]
    busy_outside = ALL_PORTS & ~((1 << 32) - 1)
    holds = []

    def lower_traffic(state=traffic(rng, range(32))):
        def apply(bench):
            state(bench)
            bench.tx_idle &= ~busy_outside
            bench.rx_idle &= ~busy_outside
            for port in range(32, NUM_PORTS):
                bench.fabric_busy_until[port] = bench.cycle + 10
            holds.append(bench.out["hold"])
        return apply

    result, code, _ = await bench.run_command(0, 0x1F, quarters, lower_traffic())
    assert (result, code) == ("done", 0)
    assert all((hold >> 32) == 0 for hold in holds), "upper half held"
    assert bench.out["masks"] == [0x0F] * 32 + [0x1F] * 32

    # Merge the quarters back, then the halves
    result, code, _ = await bench.run_command(0, 0x1F, split, traffic(rng, range(32)))
    assert (result, code) == ("done", 0)
    result, code, _ = await bench.run_command(0, 0x3F, [ALL_FREE] * NUM_PORTS,
                                              traffic(rng, range(NUM_PORTS)))
    assert (result, code) == ("done", 0)
    assert bench.out["forced"] == 0

    # Random series of regions that hold whole current partitions
    outcomes = {"done": 0, "error": 0}
    for _ in range(24):
        current = bench.model.masks
        base = rng.randrange(NUM_PORTS)
        mask = rng.choice([0x3F, 0x1F, 0x2F, 0x37, 0x0F, 0x33, 0x07, 0x03])
        if not command_valid(current, current, base, mask):
            mask = 0x3F
        new = random_masks(rng, base, mask, current)
        busy = rng.sample(range(NUM_PORTS), rng.randint(0, NUM_PORTS))
        result, _, _ = await bench.run_command(base, mask, new, traffic(rng, busy))
        outcomes[result] += 1
        await idle_cycles(bench, rng.randint(0, 3))
    dut._log.info("random commands: %s", outcomes)
    assert outcomes["done"] == 24


@cocotb.test()
async def test_rejected_regions(dut):
    """Each kind of invalid region ends with code 1, holds nothing and changes nothing."""
    bench = await new_bench(dut)
    halves_map = [0x1F] * NUM_PORTS
    result, code, _ = await bench.run_command(0, 0x3F, halves_map)
    assert (result, code) == ("done", 0)

    cases = []
    # Region smaller than a current partition
    cases.append(("current partition leaves the region", 0, 0x0F, [0x0F] * NUM_PORTS))
    # New partition leaves the region
    cases.append(("new partition leaves the region", 32, 0x1F, [ALL_FREE] * NUM_PORTS))
    # Ports of one new partition disagree
    broken = list(halves_map)
    for port in range(16):
        broken[port] = 0x0F
    broken[5] = 0x07
    cases.append(("new partition not whole", 0, 0x1F, broken))
    # New mask fixes bit 0
    fixed = list(halves_map)
    for port in range(32, 64):
        fixed[port] = 0x1E
    cases.append(("new mask fixes bit 0", 32, 0x1F, fixed))

    for name, base, mask, masks in cases:
        assert not command_valid(bench.model.masks, masks, base, mask), name
        start = bench.cycle
        before = bench.out["masks"], bench.out["forced"]
        held = []

        def watch(bench):
            held.append(bench.out["hold"])

        result, code, cycles = await bench.run_command(base, mask, masks, watch)
        assert (result, code) == ("error", ERROR_REGION), f"{name}: {result} {code}"
        assert cycles == 2, f"{name}: result after {cycles} cycles"
        assert not any(held), f"{name}: region held"
        assert (bench.out["masks"], bench.out["forced"]) == before, f"{name}: state changed"
        dut._log.info("%s: rejected %d cycles after cycle %d", name, cycles, start)
        await idle_cycles(bench, 2)

    # The same shadow masks pass on a region that covers them
    result, code, _ = await bench.run_command(0, 0x3F, [0x0F] * NUM_PORTS)
    assert (result, code) == ("done", 0)


@cocotb.test()
async def test_timeout(dut):
    """A region that never drains times out with nothing switched, and the boundary cycle."""
    bench = await new_bench(dut)
    bench.timeout = 20
    split = [0x1F] * NUM_PORTS

    # Port 9 never idles
    def stuck(bench):
        bench.tx_idle = ALL_PORTS & ~(1 << 9)

    result, code, cycles = await bench.run_command(0, 0x3F, split, stuck)
    assert (result, code) == ("error", ERROR_TIMEOUT)
    # Go in cycle 0, check in 1, wait cycles 2 to 21, timeout taken in cycle 22
    assert cycles == 2 + bench.timeout + 1, cycles
    assert bench.out["masks"] == [ALL_FREE] * NUM_PORTS and bench.out["hold"] == 0
    bench.tx_idle = ALL_PORTS
    await idle_cycles(bench, 3)

    # Port 9 turns idle so that the switch falls on the last allowed wait cycle, then one
    # cycle later, where the timeout wins
    for idle_from, expected in ((bench.timeout - QUIET_CYCLES, "done"),
                                (bench.timeout - QUIET_CYCLES + 1, "error")):
        start = bench.cycle

        def late(bench, start=start, idle_from=idle_from):
            wait = bench.cycle - start - 2
            bench.tx_idle = ALL_PORTS if wait >= idle_from else ALL_PORTS & ~(1 << 9)

        result, code, _ = await bench.run_command(0, 0x3F, split, late)
        assert result == expected, (idle_from, result, code)
        if result == "error":
            assert code == ERROR_TIMEOUT
        await idle_cycles(bench, 3)
        split = [ALL_FREE] * NUM_PORTS if bench.model.masks[0] == 0x1F else split

    # Timeout 0 waits as long as it takes
    bench.timeout = 0
    busy = traffic(random.Random(3), [9], 300, 300)
    result, code, cycles = await bench.run_command(0, 0x3F, split, busy, limit=600)
    assert (result, code) == ("done", 0) and cycles > 300


@cocotb.test()
async def test_abort(dut):
    """A fault label in the region aborts the wait with code 3, and wins over the switch."""
    bench = await new_bench(dut)
    split = [0x1F] * NUM_PORTS
    start = bench.cycle

    def abort_in_wait(bench):
        bench.tx_idle = ALL_PORTS & ~(1 << 40)
        bench.abort = int(bench.cycle - start == 12)

    result, code, cycles = await bench.run_command(0, 0x3F, split, abort_in_wait)
    assert (result, code) == ("error", ERROR_ABORT) and cycles == 13
    assert bench.out["masks"] == [ALL_FREE] * NUM_PORTS
    bench.abort = 0
    bench.tx_idle = ALL_PORTS
    await idle_cycles(bench, 3)

    # Abort exactly in the cycle in which the switch would be taken
    start = bench.cycle
    switch_cycle = start + 2 + QUIET_CYCLES - 1

    def abort_at_switch(bench):
        bench.abort = int(bench.cycle == switch_cycle)

    result, code, _ = await bench.run_command(0, 0x3F, split, abort_at_switch)
    assert (result, code) == ("error", ERROR_ABORT)
    assert not any(out["switch"] for out in bench.trace[-12:])
    assert bench.out["masks"] == [ALL_FREE] * NUM_PORTS
    bench.abort = 0
    await idle_cycles(bench, 3)

    # The fault manager's abort condition in the switch cycle holds the switch, and its
    # registered abort on the next edge ends the command
    start = bench.cycle
    switch_cycle = start + 2 + QUIET_CYCLES - 1

    def abort_after_condition(bench):
        bench.abort_next = int(bench.cycle == switch_cycle)
        bench.abort = int(bench.cycle == switch_cycle + 1)

    result, code, _ = await bench.run_command(0, 0x3F, split, abort_after_condition)
    assert (result, code) == ("error", ERROR_ABORT)
    assert not any(out["switch"] for out in bench.trace[-12:])
    assert bench.out["masks"] == [ALL_FREE] * NUM_PORTS
    bench.abort = bench.abort_next = 0
    await idle_cycles(bench, 3)

    # Abort outside the wait is ignored: while idle and while waiting for publication
    bench.abort = 1
    await idle_cycles(bench, 3)
    assert bench.out["error"] == 0
    start = bench.cycle

    def abort_after_switch(bench):
        bench.abort = int(bench.cycle - start > 2 + QUIET_CYCLES)

    result, code, _ = await bench.run_command(0, 0x3F, split, abort_after_switch)
    assert (result, code) == ("done", 0)
    bench.abort = 0
    assert bench.out["masks"] == split


@cocotb.test()
async def test_user_abort(dut):
    """A software abort ends a command that has not switched with code 3 and old masks."""
    bench = await new_bench(dut)
    halves = [0x1F] * NUM_PORTS
    whole = [ALL_FREE] * NUM_PORTS

    async def command(masks, hook, timeout=0):
        start = bench.cycle
        bench.timeout = timeout
        held = []

        def apply(bench):
            hook(bench, bench.cycle - start)
            held.append(bench.out["hold"])

        result = await bench.run_command(0, 0x3F, masks, apply)
        bench.user_abort = bench.abort = 0
        bench.tx_idle = ALL_PORTS
        switched = any(out["switch"] for out in bench.trace[-len(held):])
        await idle_cycles(bench, 3)
        return result, switched, held

    # While waiting for a port that never drains: the tile stopped, timeout 0
    def stopped_tile(bench, cycle):
        bench.tx_idle = ALL_PORTS & ~(1 << 40)
        bench.user_abort = int(cycle == 30)

    (result, code, cycles), switched, held = await command(halves, stopped_tile)
    assert (result, code, cycles) == ("error", ERROR_ABORT, 31), (result, code, cycles)
    assert not switched and bench.out["masks"] == whole
    assert held[-1] == ALL_PORTS and bench.out["hold"] == 0 and bench.out["busy"] == 0

    # The region resumes: the same command with the tile running again passes
    (result, code, _), switched, _ = await command(halves, lambda bench, cycle: None)
    assert (result, code) == ("done", 0) and switched and bench.out["masks"] == halves

    # In the cycle in which the switch would be taken: the abort wins
    def at_switch(bench, cycle):
        bench.user_abort = int(cycle == 2 + QUIET_CYCLES - 1)

    (result, code, _), switched, _ = await command(whole, at_switch)
    assert (result, code) == ("error", ERROR_ABORT) and not switched
    assert bench.out["masks"] == halves

    # One cycle later the switch has been taken, the abort is ignored and done follows
    def after_switch(bench, cycle):
        bench.user_abort = int(cycle == 2 + QUIET_CYCLES)

    (result, code, _), switched, _ = await command(whole, after_switch)
    assert (result, code) == ("done", 0) and switched and bench.out["masks"] == whole

    # In the check cycle, before anything is held
    def at_check(bench, cycle):
        bench.user_abort = int(cycle == 1)

    (result, code, cycles), switched, held = await command(halves, at_check)
    assert (result, code, cycles) == ("error", ERROR_ABORT, 2) and not any(held)
    assert bench.out["masks"] == whole

    # While waiting for publication, in every cycle: ignored, done once published
    bench.publish_delay = 40

    def while_publishing(bench, cycle):
        bench.user_abort = int(bench.model.phase == "publish")

    (result, code, _), switched, _ = await command(halves, while_publishing)
    assert (result, code) == ("done", 0) and bench.out["masks"] == halves
    bench.publish_delay = PUBLISH_DELAY

    # With a label abort in the same cycle: one result, code 3
    def with_label(bench, cycle):
        bench.tx_idle = ALL_PORTS & ~(1 << 7)
        bench.user_abort = bench.abort = int(cycle == 9)

    (result, code, cycles), switched, _ = await command(whole, with_label)
    assert (result, code, cycles) == ("error", ERROR_ABORT, 10) and not switched

    # With the expiry of the timeout in the same cycle: code 3
    def with_timeout(bench, cycle):
        bench.tx_idle = ALL_PORTS & ~(1 << 7)
        bench.user_abort = int(cycle == 2 + 20)

    (result, code, cycles), switched, _ = await command(whole, with_timeout, timeout=20)
    assert (result, code, cycles) == ("error", ERROR_ABORT, 23) and not switched
    assert bench.out["masks"] == halves

    # While idle: nothing happens, and the next command is not disturbed
    bench.user_abort = 1
    await idle_cycles(bench, 4)
    assert bench.out["error"] == 0 and bench.out["busy"] == 0
    bench.user_abort = 0
    (result, code, _), switched, _ = await command(whole, lambda bench, cycle: None)
    assert (result, code) == ("done", 0) and bench.out["masks"] == whole


@cocotb.test()
async def test_hold_until_publication(dut):
    """The region stays held after the switch until the publication pulse, however late."""
    bench = await new_bench(dut)
    masks = [0x1F] * NUM_PORTS
    for delay in (1, 2, 7, 33, 400, 1500):
        bench.publish_delay = delay
        # Stray publication pulses while idle and while waiting for the drain are ignored
        stray_start = bench.cycle
        bench.stray_published = {stray_start + 1, stray_start + 6, stray_start + 12}
        holds = []

        def busy_port(bench, start=stray_start, holds=holds):
            holds.append((bench.cycle, bench.out["hold"], bench.out["switch"]))
            bench.tx_idle = ALL_PORTS if bench.cycle - start >= 14 else ALL_PORTS & ~(1 << 21)

        await idle_cycles(bench, 3)
        result, code, _ = await bench.run_command(0, 0x3F, masks, busy_port, limit=delay + 100)
        assert (result, code) == ("done", 0), (delay, result, code)
        switch = [cycle for cycle, _, pulse in holds if pulse][-1]
        done = bench.cycle
        assert done - switch == delay + 1, (delay, switch, done)
        assert switch > stray_start + 14
        assert all(hold == ALL_PORTS for cycle, hold, _ in holds if cycle >= switch)
        assert bench.out["hold"] == 0
        bench.stray_published = set()
        bench.tx_idle = ALL_PORTS
        masks = [ALL_FREE] * NUM_PORTS if masks[0] == 0x1F else [0x1F] * NUM_PORTS
    bench.publish_delay = PUBLISH_DELAY


@cocotb.test()
async def test_stale_drain(dut):
    """Ports idle while the fabric still holds flits: the switch waits for a fresh drain bit."""
    rng = random.Random(5)
    bench = await new_bench(dut)
    masks = [ALL_FREE] * NUM_PORTS
    for trial in range(8):
        masks = [0x1F] * NUM_PORTS if masks[0] == ALL_FREE else [ALL_FREE] * NUM_PORTS
        lag = rng.randint(1, 6)
        state = {}

        def late_flits(bench, lag=lag, state=state):
            if not state:
                state["idle_at"] = bench.cycle + rng.randint(3, 12)
                for port in rng.sample(range(NUM_PORTS), 4):
                    bench.fabric_busy_until[port] = state["idle_at"] + lag
            ready = bench.cycle >= state["idle_at"]
            bench.tx_idle = bench.rx_idle = ALL_PORTS if ready else 0

        result, code, _ = await bench.run_command(0, 0x3F, masks, late_flits)
        assert (result, code) == ("done", 0)
        switch = [out["cycle"] for out in bench.trace if out["switch"]][-1]
        fabric_end = state["idle_at"] + lag
        # The last flit leaves in cycle fabric_end - 1; the bit can show it from fabric_end + 4
        assert switch >= fabric_end + 5, (trial, switch, fabric_end)
        await idle_cycles(bench, 2)

    # A drain bit that stays high never replaces the ports' own idle state
    bench.drained_override = 1
    start = bench.cycle

    def slow_ports(bench):
        idle = bench.cycle - start >= 30
        bench.tx_idle = ALL_PORTS if idle else ALL_PORTS & ~(1 << 63)

    masks = [0x1F] * NUM_PORTS if masks[0] == ALL_FREE else [ALL_FREE] * NUM_PORTS
    result, code, cycles = await bench.run_command(0, 0x3F, masks, slow_ports)
    assert (result, code) == ("done", 0) and cycles >= 30 + QUIET_CYCLES
    bench.drained_override = None


@cocotb.test()
async def test_reset_during_command(dut):
    """Reset while waiting and while settling restores the reset configuration."""
    bench = await new_bench(dut)
    split = [0x1F] * NUM_PORTS
    result, code, _ = await bench.run_command(0, 0x3F, split)
    assert (result, code) == ("done", 0)

    # Reset in the wait, with a token held
    bench.request = 1 << 33
    bench.shadow = [0x0F] * NUM_PORTS
    bench.command = (0, 0x3F)
    bench.tx_idle = 0
    await idle_cycles(bench, 10)
    assert bench.out["region_valid"] == 1 and bench.out["grant"] == 1 << 33
    bench.request = 0
    await bench.reset(2)

    # A command taken in the first cycle after reset
    bench.tx_idle = ALL_PORTS
    result, code, _ = await bench.run_command(0, 0x3F, split)
    assert (result, code) == ("done", 0)

    # Reset while waiting for publication
    bench.shadow = [0x0F] * NUM_PORTS
    bench.command = (0, 0x3F)
    for _ in range(30):
        await bench.tick()
        if bench.out["switch"]:
            break
    assert bench.out["switch"] == 1
    await bench.tick()
    await bench.reset(1)
    await idle_cycles(bench, 5)
    assert bench.out["masks"] == [ALL_FREE] * NUM_PORTS


@cocotb.test()
async def test_token(dut):
    """One multicast token per partition across a split and a merge."""
    bench = await new_bench(dut)
    bench.check_model = False
    grants = []

    async def run(cycles, hook=None):
        for _ in range(cycles):
            if hook:
                hook(bench)
            await bench.tick()
            grants.append((bench.cycle, bench.out["grant"]))

    def holders(grant, ports):
        return [port for port in ports if (grant >> port) & 1]

    # One partition: ports 3 and 40 ask together, one at a time is served
    bench.request = (1 << 3) | (1 << 40)
    await run(4)
    first = holders(bench.out["grant"], (3, 40))
    assert len(first) == 1, first
    bench.request &= ~(1 << first[0])
    bench.release = 1 << first[0]
    release_cycle = bench.cycle
    await run(TOKEN_QUIET_CYCLES + 6)
    second = [port for port in (3, 40) if port != first[0]][0]
    rise = next(cycle for cycle, grant in grants if (grant >> second) & 1)
    # Holder cleared after the release cycle, then eight quiet cycles before a new win
    assert release_cycle + 1 + TOKEN_QUIET_CYCLES <= rise <= release_cycle + 4 + TOKEN_QUIET_CYCLES, (
        rise, release_cycle)
    assert holders(bench.out["grant"], (3, 40)) == [second]

    # Split while the second port holds the token: the command waits for its release
    split = [0x1F] * NUM_PORTS
    bench.shadow = split
    bench.command = (0, 0x3F)
    await run(30)
    assert bench.out["busy"] == 1 and bench.out["masks"] == [ALL_FREE] * NUM_PORTS
    bench.request = 0
    bench.release = 1 << second
    release_cycle = bench.cycle
    switch_at = None
    for _ in range(40):
        await run(1)
        if bench.out["switch"]:
            switch_at = bench.cycle
            break
    assert switch_at is not None, "no switch after the release"
    # Token quiet time after the release, then the region's quiet window
    assert switch_at >= release_cycle + TOKEN_QUIET_CYCLES + QUIET_CYCLES, (switch_at,
                                                                           release_cycle)
    await run(HELD_AFTER_SWITCH + 2)
    assert bench.out["masks"] == split

    # Two halves: both ask and both hold at once
    bench.request = (1 << 3) | (1 << 40)
    await run(4)
    assert holders(bench.out["grant"], (3, 40)) == [3, 40]
    bench.request = 0
    bench.release = (1 << 3) | (1 << 40)
    await run(TOKEN_QUIET_CYCLES + 4)

    # A held port that is idle never takes the token; a busy one does and delays the merge
    bench.shadow = [ALL_FREE] * NUM_PORTS
    bench.command = (0, 0x3F)
    bench.tx_idle = ALL_PORTS
    await run(2)
    bench.request = 1 << 5
    await run(10)
    assert not (bench.out["grant"] >> 5) & 1, "idle held port granted"
    bench.request = 0
    await run(HELD_AFTER_SWITCH + 4)
    assert bench.out["masks"] == [ALL_FREE] * NUM_PORTS

    bench.shadow = split
    bench.command = (0, 0x3F)
    bench.tx_idle = ALL_PORTS & ~(1 << 5)
    await run(2)
    bench.request = 1 << 5
    await run(6)
    assert (bench.out["grant"] >> 5) & 1, "busy held port not granted"
    bench.tx_idle = ALL_PORTS
    await run(20)
    assert bench.out["busy"] == 1 and bench.out["masks"] == [ALL_FREE] * NUM_PORTS
    bench.request = 0
    bench.release = 1 << 5
    await run(TOKEN_QUIET_CYCLES + QUIET_CYCLES + HELD_AFTER_SWITCH + 8)
    assert bench.out["busy"] == 0 and bench.out["masks"] == split

    # Merge back: one token for 64 ports again
    bench.shadow = [ALL_FREE] * NUM_PORTS
    bench.command = (0, 0x3F)
    await run(QUIET_CYCLES + HELD_AFTER_SWITCH + 6)
    assert bench.out["masks"] == [ALL_FREE] * NUM_PORTS
    bench.request = (1 << 3) | (1 << 40)
    await run(6)
    assert len(holders(bench.out["grant"], (3, 40))) == 1


@cocotb.test()
async def test_random_commands(dut):
    """Random commands with random traffic, aborts, timeouts and publication delays."""
    rng = random.Random(23)
    bench = await new_bench(dut)
    results = {}
    for _ in range(60):
        current = bench.model.masks
        base = rng.randrange(NUM_PORTS)
        mask = rng.choice([0x3F, 0x1F, 0x3E, 0x2F, 0x0F, 0x33, 0x07, 0x03, 0x01])
        if rng.random() < 0.85:
            # Mostly regions that hold whole current partitions
            mask |= current[base]
            if not command_valid(current, current, base, mask):
                mask = ALL_FREE
        new = random_masks(rng, base, mask | 1, current)
        kind = rng.random()
        if kind < 0.1:
            new[rng.choice(region_ports(base, mask))] &= 0x3E
        elif kind < 0.2:
            new[rng.choice(region_ports(base, mask))] = rng.randrange(ALL_FREE + 1) | 1
        if rng.random() < 0.5:
            # Shadow masks outside the region are ignored, whatever they hold
            inside = set(region_ports(base, mask))
            for port in range(NUM_PORTS):
                if port not in inside:
                    new[port] = rng.randrange(ALL_FREE + 1)
        bench.timeout = rng.choice([0, 0, rng.randint(1, 12), rng.randint(10, 60)])
        busy = rng.sample(range(NUM_PORTS), rng.randint(0, 16))
        activity = traffic(rng, busy, 1, 50, 6)
        abort_at = bench.cycle + rng.randint(2, 80) if rng.random() < 0.25 else None
        user_abort_at = bench.cycle + rng.randint(1, 80) if rng.random() < 0.2 else None
        bench.publish_delay = rng.choice([1, 3, PUBLISH_DELAY, rng.randint(1, 120)])

        def ports(bench, activity=activity, abort_at=abort_at, user_abort_at=user_abort_at):
            activity(bench)
            bench.abort = int(bench.cycle == abort_at)
            bench.abort_next = int(abort_at is not None and bench.cycle + 1 == abort_at)
            bench.user_abort = int(bench.cycle == user_abort_at)

        result, code, _ = await bench.run_command(base, mask, new, ports)
        results[(result, code)] = results.get((result, code), 0) + 1
        bench.abort = bench.abort_next = bench.user_abort = 0
        await idle_cycles(bench, rng.randint(0, 4))
    dut._log.info("results: %s", results)
    assert len(results) == 4, results
