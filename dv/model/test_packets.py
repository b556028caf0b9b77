import random
import zlib

from uk_model import Config, Header, Label, Packet, Scoreboard, ack_crc6, expected_outcome
from uk_model import apply_partition_command, packet_crc, partition_command_error
from uk_model import zero_load_budget
from uk_model.registers import REGISTERS, part_command, register_by_name


def bitwise_crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0xEDB88320 if crc & 1 else crc >> 1
    return crc ^ 0xFFFFFFFF


def gf2_remainder(message, message_bits, poly, degree):
    value = message << degree
    for bit in range(message_bits + degree - 1, degree - 1, -1):
        if value >> bit & 1:
            value ^= poly << (bit - degree)
    return value


# CRC AND HEADER


def test_crc32_check_value():
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert bitwise_crc32(b"123456789") == 0xCBF43926


def test_packet_crc_word_order():
    generator = random.Random(7)
    for beats in (1, 5, 16):
        payload = [generator.getrandbits(32) for _ in range(beats)]
        header = Header(dest=3, source=60, seq=5).encode()
        data = b"".join(word.to_bytes(4, "little") for word in [header, *payload])
        assert packet_crc(header, payload) == bitwise_crc32(data)


def test_ack_crc6_against_division():
    generator = random.Random(11)
    for _ in range(200):
        word = generator.getrandbits(32)
        message = (word >> 18 & 0x3FFF) << 12 | (word & 0xFFF)
        assert ack_crc6(word) == gf2_remainder(message, 26, 0b1000011, 6)


def test_header_fields():
    header = Header(ack=True, dest=0x2A, source=0x15, bcast=0x3C, path=1, seq=0x55, gen=2)
    word = header.encode()
    assert word >> 31 == 1
    assert word >> 24 & 0x3F == 0x2A
    assert word >> 18 & 0x3F == 0x15
    assert word >> 12 & 0x3F == 0x3C
    assert word >> 11 & 1 == 1
    assert word >> 2 & 0x7F == 0x55
    assert word & 3 == 2
    assert Header.decode(word) == header


# OUTCOMES


def test_outcomes():
    masks = [0x1F] * 32 + [0x0F] * 16 + [0x07] * 16
    config = Config(free_mask=masks)
    assert expected_outcome(config, Packet(3, 30, [1])).delivery == {30}
    assert expected_outcome(config, Packet(3, 33, [1])).status == 1
    assert expected_outcome(config, Packet(40, 40, [1])).delivery == {40}
    assert expected_outcome(config, Packet(40, 47, [0] * 17)).status == 3
    multicast = expected_outcome(config, Packet(50, 48, [1], tuser=0x3F))
    assert multicast.multicast and multicast.delivery == set(range(48, 56))


def test_unreachable_outcome():
    config = Config(labels=[Label(stage=4, link=0b010100), Label(stage=2, link=0b010101)])
    refused = [
        (s, d) for s in range(64) for d in range(64) if expected_outcome(config, Packet(s, d, [0])).status
    ]
    assert refused
    assert all(expected_outcome(config, Packet(s, d, [0])).status == 2 for s, d in refused)


def test_scoreboard_order_and_duplicates():
    board = Scoreboard(Config())
    first = board.submit(Packet(1, 2, [10, 11], ident=1))
    second = board.submit(Packet(1, 2, [20], ident=2))
    board.egress(2, 1, [20], multicast=False, error=False)
    assert board.errors and "overtook" in board.errors[0]
    board.egress(2, 1, [10, 11], multicast=False, error=False)
    board.egress(2, 1, [10, 11], multicast=False, error=False)
    assert "duplicated" in board.errors[-1]
    assert board.drained() and first.delivered and second.delivered


def test_scoreboard_refusal_and_drain():
    board = Scoreboard(Config(free_mask=[0x1F] * 64))
    board.submit(Packet(1, 40, [1], ident=1))
    board.submit(Packet(1, 3, [2], ident=2))
    assert not board.drained()
    board.status(1, 1, 40)
    board.egress(3, 1, [2], multicast=False, error=False)
    assert board.drained() and not board.errors
    board.status(1, 1, 40)
    assert board.errors


# PARTITION COMMANDS


def test_partition_command_checks():
    config = Config()
    split = [0x1F] * 64
    assert partition_command_error(config, 0, 0x3F, split) == 0
    config = apply_partition_command(config, 0, 0x3F, split)
    assert config.partition(5) == set(range(32))
    # A region of 16 ports cuts the 32-port partition it lies in.
    assert partition_command_error(config, 32, 0x0F, [0x0F] * 64) == 1
    merged = apply_partition_command(config, 32, 0x1F, [0x1F] * 32 + [0x0F] * 16 + [0x07] * 16)
    assert merged.partition(50) == set(range(48, 56))
    assert merged.forced(5, 0) and merged.forced(3, 24) and not merged.forced(3, 0)


# BUDGET AND REGISTERS


def test_latency_budget():
    assert zero_load_budget(6, stagem_enabled=False) == 16
    assert zero_load_budget(6, stagem_enabled=True) == 18


def test_register_map():
    addresses = [register.address for register in REGISTERS]
    assert len(addresses) == len(set(addresses))
    assert all(address % 4 == 0 and address < 0x1000 for address in addresses)
    assert register_by_name("PARAM").reset == 0x6840
    assert part_command(32, 0x0F) == 0x80000F20


def test_scoreboard_reports_in_place_of_delivery():
    board = Scoreboard(Config())
    first = board.submit(Packet(0, 1, [1]))
    second = board.submit(Packet(0, 1, [2]))
    board.allow_status(first, 5)
    board.status(0, 5, 1)
    assert first.reported == 5 and not board.errors
    board.egress(1, 0, [2], False, False)
    assert board.drained() and not board.errors
    # A reported packet may still arrive once, and never twice
    board.egress(1, 0, [1], False, False)
    assert board.late_copies == 1 and not board.errors
    board.egress(1, 0, [1], False, False)
    assert len(board.errors) == 1
    assert second.delivered


def test_scoreboard_uncertain_pairs():
    board = Scoreboard(Config())
    board.uncertain = {(3, 4): (2, 5)}
    record = board.submit(Packet(3, 4, [7]))
    other = board.submit(Packet(3, 5, [8]))
    assert record.status_allowed == {2, 5} and not other.status_allowed
    board.status(3, 2, 4)
    assert not board.errors and record.reported == 2
    board.status(3, 5, 5)
    assert len(board.errors) == 1


def test_scoreboard_error_copies():
    board = Scoreboard(Config())
    board.submit(Packet(0, 1, [1]))
    board.egress(1, 0, [9], False, True)
    assert len(board.errors) == 1
    board.allow_error_copies = True
    board.egress(1, 0, [9], False, True)
    assert len(board.errors) == 1


def test_multicast_refused_whole_when_tdest_unreachable():
    config = Config(num_ports=8, labels=[Label(stage=3, link=3, box=True)])
    refused = expected_outcome(config, Packet(2, 0, [1], tuser=0b001))
    assert refused.status == 2 and not refused.delivery
    assert expected_outcome(config, Packet(3, 4, [1], tuser=0b001)).status == 2


def test_overlength_multicast_flagged_copies_at_members():
    outcome = expected_outcome(Config(num_ports=8), Packet(0, 4, [0] * 17, tuser=0b011))
    assert outcome.status == 3 and outcome.error_allowed == {4, 5, 6, 7}


def test_scoreboard_multicast_members_given_up_one_by_one():
    board = Scoreboard(Config(num_ports=8))
    record = board.submit(Packet(0, 4, [5], tuser=0b011))
    board.allow_status(record, 5)
    board.egress(4, 0, [5], multicast=True, error=False)
    board.status(0, 5, 5)
    board.status(0, 5, 6)
    assert not board.errors and record.given_up == {5, 6} and not record.reported
    board.status(0, 5, 6)
    assert len(board.errors) == 1
    board.egress(5, 0, [5], multicast=True, error=False)
    assert board.late_copies == 1 and len(board.errors) == 1
    board.egress(7, 0, [5], multicast=True, error=False)
    assert board.drained() and len(board.errors) == 1


def test_scoreboard_multicast_member_without_path():
    config = Config(num_ports=8, labels=[Label(stage=3, link=3, box=True)])
    board = Scoreboard(config)
    record = board.submit(Packet(0, 0, [4], tuser=0b010))
    assert record.outcome.delivery == {0} and record.outcome.given_up == {2}
    board.egress(0, 0, [4], multicast=True, error=False)
    assert not board.drained()
    board.status(0, 5, 2)
    assert board.drained() and not board.errors and record.given_up == {2}
    board.status(0, 5, 2)
    assert len(board.errors) == 1
    board.egress(2, 0, [4], multicast=True, error=False)
    assert board.late_copies == 1 and len(board.errors) == 1
