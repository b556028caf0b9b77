from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from tb import TestFailure, field, flit_value, set_bits, unsigned
from uk_model import Header, packet_crc, region_members
from uk_model.config import head_allowed
from uk_model.registers import APB_WAIT_STATES, part_command

# uk_flit_t bit positions, MSB first: valid, vc, head, tail, poison, frame_parity, data, data_parity
FLIT_VALID = 38
FLIT_VC = 37
FLIT_HEAD = 36
FLIT_TAIL = 35
DATA_SHIFT = 1
PRIVILEGED = 0b011
STATUS_BUSY = 1
STATUS_DONE = 2
STATUS_ERROR = 4


class LinkMonitor:
    """Checks every fabric link on every cycle against the partition map of the model.

    A head must stay inside its source's partition, on links numbered inside it, and a body
    or tail flit must follow a head seen on the same link and VC. The map in force is set by
    the test: the coarser map of a merge from its go on, the finer map of a split from its
    done on, because a split only switches a drained region.
    """

    def __init__(self, tb, config=None):
        self.tb = tb
        self.config = config or tb.config
        self.m = tb.config.m
        self.handles = []
        for level in range(self.m + 1):
            for link in range(tb.num_ports):
                self.handles.append((level, link, tb.link_flit(level, link)))
        self.open = {}  # (level, link, vc) -> (source, dest) of the open worm
        self.injected = set()  # sources whose heads the testbench forces onto their own links
        self.heads = 0
        self.flits = 0
        self.violations = 0
        self.enabled = True
        tb.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        if self.tb.in_reset:
            self.open.clear()
            return
        if not self.enabled:
            return
        for level, link, handle in self.handles:
            value = unsigned(handle)
            if not value >> FLIT_VALID & 1:
                continue
            self.flits += 1
            vc = value >> FLIT_VC & 1
            key = (level, link, vc)
            if value >> FLIT_HEAD & 1:
                header = Header.decode(value >> DATA_SHIFT & 0xFFFFFFFF)
                self.heads += 1
                source, dest = header.source, header.dest
                if source in self.injected:
                    # An injected head asks to cross on purpose, so only its links are checked.
                    dest = source
                if not head_allowed(self.config, link, source, dest):
                    self._violation(cycle, f"head {header.source}->{header.dest} vc {vc} on level {level} link {link}")
                self.open[key] = (header.source, header.dest)
            elif key not in self.open:
                self._violation(cycle, f"flit without a head on level {level} link {link} vc {vc}")
            if value >> FLIT_TAIL & 1:
                self.open.pop(key, None)

    def _violation(self, cycle, text):
        self.violations += 1
        self.tb.board.error(f"cycle {cycle}: partition boundary crossed: {text}")


class EgressRecorder:
    """Cycle stamps of every egress beat and ingress acceptance on a set of ports."""

    def __init__(self, tb, ports):
        self.tb = tb
        self.mask = sum(1 << port for port in ports)
        self.origin = 0
        self.beats = []
        self.accepted = []
        self.enabled = False
        tb.cycle_hooks.append(self.sample)

    def start(self, origin):
        self.origin = origin
        self.beats = []
        self.accepted = []
        self.enabled = True

    def sample(self, cycle):
        if not self.enabled:
            return
        dut = self.tb.dut
        fired = unsigned(dut.rx_tile_tvalid_o) & unsigned(dut.tile_rx_tready_i) & self.mask
        if fired:
            data = unsigned(dut.rx_tile_tdata_o)
            for port in set_bits(fired):
                self.beats.append((cycle - self.origin, port, field(data, port, 32)))
        taken = unsigned(dut.tx_tile_tready_o) & unsigned(dut.tile_tx_tvalid_i) & self.mask
        for port in set_bits(taken):
            self.accepted.append((cycle - self.origin, port))


# PARTITION COMMANDS
async def issue_command(tb, masks, base, region):
    """Write the shadow masks of the region and the go. Returns the cycle of the go edge."""
    for port in sorted(region_members(base, region, tb.num_ports)):
        await tb.write(f"PART_MASK{port}", masks[port])
    await tb.write("PART_CMD", part_command(base, region))
    return tb.cycle


async def wait_command(tb, limit):
    """Poll PART_STATUS until busy is low; the cycle watchdog fails the test."""
    start = tb.cycle
    while True:
        status = await tb.read("PART_STATUS")
        if not status & STATUS_BUSY:
            return status
        if tb.cycle - start > limit:
            raise TestFailure(f"cycle watchdog: PART_STATUS {status:#x} still busy after {limit} cycles")


def command_result(status):
    """(done, error, code) from PART_STATUS."""
    return bool(status & STATUS_DONE), bool(status & STATUS_ERROR), status >> 8 & 0x3


async def commit_labels(tb, labels):
    """Write the software labels and FAULT_COMMIT and mirror them in the model, without waiting."""
    slots = list(labels) + [None] * (8 - len(labels))
    for index, label in enumerate(slots):
        await tb.write(f"SW_LABEL{index}", label.to_register() if label else 0)
    await tb.write("FAULT_COMMIT", 1)
    tb.config.labels = slots
    return tb.cycle


async def read_active_masks(tb, ports):
    return {port: await tb.read(f"PART_MASK_ACTIVE{port}") for port in ports}


# DIRECT APB ACCESS
class ApbPort:
    """One APB4 transfer at a chosen cycle, driven on falling edges.

    cocotbext-apb starts a transfer whenever its queue runs, so a collision with a hardware
    update at an exact cycle is driven here instead, with the master idle.
    """

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.waits = None  # wait states of the last transfer
        self.returned = None  # simulation time at which the last transfer returned

    async def access(self, address, write=False, data=0, strobe=0xF, prot=PRIVILEGED, at=None, limit=64):
        """One transfer acting on rising edge `at` when given. Returns (rdata, slverr, edge).

        A write acts on the edge that completes it, and a read samples (and clears) on the
        edge that ends its wait state, one before it completes. The returned edge is that
        edge, so a read at edge e returns the state that edge e-1 left. With `at` given,
        the setup phase may follow this port's previous transfer back to back.
        """
        dut = self.dut
        lead = 2 + (APB_WAIT_STATES if write else 0)  # setup driven this many edges ahead
        if at is None or self.returned != get_sim_time():
            await FallingEdge(dut.clk_i)
        while at is not None and self.tb.cycle < at - lead:
            await FallingEdge(dut.clk_i)
        if at is not None and self.tb.cycle != at - lead:
            raise TestFailure(f"APB transfer for edge {at} asked for too late, at cycle {self.tb.cycle}")
        dut.apb_psel_i.value = 1
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = int(write)
        dut.apb_paddr_i.value = address
        dut.apb_pwdata_i.value = data if write else 0
        dut.apb_pstrb_i.value = strobe if write else 0
        dut.apb_pprot_i.value = prot
        await FallingEdge(dut.clk_i)
        dut.apb_penable_i.value = 1
        for waits in range(limit):
            # Sample the access phase once the drive has settled, ahead of the next edge.
            await Timer(1, unit="ps")
            if unsigned(dut.apb_pready_o):
                break
            await FallingEdge(dut.clk_i)
        else:
            raise TestFailure(f"cycle watchdog: pready low for {limit} cycles at {address:#x}")
        self.waits = waits
        rdata = unsigned(dut.apb_prdata_o)
        slverr = unsigned(dut.apb_pslverr_o)
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        edge = self.tb.cycle - (0 if write else APB_WAIT_STATES)
        if at is not None and self.waits != APB_WAIT_STATES:
            raise TestFailure(f"{self.waits} wait states at {address:#x}, acting edge {edge} instead of {at}")
        await FallingEdge(dut.clk_i)
        dut.apb_psel_i.value = 0
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = 0
        dut.apb_pstrb_i.value = 0
        dut.apb_pprot_i.value = 0
        self.returned = get_sim_time()
        return rdata, slverr, edge



async def write_refused(tb, name, value):
    """Write once and tell whether the slave answered PSLVERR."""
    _, error, _ = await ApbPort(tb).access(tb.registers[name].address, write=True, data=value)
    return bool(error)


# FIREWALL INJECTION
async def inject_heads(tb, worms, hold=24):
    """Drive one-payload worms (source, dest, start cycle) on the stage-m output links of idle sources.

    Every source's credits are held back while its worm is in the fabric, and both of its
    level-m link signals are marked forced for the fabric checker.
    """
    dut = tb.dut
    level = tb.config.m
    trains = []
    for source, dest, start in worms:
        header = Header(dest=dest, source=source).encode()
        payload = [0x0BAD_F00D ^ source]
        flits = [flit_value(header, head=True), flit_value(payload[0]),
                 flit_value(packet_crc(header, payload), tail=True)]
        trains.append((tb.link_flit(level, source), tb.link_rsp(level, source), start, flits))
    await FallingEdge(dut.clk_i)
    for (source, _, _), (_, credit, _, _) in zip(worms, trains):
        tb.mark_forced(level, source, "flit")
        tb.mark_forced(level, source, "rsp")
        credit.value = Force(0b001100)
    length = max(start for _, _, start, _ in trains) + 3
    for step in range(length + 1):
        for (source, _, _), (flit, _, start, flits) in zip(worms, trains):
            if start <= step < start + len(flits):
                flit.value = Force(flits[step - start])
            elif step == start + len(flits):
                flit.value = Release()
                tb.mark_forced(level, source, "flit", forced=False)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
    await tb.cycles(hold)
    await FallingEdge(dut.clk_i)
    for (source, _, _), (_, credit, _, _) in zip(worms, trains):
        credit.value = Release()
        tb.mark_forced(level, source, "rsp", forced=False)
    await tb.cycles(4)


async def inject_exchange_head(tb, source, dest):
    await inject_heads(tb, [(source, dest, 0)])


__all__ = [
    "ApbPort",
    "EgressRecorder",
    "LinkMonitor",
    "command_result",
    "commit_labels",
    "inject_exchange_head",
    "inject_heads",
    "issue_command",
    "read_active_masks",
    "wait_command",
    "write_refused",
]
