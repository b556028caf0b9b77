from .config import Config, Label, NUM_LABELS, insert_bit, region_members
from .config import abort_edge_outcome, apply_partition_command, partition_command_error, partition_command_outcome, purged_links
from .delivery import Outcome, Packet, Scoreboard, expected_outcome
from .header import Header, ack_crc6, packet_crc
from .latency import latency_target, packet_flits, zero_load_budget
from .routing import (
    PRIMARY,
    SECONDARY,
    criterion_affected_pairs,
    criterion_fail_bits,
    criterion_fails,
    criterion_index,
    multicast_members,
    pair_reachable,
    path_links,
    select_path,
    tree_launched,
    unicast_copy_members,
    unreachable_pairs,
)
from .registers import REGISTERS, Register, register_by_name
