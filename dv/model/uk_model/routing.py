PRIMARY = "primary"
SECONDARY = "secondary"


def low_bits(value, count):
    return value & ((1 << count) - 1)


def stage_link(source, dest, stage, m, secondary=False):
    """Stage-i output link d[m-1..i] s[i-1..0], bit 0 inverted on the secondary path above stage 0.

    Primary and secondary paths as in "Interconnection Networks" (Siegel, Hsu and Jeng), 4.2.
    """
    if stage >= m:
        link = source
    else:
        link = (dest >> stage << stage) | low_bits(source, stage)
    return link ^ 1 if secondary and stage >= 1 else link


def path_links(source, dest, m, secondary=False):
    """Links of stages m down to 0, as {stage: link}."""
    return {stage: stage_link(source, dest, stage, m, secondary) for stage in range(m, -1, -1)}


def path_clean(source, dest, m, labels, secondary=False, purged=()):
    """No label covers a link of the path, and no link of it is purged (dead without a label)."""
    links = path_links(source, dest, m, secondary)
    if any((stage, link) in purged for stage, link in links.items() if stage >= 1):
        return False
    return not any(
        label.covers(stage, link, m)
        for label in labels
        for stage, link in links.items()
        if stage >= 1
    )


def path_usable(config, source, dest, secondary):
    if secondary and not config.stagem_enable(source >> 1):
        return False
    if config.stage0_bypass(dest >> 1):
        return stage_link(source, dest, 1, config.m, secondary) == dest
    return True


def select_path(config, source, dest):
    """Path taken from source to dest, or None when the pair has neither."""
    labels = config.valid_labels()
    for kind, secondary in ((PRIMARY, False), (SECONDARY, True)):
        if path_usable(config, source, dest, secondary) and path_clean(
            source, dest, config.m, labels, secondary, config.purged
        ):
            return kind
    return None


def pair_reachable(config, source, dest):
    """Both the data path and the acknowledgment path must be available."""
    return select_path(config, source, dest) is not None and (
        select_path(config, dest, source) is not None
    )


def unreachable_pairs(config):
    """Every (S, D) inside one partition that the current faults cut off."""
    result = set()
    for source in range(config.num_ports):
        for dest in config.partition(source):
            if not pair_reachable(config, source, dest):
                result.add((source, dest))
    return result


# CRITERION
def _bits_agree(a, b, positions, dont_care_a, dont_care_b):
    for bit in positions:
        if bit in (dont_care_a, dont_care_b):
            continue
        if (a >> bit & 1) != (b >> bit & 1):
            return False
    return True


def criterion_fails(first, second, m):
    """Fault-free interconnection capability criterion (section 4.3) for one pair of labels.

    With A at stage i and B at stage j, j <= i, the pair fails when
    a[m-1..i] equals b[m-1..i] and a[j-1..1] ~a0 equals b[j-1..1] b0, a box label's
    don't-care bit matching either value.
    """
    if first.stage < second.stage:
        first, second = second, first
    i, j = first.stage, second.stage
    care_a = first.dont_care_bit(m)
    care_b = second.dont_care_bit(m)
    high = range(i, m)
    low = range(1, j)
    if not _bits_agree(first.link, second.link, high, care_a, care_b):
        return False
    if not _bits_agree(first.link, second.link, low, care_a, care_b):
        return False
    if 0 in (care_a, care_b):
        return True
    return (first.link & 1) != (second.link & 1)


def criterion_index(a, b, num_labels=8):
    """Bit of CRITERION_FAIL for labels a < b."""
    assert a < b
    return a * (2 * num_labels - 1 - a) // 2 + b - a - 1


def criterion_fail_bits(labels, m):
    value = 0
    for a in range(len(labels)):
        for b in range(a + 1, len(labels)):
            if labels[a] is not None and labels[b] is not None:
                if criterion_fails(labels[a], labels[b], m):
                    value |= 1 << criterion_index(a, b, len(labels))
    return value


def criterion_affected_pairs(first, second, m):
    """Pairs whose primary path meets one label and secondary path the other (every stage enabled)."""
    num_ports = 1 << m
    result = set()
    for source in range(num_ports):
        for dest in range(num_ports):
            primary = path_links(source, dest, m)
            secondary = path_links(source, dest, m, secondary=True)
            for on_primary, on_secondary in ((first, second), (second, first)):
                if on_primary.covers(on_primary.stage, primary[on_primary.stage], m) and (
                    on_secondary.covers(on_secondary.stage, secondary[on_secondary.stage], m)
                ):
                    result.add((source, dest))
    return result


# MULTICAST
def multicast_members(config, source, dest, tuser):
    mask = tuser & config.free_mask[source]
    fixed = ~mask & config.full
    return frozenset(q for q in range(config.num_ports) if (q & fixed) == (dest & fixed))


def tree_launched(config, source, dest, tuser, members):
    """The primary tree is not launched when it would leak through a bypassed stage-0 box."""
    mask = tuser & config.free_mask[source]
    if mask & 1 or (dest & 1) == (source & 1):
        return True
    return not any(config.stage0_bypass(member >> 1) for member in members)


def unicast_copy_members(config, source, dest, tuser):
    """Members that get a unicast copy instead of the primary tree."""
    members = multicast_members(config, source, dest, tuser)
    if not tree_launched(config, source, dest, tuser, members):
        return members
    return frozenset(q for q in members if select_path(config, source, q) != PRIMARY)
