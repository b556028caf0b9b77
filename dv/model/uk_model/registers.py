from dataclasses import dataclass

NUM_PORTS = 64
NUM_LABELS = 8
VERSION_MAJOR = 1
VERSION_MINOR = 0

# Four expiries of a packet's own timer at the reset timeout of 1,024 cycles take 4,096
# cycles, more than the 1,500-cycle recovery bound and a resend round trip.
RETRY_LIMIT_RESET = 4
PART_CMD_GO = 1 << 31
PART_CMD_ABORT = 1 << 30
# Wait states of every APB access once the ports are open. A read returns the state of
# its wait-state cycle and clears on the edge that ends it, and a write acts on the edge
# that completes it.
APB_WAIT_STATES = 1


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: str  # RO, RW, WO, RW1C, RC (read clears)
    mask: int = 0xFFFFFFFF  # implemented bits
    reset: int = None  # None where the map gives no reset value

    def readable(self):
        return self.access != "WO"

    def reads_as(self, value):
        """Value a read returns for register contents `value`. Write-only registers read as 0."""
        return 0 if self.access == "WO" else value & self.mask

    def writable(self):
        return self.access in ("RW", "WO", "RW1C")


def build_register_map(num_ports=NUM_PORTS):
    """Registers in address order for a build of num_ports ports."""
    param = num_ports | NUM_LABELS << 8 | (num_ports.bit_length() - 1) << 12
    boxes = (1 << (num_ports // 2)) - 1
    table = [
        Register("ID", 0x000, "RO", reset=0x554B4D31),
        Register("PARAM", 0x004, "RO", 0xFFFF, param),
        Register("VERSION", 0x008, "RO", 0xFFFF, VERSION_MAJOR << 8 | VERSION_MINOR),
        Register("WATCHDOG_LIMIT", 0x010, "RW", 0xFFFF, 512),
        Register("RETRANS_TIMEOUT", 0x014, "RW", 0xFFFF, 1024),
        Register("RETRY_LIMIT", 0x018, "RW", 0xF, RETRY_LIMIT_RESET),
        Register("FAULT_THRESHOLD", 0x01C, "RW", 0xFF, 4),
        Register("LEAK_PERIOD", 0x020, "RW", 0xFFFF, 4096),
        Register("CFG_COMMIT", 0x024, "WO", 0x1, 0),
        Register("PART_CMD", 0x030, "WO", 0xC0003F3F, 0),
        Register("PART_STATUS", 0x034, "RO", 0x307, 0),
        Register("PART_TIMEOUT", 0x038, "RW", 0xFFFF, 0),
        Register("FAULT_COMMIT", 0x040, "WO", 0x1, 0),
        Register("STAGEM_FORCE", 0x044, "RW", 0x1, 0),
        Register("STAGEM_BOX_FAULT", 0x048, "RW", boxes, 0),
        Register("STAGE0_BOX_FAULT", 0x04C, "RW", boxes, 0),
        Register("STAGEM_ENABLE", 0x050, "RO", boxes, 0),
        Register("STAGE0_BYPASS", 0x054, "RO", boxes, 0),
        Register("STAGEM_ACTIVE", 0x058, "RO", boxes, 0),
        Register("STAGE0_ACTIVE", 0x05C, "RO", boxes, boxes),
        Register("CRITERION_FAIL", 0x060, "RO", (1 << 28) - 1, 0),
        Register("FAULT_STATUS", 0x064, "RO", 0x3, 0),
        Register("OVERFLOW_EVENT", 0x06C, "RC", 0x8007_1F1F, 0),
        Register("IRQ_STATUS", 0x070, "RW1C", 0x1FF, 0),
        Register("IRQ_ENABLE", 0x074, "RW", 0x1FF, 0),
        Register("FIREWALL_EVENT", 0x078, "RC", 0x8007_1F1F, 0),
    ]
    for index in range(NUM_LABELS):
        table.append(Register(f"SW_LABEL{index}", 0x080 + 4 * index, "RW", 0xC000_073F, 0))
        table.append(Register(f"LABEL{index}", 0x0A0 + 4 * index, "RO", 0xC000_073F, 0))
    low_ports = (1 << min(num_ports, 32)) - 1
    high_ports = (1 << max(num_ports - 32, 0)) - 1
    table += [
        Register("LINK_EVENT_PORTS_LO", 0x0D0, "RO", low_ports, 0),
        Register("LINK_EVENT_PORTS_HI", 0x0D4, "RO", high_ports, 0),
        Register("PORT_FAULT_LO", 0x0D8, "RO", low_ports, 0),
        Register("PORT_FAULT_HI", 0x0DC, "RO", high_ports, 0),
        Register("WATCHDOG_LIMIT_ACTIVE", 0x0E0, "RO", 0xFFFF, 512),
        Register("RETRANS_TIMEOUT_ACTIVE", 0x0E4, "RO", 0xFFFF, 1024),
        Register("RETRY_LIMIT_ACTIVE", 0x0E8, "RO", 0xF, RETRY_LIMIT_RESET),
        Register("FAULT_THRESHOLD_ACTIVE", 0x0EC, "RO", 0xFF, 4),
        Register("LEAK_PERIOD_ACTIVE", 0x0F0, "RO", 0xFFFF, 4096),
    ]
    for port in range(num_ports):
        table.append(Register(f"PART_MASK{port}", 0x100 + 4 * port, "RW", 0x3F, 0x3F))
        table.append(Register(f"PART_MASK_ACTIVE{port}", 0x200 + 4 * port, "RO", 0x3F, 0x3F))
        table.append(Register(f"STATUS_COUNT{port}", 0x300 + 4 * port, "RC", 0xFFFF_FFFF, 0))
    for port in range(num_ports):
        table.append(Register(f"LINK_EVENT{port}", 0x500 + 4 * port, "RW1C", 0x0F0F, 0))
    return table


def register_groups(num_ports=NUM_PORTS):
    """Registers grouped as the register note lists them: base name to its registers in index order."""
    groups = {}
    for register in build_register_map(num_ports):
        base = register.name.rstrip("0123456789") if register.name[-1].isdigit() else register.name
        groups.setdefault(base, []).append(register)
    return groups


REGISTERS = build_register_map()
_BY_NAME = {register.name: register for register in REGISTERS}
_BY_ADDRESS = {register.address: register for register in REGISTERS}


def register_by_name(name):
    return _BY_NAME[name]


def register_at(address):
    return _BY_ADDRESS.get(address)


def firewall_event(stage, box, port_input, count):
    return 1 << 31 | (stage & 0x7) << 16 | (box & 0x1F) << 8 | (port_input & 1) << 4 | min(count - 1, 15)


def part_command(base, mask):
    return PART_CMD_GO | (mask & 0x3F) << 8 | (base & 0x3F)


def part_abort():
    """PART_CMD value that aborts a busy command; while idle it does nothing."""
    return PART_CMD_ABORT


# ACCESS RULES
IRQ_FIREWALL = 1 << 0
IRQ_LABEL = 1 << 1
IRQ_OVERFLOW = 1 << 2
IRQ_PART_DONE = 1 << 3
IRQ_PART_ERROR = 1 << 4
IRQ_STATUS_EVENT = 1 << 5
IRQ_LINK_EVENT = 1 << 6
IRQ_FIFO_OVERFLOW = 1 << 7
IRQ_PORT_FAULT = 1 << 8

BUSY_REFUSED = ("PART_CMD", "PART_TIMEOUT")

# PART_STATUS shows an abort's error from this rising edge after the abort write completes.
ABORT_RESULT_EDGE = 2


def access_refused(address, write, privileged=True, busy=False, num_ports=NUM_PORTS, data=0, strobe=0xF):
    """True when the slave must answer PSLVERR and change nothing.

    A PART_CMD write with the abort bit is never refused for being busy. A write whose byte
    strobe 3 is low sets no abort bit, so while busy it is refused like any PART_CMD write.
    """
    register = {r.address: r for r in build_register_map(num_ports)}.get(address)
    if register is None:
        return True
    if not write:
        return False
    if not register.writable() or not privileged:
        return True
    if register.name == "PART_CMD" and data & strobe_bits(strobe) & PART_CMD_ABORT:
        return False
    return busy and (register.name in BUSY_REFUSED or register.name.startswith("PART_MASK") and
                     not register.name.startswith("PART_MASK_ACTIVE"))


def part_command_action(data, busy, strobe=0xF):
    """What a taken PART_CMD write does: "abort", "go" or None.

    While busy only the abort bit acts and bit 31 starts nothing. While idle bit 30 does
    nothing, and a write with bits 30 and 31 starts a command.
    """
    value = data & strobe_bits(strobe)
    if busy:
        return "abort" if value & PART_CMD_ABORT else None
    return "go" if value & PART_CMD_GO else None


def strobe_bits(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


def written_value(register, old, data, strobe=0xF):
    """Contents of a read-write register after a write with byte strobes."""
    lanes = strobe_bits(strobe)
    value = (old & ~lanes | data & lanes) & register.mask
    if register.name.startswith("PART_MASK"):
        value |= 1
    return value


def part_mask_value(data):
    """PART_MASK bit 0 always reads 1."""
    return (data | 1) & 0x3F
