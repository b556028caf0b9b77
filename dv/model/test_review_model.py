from uk_model import (
    PRIMARY,
    SECONDARY,
    Config,
    Label,
    Packet,
    abort_edge_outcome,
    criterion_fails,
    expected_outcome,
    pair_reachable,
    partition_command_outcome,
    path_links,
    purged_links,
    select_path,
    unreachable_pairs,
)
from uk_model.config import PART_ERROR_ABORTED, PART_ERROR_NONE, PART_ERROR_REGION, PART_ERROR_TIMEOUT
from uk_model.config import label_commit_outcomes
from uk_model.registers import (
    ABORT_RESULT_EDGE,
    PART_CMD_ABORT,
    access_refused,
    part_abort,
    part_command,
    part_command_action,
    register_by_name,
)

# PURGED LINKS


def test_purged_link_moves_pair_to_secondary():
    # Stage-1 link 2 at N = 8, the reference case, purged instead of labelled. A label
    # elsewhere keeps the stage-m boxes enabled.
    config = Config(num_ports=8, labels=[Label(stage=3, link=0)], purged=frozenset({(1, 2)}))
    assert select_path(config, 6, 3) == SECONDARY
    assert select_path(config, 7, 3) == PRIMARY


def test_purged_link_routes_like_a_label():
    stage, link = 3, 0b101101
    other = Label(stage=5, link=0b010010)
    labelled = Config(labels=[other, Label(stage=stage, link=link)])
    purged = Config(labels=[other], purged=frozenset({(stage, link)}))
    for source in range(64):
        for dest in range(64):
            assert select_path(labelled, source, dest) == select_path(purged, source, dest)
    assert unreachable_pairs(labelled) == unreachable_pairs(purged)


def test_purged_link_and_label_fail_the_criterion():
    # The pair fails the criterion as two labels, so with one of them purged the same pairs
    # are cut and refused with code 2.
    first, second = Label(stage=4, link=0b010100), Label(stage=2, link=0b010101)
    assert criterion_fails(first, second, 6)
    both = Config(labels=[first, second])
    purged = Config(labels=[first], purged=frozenset({(second.stage, second.link)}))
    cut = unreachable_pairs(both)
    assert cut and unreachable_pairs(purged) == cut
    source, dest = sorted(cut)[0]
    assert expected_outcome(purged, Packet(source, dest, [1])).status == 2
    # Without the purge the model would route across the dead link.
    assert pair_reachable(Config(labels=[first]), source, dest)


def test_purged_links_from_published_labels():
    faulted = {(1, 5), (2, 40), (3, 3), (4, 17), (5, 60), (2, 9), (3, 50), (4, 33), (5, 6)}
    labels = [Label(stage=stage, link=link) for stage, link in sorted(faulted)[:8]]
    assert purged_links(faulted, labels, 6) == {sorted(faulted)[8]}
    # A box label covers both outputs of its box, so neither is purged.
    box = Label(stage=3, link=0b000011, box=True)
    assert purged_links({(3, 3), (3, 11)}, [box], 6) == frozenset()
    # Level 0 is never labelled or purged: it is a stage-0 box fault.
    assert purged_links({(0, 4)}, [], 6) == frozenset()


def test_purge_is_copied_with_the_configuration():
    config = Config(purged=frozenset({(2, 7)}))
    assert config.copy().purged == {(2, 7)}
    assert config.link_purged(2, 7) and not config.link_purged(2, 6)


def across(config, stage, link):
    return [(s, d) for s in range(config.num_ports) for d in config.partition(s)
            if path_links(s, d, config.m)[stage] == link]


def test_purged_link_enables_stage_m_like_a_label():
    # A purge alone enables every stage-m box of its partition (fault configuration), so the
    # pairs across the purged link detour instead of being refused.
    config = Config(purged=frozenset({(3, 0)}))
    assert config.stagem_enable_mask() == 0xFFFFFFFF
    assert config.stagem_enable_mask() == Config(labels=[Label(stage=3, link=0)]).stagem_enable_mask()
    pairs = across(config, 3, 0)
    assert pairs and all(select_path(config, s, d) == SECONDARY for s, d in pairs)
    assert not unreachable_pairs(config)
    # A purge routes exactly like a label on the same link, with no other label present.
    labelled = Config(labels=[Label(stage=3, link=0)])
    for source in range(64):
        for dest in range(64):
            assert select_path(config, source, dest) == select_path(labelled, source, dest)
    # A faulty stage-m box stays off whatever its partition holds.
    cut = Config(purged=frozenset({(3, 0)}), stagem_box_fault=1 << 0)
    assert cut.stagem_enable_mask() == 0xFFFFFFFE
    assert cut.copy().stagem_enable_mask() == 0xFFFFFFFE


def test_purged_link_enables_only_its_partition():
    # Halves: a purged link belongs to the partition of the port with its number.
    halves = [0x1F] * 64
    upper = Config(free_mask=halves, purged=frozenset({(2, 40)}))
    assert upper.stagem_enable_mask() == 0xFFFF0000
    pairs = across(upper, 2, 40)
    assert pairs and all(select_path(upper, s, d) == SECONDARY for s, d in pairs)
    assert not unreachable_pairs(upper)
    lower = Config(free_mask=halves, purged=frozenset({(5, 7)}))
    assert lower.stagem_enable_mask() == 0x0000FFFF
    # A purge outside a partition leaves that partition's boxes bypassed.
    quarters = [0x0F] * 64
    quarter = Config(free_mask=quarters, purged=frozenset({(4, 17)}))
    assert quarter.stagem_enable_mask() == 0x0000FF00
    # Purges in both halves enable both.
    both = Config(free_mask=halves, purged=frozenset({(2, 40), (5, 7)}))
    assert both.stagem_enable_mask() == 0xFFFFFFFF


# RETRY LIMIT AND PARTITION ABORT


def test_retry_limit_resets_to_four():
    assert register_by_name("RETRY_LIMIT").reset == 4
    assert register_by_name("RETRY_LIMIT_ACTIVE").reset == 4
    # Four expiries at the reset timeout outlast the recovery bound of 1,500 cycles.
    assert 4 * register_by_name("RETRANS_TIMEOUT").reset > 1500 + 100


def test_abort_bit_never_refused():
    address = register_by_name("PART_CMD").address
    assert part_abort() == PART_CMD_ABORT == 1 << 30
    assert register_by_name("PART_CMD").mask >> 30 & 1
    assert access_refused(address, True, busy=True, data=part_command(0, 0x1F))
    assert not access_refused(address, True, busy=True, data=part_abort())
    assert not access_refused(address, True, busy=False, data=part_abort())
    assert access_refused(address, True, privileged=False, busy=True, data=part_abort())


def test_abort_keeps_old_masks():
    config = Config(free_mask=[0x1F] * 64)
    halves = [0x1F] * 32 + [0x0F] * 32
    code, after = partition_command_outcome(config, 32, 0x1F, halves, aborted=True)
    assert code == PART_ERROR_ABORTED and after.free_mask == config.free_mask
    code, after = partition_command_outcome(config, 32, 0x1F, halves)
    assert code == PART_ERROR_NONE and after.partition(40) == set(range(32, 48))
    # A rejected region reports code 1 whatever comes later.
    code, after = partition_command_outcome(config, 32, 0x0F, [0x0F] * 64, aborted=True)
    assert code == PART_ERROR_REGION and after.free_mask == config.free_mask
    # An abort in the cycle of the switch wins: code 3 and the old masks.
    code, after = partition_command_outcome(config, 32, 0x1F, halves, abort_meets_switch=True)
    assert code == PART_ERROR_ABORTED and after.free_mask == config.free_mask


def test_abort_edge_against_the_switch():
    # Edges from the one that completes the go on an idle region. The masks change on the
    # 7th, and an abort completing on the 6th reaches the controller in the switch cycle.
    config = Config(free_mask=[0x1F] * 64)
    halves = [0x1F] * 32 + [0x0F] * 32
    for edge in range(1, 7):
        code, after = abort_edge_outcome(config, 32, 0x1F, halves, edge)
        assert code == PART_ERROR_ABORTED and after.free_mask == config.free_mask, edge
    for edge in (7, 8, 40):
        code, after = abort_edge_outcome(config, 32, 0x1F, halves, edge)
        assert code == PART_ERROR_NONE and after.partition(40) == set(range(32, 48)), edge
    assert ABORT_RESULT_EDGE == 2



def test_label_commit_against_the_switch():
    # Edges from the go on an idle region: hold from the 2nd, switch on the 7th. A commit's
    # step one comes after its 6th edge and its labels after the 14th or later.
    config = Config(free_mask=[0x1F] * 64)
    halves = [0x1F] * 32 + [0x0F] * 32
    label = Label(stage=2, link=40)

    def codes(edge, published=(None, None)):
        return sorted(code for code, _ in label_commit_outcomes(config, 32, 0x1F, halves, label, edge, published))

    for edge in range(-11, 2):
        assert codes(edge) == [PART_ERROR_ABORTED], edge
    assert codes(-12) == [PART_ERROR_NONE, PART_ERROR_ABORTED]
    assert codes(-12, (3, 5)) == [PART_ERROR_ABORTED]
    assert codes(-80, (-67, -64)) == [PART_ERROR_NONE]
    assert codes(-80) == [PART_ERROR_NONE, PART_ERROR_ABORTED]
    for edge in range(2, 12):
        assert codes(edge) == [PART_ERROR_NONE], edge
    # Outside the region never aborts.
    outside = label_commit_outcomes(config, 32, 0x1F, halves, Label(stage=2, link=8), -6)
    assert [code for code, _ in outside] == [PART_ERROR_NONE]
    code, after = label_commit_outcomes(config, 32, 0x1F, halves, label, 5)[0]
    assert after.partition(40) == set(range(32, 48))

def test_same_cycle_partition_events():
    config = Config(free_mask=[0x1F] * 64)
    halves = [0x1F] * 32 + [0x0F] * 32
    cases = (
        (dict(aborted=True, timed_out=True), PART_ERROR_ABORTED),  # software or label abort and expiry
        (dict(aborted=True, abort_meets_switch=True), PART_ERROR_ABORTED),  # software and label abort
        (dict(timed_out=True), PART_ERROR_TIMEOUT),  # expiry alone, or expiry and switch
        (dict(abort_meets_switch=True, timed_out=True), PART_ERROR_ABORTED),
    )
    for events, expected in cases:
        code, after = partition_command_outcome(config, 32, 0x1F, halves, **events)
        assert code == expected and after.free_mask == config.free_mask, events
    # A rejected region reports code 1 whatever meets it.
    code, _ = partition_command_outcome(config, 32, 0x0F, [0x0F] * 64, abort_meets_switch=True, timed_out=True)
    assert code == PART_ERROR_REGION


def test_busy_access_rules():
    command = register_by_name("PART_CMD").address
    timeout = register_by_name("PART_TIMEOUT").address
    mask = register_by_name("PART_MASK5").address
    for address in (timeout, mask):
        assert access_refused(address, True, busy=True, data=0x10)
        assert not access_refused(address, True, busy=False, data=0x10)
    assert not access_refused(timeout, False, busy=True)
    # Strobe 3 low sets no abort bit, so the write is refused like any other while busy.
    assert access_refused(command, True, busy=True, data=part_abort(), strobe=0x7)
    assert not access_refused(command, True, busy=True, data=part_abort(), strobe=0x8)
    assert not access_refused(command, True, busy=False, data=part_abort(), strobe=0x7)
    # Commits are taken while busy.
    for name in ("CFG_COMMIT", "FAULT_COMMIT"):
        assert not access_refused(register_by_name(name).address, True, busy=True, data=1)
    # While busy only the abort acts; while idle bit 30 does nothing and bit 31 starts.
    both = part_command(32, 0x1F) | PART_CMD_ABORT
    assert part_command_action(both, busy=True) == "abort"
    assert part_command_action(both, busy=False) == "go"
    assert part_command_action(part_abort(), busy=False) is None
    assert part_command_action(part_command(32, 0x1F), busy=True) is None
    assert part_command_action(both, busy=False, strobe=0x7) is None
