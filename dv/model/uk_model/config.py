from dataclasses import dataclass, field

NUM_LABELS = 8
FULL_MASK_64 = 0x3F


def log2(value):
    width = value.bit_length() - 1
    if value <= 0 or (1 << width) != value:
        raise ValueError(f"{value} is not a power of two")
    return width


@dataclass(frozen=True)
class Label:
    stage: int  # 1..m, m meaning a stage-m output link
    link: int
    box: bool = False  # bit `stage` of link is don't-care

    def dont_care_bit(self, m):
        """Bit a box label leaves free: bit `stage`, or bit 0 for a stage-m box."""
        if not self.box:
            return None
        return 0 if self.stage >= m else self.stage

    def covers(self, stage, link, m):
        if stage != self.stage:
            return False
        free = self.dont_care_bit(m)
        if free is None:
            return link == self.link
        return (link | (1 << free)) == (self.link | (1 << free))

    def links(self, m):
        free = self.dont_care_bit(m)
        if free is None:
            return (self.link,)
        low = self.link & ~(1 << free)
        return (low, low | (1 << free))

    def to_register(self):
        return (1 << 31) | (int(self.box) << 30) | (self.stage << 8) | self.link

    @staticmethod
    def from_register(value):
        if not value >> 31 & 1:
            return None
        return Label(stage=value >> 8 & 0x7, link=value & 0x3F, box=bool(value >> 30 & 1))


@dataclass
class Config:
    """Run-time configuration as software commits it."""

    num_ports: int = 64
    free_mask: list = None  # per port, bit 0 always free
    labels: list = field(default_factory=lambda: [None] * NUM_LABELS)
    stagem_force: bool = False
    stagem_box_fault: int = 0
    stage0_box_fault: int = 0
    purged: frozenset = frozenset()  # (stage, link) dead without a label

    def __post_init__(self):
        self.m = log2(self.num_ports)
        self.full = self.num_ports - 1
        if self.free_mask is None:
            self.free_mask = [self.full] * self.num_ports
        self.free_mask = [(mask | 1) & self.full for mask in self.free_mask]
        if len(self.labels) < NUM_LABELS:
            self.labels = list(self.labels) + [None] * (NUM_LABELS - len(self.labels))

    def copy(self):
        return Config(
            num_ports=self.num_ports,
            free_mask=list(self.free_mask),
            labels=list(self.labels),
            stagem_force=self.stagem_force,
            stagem_box_fault=self.stagem_box_fault,
            stage0_box_fault=self.stage0_box_fault,
            purged=frozenset(self.purged),
        )

    # PARTITIONS
    def same_partition(self, port, other):
        fixed = ~self.free_mask[port] & self.full
        return (other & fixed) == (port & fixed)

    def partition(self, port):
        return frozenset(q for q in range(self.num_ports) if self.same_partition(port, q))

    def partitions(self):
        seen = set()
        result = []
        for port in range(self.num_ports):
            if port not in seen:
                members = self.partition(port)
                seen |= members
                result.append(members)
        return result

    def forced(self, stage, box):
        """A stage-i box, 1 <= i < m, is forced straight when bit i is fixed for its upper link."""
        if not 1 <= stage < self.m:
            return False
        upper = insert_bit(box, stage, 0)
        return not self.free_mask[upper] >> stage & 1

    # LABELS
    def valid_labels(self):
        """Labels that are held: valid, with a stage from 1 to m."""
        return [label for label in self.labels if label is not None and 1 <= label.stage <= self.m]

    def link_purged(self, stage, link):
        return (stage, link) in self.purged

    def label_in_partition(self, label, members):
        return any(link in members for link in label.links(self.m))

    # ENABLES AND BYPASSES
    def stage0_bypass(self, box):
        return bool(self.stage0_box_fault >> box & 1)

    def purge_in_partition(self, members):
        """A purged link belongs to the partition of the port with its number."""
        return any(link in members for _, link in self.purged)

    def stagem_enable(self, box):
        """Stage-m box b is enabled when healthy and its partition needs it (or STAGEM_FORCE).

        The partition of port 2b needs it for a label, a purged link or a bypassed stage-0 box.
        """
        if self.stagem_box_fault >> box & 1:
            return False
        if self.stagem_force:
            return True
        members = self.partition(2 * box)
        if any(self.label_in_partition(label, members) for label in self.valid_labels()):
            return True
        if self.purge_in_partition(members):
            return True
        return any(self.stage0_bypass(port >> 1) for port in members)

    def stagem_enable_mask(self):
        return sum(int(self.stagem_enable(box)) << box for box in range(self.num_ports // 2))

    def stage0_bypass_mask(self):
        return self.stage0_box_fault & ((1 << (self.num_ports // 2)) - 1)

    def cube0_lost(self):
        for members in self.partitions():
            boxes = {port >> 1 for port in members}
            if any(self.stagem_box_fault >> b & 1 for b in boxes) and any(
                self.stage0_box_fault >> b & 1 for b in boxes
            ):
                return True
        return False


def purged_links(faulted, labels, m):
    """Links with a lasting fault that no published label covers.

    The table holds eight labels, and a link it cannot label is purged. Software sees which
    links got labels in LABEL[a], so a test that knows its faulted links derives the rest.
    """
    held = [label for label in labels if label is not None and 1 <= label.stage <= m]
    return frozenset(
        (stage, link) for stage, link in faulted
        if 1 <= stage <= m and not any(label.covers(stage, link, m) for label in held)
    )


def insert_bit(value, position, bit):
    low = value & ((1 << position) - 1)
    high = value >> position
    return (high << (position + 1)) | (bit << position) | low


def region_members(base, mask, num_ports):
    fixed = ~mask & (num_ports - 1)
    return frozenset(q for q in range(num_ports) if (q & fixed) == (base & fixed))


def partition_command_error(config, base, mask, new_masks):
    """Expected PART_CMD error code (0 accepted) for a region and the shadow masks."""
    full = config.num_ports - 1
    # A region mask with bit 0 clear splits every partition, so it is refused below.
    region = region_members(base, mask, config.num_ports)
    new = [((m | 1) & full) for m in new_masks]
    for port in region:
        if not new_masks[port] & 1:
            return 1
        if not config.partition(port) <= region:
            return 1
        fixed = ~new[port] & full
        new_partition = {q for q in range(config.num_ports) if (q & fixed) == (port & fixed)}
        if not new_partition <= region:
            return 1
        if any(new[q] != new[port] for q in new_partition):
            return 1
    return 0


def apply_partition_command(config, base, mask, new_masks):
    result = config.copy()
    if partition_command_error(config, base, mask, new_masks):
        return result
    for port in region_members(base, mask, config.num_ports):
        result.free_mask[port] = (new_masks[port] | 1) & config.full
    return result


# PARTITION COMMAND OUTCOMES
PART_ERROR_NONE = 0
PART_ERROR_REGION = 1
PART_ERROR_TIMEOUT = 2
PART_ERROR_ABORTED = 3


# Rising edges from the one that completes the go on an idle region to the start of the
# hold and to the switch.
HOLD_EDGE = 2
SWITCH_EDGE_IDLE = 7

# Rising edges from the one that completes a FAULT_COMMIT write on an idle unit to its
# step one (dead marks) and its step two (labels in LABEL).
COMMIT_STEP_ONE_EDGE = 6
COMMIT_LABEL_EDGE = 14


def partition_command_outcome(config, base, mask, new_masks, aborted=False, abort_meets_switch=False,
                              timed_out=False):
    """Result code and configuration after a command.

    A rejected region reports code 1 before any abort can reach it. An abort (``PART_CMD``
    bit 30 while busy, or a label in the region) that comes before the switch or in its
    cycle ends the command with code 3, and the region resumes with its old masks. An abort
    wins over a timeout expiry in the same cycle, and a timeout wins over the switch. An
    abort after the switch is ignored.
    """
    code = partition_command_error(config, base, mask, new_masks)
    if code:
        return code, config.copy()
    if aborted or abort_meets_switch:
        return PART_ERROR_ABORTED, config.copy()
    if timed_out:
        return PART_ERROR_TIMEOUT, config.copy()
    return PART_ERROR_NONE, apply_partition_command(config, base, mask, new_masks)


def abort_edge_outcome(config, base, mask, new_masks, edge):
    """Outcome of a software abort whose write completes on rising edge `edge` after the go.

    On an idle region the masks change on the 7th edge. An abort completing on the 6th edge
    reaches the controller in the switch cycle and wins.
    """
    before = edge < SWITCH_EDGE_IDLE - 1
    meets = edge == SWITCH_EDGE_IDLE - 1
    return partition_command_outcome(config, base, mask, new_masks, aborted=before, abort_meets_switch=meets)


def label_commit_outcomes(config, base, mask, new_masks, label, edge, published=(None, None)):
    """Outcomes allowed for a command on an idle region and a FAULT_COMMIT of `label` whose
    write completes on rising edge `edge` from the go (negative before it).

    The command is aborted when the label lies in the region and the commit's update is
    between its two steps in a wait cycle, from the hold's edge up to the switch cycle.
    Step one appears after the 6th edge from the commit. The labels appear in LABEL after
    the 14th, or later when a stage-m box has to switch in first, so `published` may
    narrow that edge (earliest, latest, from the go) to what the registers showed. Labels
    that appear on the hold's edge leave the order free and both outcomes are allowed. A
    step one on the switch edge meets the switch and aborts the command. Returns a list of
    (code, configuration after).
    """
    switched = partition_command_outcome(config, base, mask, new_masks)
    aborted = partition_command_outcome(config, base, mask, new_masks, aborted=True)
    step_one = edge + COMMIT_STEP_ONE_EDGE
    if not region_holds_label(config, label, base, mask) or step_one > SWITCH_EDGE_IDLE:
        return [switched]
    earliest, latest = published
    earliest = edge + COMMIT_LABEL_EDGE if earliest is None else max(earliest, edge + COMMIT_LABEL_EDGE)
    outcomes = []
    if latest is None or latest >= HOLD_EDGE:
        outcomes.append(aborted)
    if earliest <= HOLD_EDGE:
        outcomes.append(switched)
    return outcomes


def head_allowed(config, link, source, dest):
    """A head from source to dest may appear on link label `link` only inside source's partition.

    Link labels are port numbers at every level, and both paths of a pair keep the bits that
    its partition fixes, so a head on a link outside that partition has crossed a boundary.
    """
    return config.same_partition(source, dest) and config.same_partition(source, link)


def region_holds_label(config, label, base, mask):
    """A label aborts a waiting command when a link it covers is numbered inside the region."""
    region = region_members(base, mask, config.num_ports)
    return any(link in region for link in label.links(config.m))


def merged_masks(config, base, mask):
    """Shadow masks that make the region one partition."""
    masks = list(config.free_mask)
    for port in region_members(base, mask, config.num_ports):
        masks[port] = (mask | 1) & config.full
    return masks
