import pathlib
import re

from uk_model.c_header import parse_header
from uk_model.registers import NUM_LABELS, register_groups
from uk_model.routing import criterion_index

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "uk_min_regs.h"
REGISTER_NOTE = ROOT / "doc" / "registers.rst"

# Defines that belong to a register without carrying its name
FOREIGN_PREFIXES = {"UK_IRQ_": "IRQ_STATUS", "UK_PART_ERROR_": "PART_STATUS", "UK_NUM_LABELS": "PARAM"}


# PARSERS
def parse_register_note(text):
    """Rows of the register map table: address, base name, count, access, reset or None, field bits."""
    section = text.split("\nRegister map\n", 1)[1]
    table = section.split(".. list-table::", 1)[1]
    body = re.split(r"\n(?=\S)", table, maxsplit=1)[0]
    rows = []
    for row in re.split(r"\n   \* - ", body)[2:]:
        cells = [re.sub(r"\s+", " ", cell).strip() for cell in re.split(r"\n     - ", row)]
        address_cell, name_cell, access_cell, fields = cells[:4]
        address = int(address_cell.split()[0], 16)
        name = re.search(r"``(\w+)", name_cell).group(1)
        count = 1
        if "+ 4" in address_cell:
            letter = address_cell.split("+ 4")[1].strip()
            count = 64 if letter == "p" else NUM_LABELS
        access = access_cell.split(",")[0].strip()
        reset = None
        match = re.search(r"Reset (all ones|0x[0-9A-Fa-f_]+|[\d,]+)", fields)
        if match:
            token = match.group(1)
            reset = "all ones" if token == "all ones" else int(token.replace("_", "").replace(",", ""), 0)
        else:
            constant = re.findall(r"0x[0-9A-Fa-f]{4}_[0-9A-Fa-f]{4}", fields)
            if constant:
                reset = int(constant[-1].replace("_", ""), 16)
        bits = 0
        for high, low in re.findall(r"\[(\d+):(\d+)\]", fields):
            bits |= (1 << int(high) + 1) - (1 << int(low))
        for bit in re.findall(r"\b[Bb]it (\d+)\b", fields):
            bits |= 1 << int(bit)
        rows.append((address, name, count, access, reset, bits))
    return rows


# COMPARISONS
def header_mismatches(header_text, num_ports=64):
    constants, macros = parse_header(header_text)
    groups = register_groups(num_ports)
    found = []

    # Offsets
    for base, registers in groups.items():
        name = f"UK_{base}"
        if registers[0].name == base:
            if constants.get(name) != registers[0].address:
                found.append(f"{name} is {constants.get(name)!r}, map has {registers[0].address:#05x}")
        elif name not in macros:
            found.append(f"{name}(index) missing")
        else:
            for index, register in enumerate(registers):
                if macros[name](index) != register.address:
                    found.append(f"{name}({index}) is {macros[name](index):#05x}, map has {register.address:#05x}")

    # Every other define belongs to one register, by the longest register name it starts with
    owned = {}
    for name, value in constants.items():
        if name[3:] in groups:
            continue
        owner = max((base for base in groups if name.startswith(f"UK_{base}_")), key=len, default=None)
        if owner is None:
            owner = next((reg for prefix, reg in FOREIGN_PREFIXES.items() if name.startswith(prefix)), None)
        if owner is None:
            found.append(f"{name} belongs to no register of the map")
            continue
        owned.setdefault(owner, {})[name] = value
    for name in macros:
        if name[3:] not in groups and name != "UK_CRITERION_BIT":
            found.append(f"macro {name} belongs to no register of the map")

    # Field masks and bits against the implemented bits, reset values and constants
    for owner, defines in owned.items():
        register = groups[owner][0]
        prefix = f"UK_{owner}_"
        field_bits = 0
        for name, value in defines.items():
            if name.endswith(("_RESET", "_VALUE")):
                if value != register.reset:
                    found.append(f"{name} is {value:#x}, map reset {register.reset:#x}")
            elif name.endswith("_MASK"):
                shift = defines.get(name[:-5] + "_SHIFT", 0)
                width = (value >> shift).bit_length()
                if value != ((1 << width) - 1) << shift:
                    found.append(f"{name} {value:#x} is not a field at bit {shift}")
                field_bits |= value
            elif name.endswith("_SHIFT") or not name.startswith(prefix) or owner in ("LINK_EVENT", "IRQ_STATUS"):
                continue
            elif name.endswith("_ALL"):
                if value != register.mask:
                    found.append(f"{name} is {value:#x}, map bits {register.mask:#x}")
            elif value & (value - 1) == 0:
                field_bits |= value
        if field_bits and field_bits != register.mask and owner != "IRQ_STATUS":
            found.append(f"fields of {owner} cover {field_bits:#x}, map bits {register.mask:#x}")

    # Interrupt bits and link event bits, which carry no register name
    irq = groups["IRQ_STATUS"][0].mask
    irq_bits = sum(value for name, value in owned.get("IRQ_STATUS", {}).items() if name != "UK_IRQ_ALL")
    if irq_bits != irq or constants.get("UK_IRQ_ALL") != irq or groups["IRQ_ENABLE"][0].mask != irq:
        found.append(f"interrupt bits {irq_bits:#x}, UK_IRQ_ALL {constants.get('UK_IRQ_ALL')!r}, map bits {irq:#x}")
    link = owned.get("LINK_EVENT", {})
    kinds = sum(link.get(f"UK_LINK_EVENT_{kind}", 0) for kind in ("PARITY", "MISROUTE", "WATCHDOG", "OVERFLOW"))
    layout = kinds << link.get("UK_LINK_EVENT_INJECTION_SHIFT", 99) | kinds << link.get("UK_LINK_EVENT_EJECTION_SHIFT", 99)
    if layout != groups["LINK_EVENT"][0].mask or link.get("UK_LINK_EVENT_ALL") != layout:
        found.append(f"link event layout {layout:#x}, map bits {groups['LINK_EVENT'][0].mask:#x}")

    # The overflow record shares the firewall record's layout
    if groups["OVERFLOW_EVENT"][0].mask != groups["FIREWALL_EVENT"][0].mask:
        found.append("OVERFLOW_EVENT and FIREWALL_EVENT differ in the map")

    # Labels and the criterion bits
    if constants.get("UK_NUM_LABELS") != NUM_LABELS or groups["PARAM"][0].reset >> 8 & 0xF != NUM_LABELS:
        found.append(f"UK_NUM_LABELS {constants.get('UK_NUM_LABELS')!r}, map {NUM_LABELS}")
    if groups["SW_LABEL"][0].mask != groups["LABEL"][0].mask:
        found.append("SW_LABEL and LABEL differ in the map")
    for a in range(NUM_LABELS):
        for b in range(a + 1, NUM_LABELS):
            if macros["UK_CRITERION_BIT"](a, b) != criterion_index(a, b):
                found.append(f"UK_CRITERION_BIT({a}, {b}) is {macros['UK_CRITERION_BIT'](a, b)}")
    return found


def note_mismatches(note_text, num_ports=64):
    groups = register_groups(num_ports)
    found = []
    rows = parse_register_note(note_text)
    listed = set()
    for address, name, count, access, reset, bits in rows:
        listed.add(name)
        registers = groups.get(name)
        if registers is None:
            found.append(f"{name} of the register note is not in the model map")
            continue
        if registers[0].address != address or len(registers) != count:
            found.append(f"{name}: note has {address:#05x} x{count}, model {registers[0].address:#05x} x{len(registers)}")
        if any(register.access != access for register in registers):
            found.append(f"{name}: note access {access}, model {registers[0].access}")
        if bits and any(register.mask != bits for register in registers):
            found.append(f"{name}: note fields cover {bits:#x}, model bits {registers[0].mask:#x}")
        expected = registers[0].mask if reset == "all ones" else reset
        if reset is not None and any(register.reset != expected for register in registers):
            found.append(f"{name}: note reset {expected:#x}, model {registers[0].reset:#x}")
        if reset is None and access not in ("WO",) and name != "PARAM":
            found.append(f"{name}: the note gives no reset value")
    for name in groups:
        if name not in listed:
            found.append(f"{name} of the model map is not in the register note")
    return found


# TESTS
def test_header_matches_register_map():
    assert header_mismatches(HEADER.read_text()) == []


def test_register_note_matches_register_map():
    assert note_mismatches(REGISTER_NOTE.read_text()) == []


def test_comparisons_find_a_changed_entry():
    header = HEADER.read_text()
    assert header_mismatches(header.replace("0x0E4u", "0x0E8u", 1))
    assert header_mismatches(header.replace("UK_RETRY_LIMIT_RESET         4u", "UK_RETRY_LIMIT_RESET         5u"))
    assert header_mismatches(header.replace("0x00000F00u", "0x00000700u", 1))
    assert header_mismatches(header.replace("#define UK_VERSION                   0x008u\n", ""))
    note = REGISTER_NOTE.read_text()
    assert note_mismatches(note.replace("Reset 1024.", "Reset 2048.", 1))
    assert note_mismatches(note.replace("   * - 0x0E8\n", "   * - 0x0F8\n", 1))
    assert note_mismatches(note.replace("[7:0] events that make a label", "[6:0] events that make a label", 1))


def test_version_register():
    version = register_groups()["VERSION"][0]
    assert (version.address, version.access, version.reset) == (0x008, "RO", 0x0000_0100)
    constants, _ = parse_header(HEADER.read_text())
    major = (constants["UK_VERSION_VALUE"] & constants["UK_VERSION_MAJOR_MASK"]) >> constants["UK_VERSION_MAJOR_SHIFT"]
    minor = (constants["UK_VERSION_VALUE"] & constants["UK_VERSION_MINOR_MASK"]) >> constants["UK_VERSION_MINOR_SHIFT"]
    assert (major, minor) == (1, 0)
