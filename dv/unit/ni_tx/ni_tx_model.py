import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from link_model import Header, ack_crc6, ack_crc_message, make_flit, packet_crc  # noqa: E402

LOG_PORTS = 6
UNI_SEQ_MODULUS = 16

CODE_OUTSIDE = 1
CODE_UNREACHABLE = 2
CODE_OVERLENGTH = 3


@dataclass(frozen=True)
class Label:
    valid: int = 0
    box: int = 0
    stage: int = 0
    link: int = 0

    def pack(self):
        return (self.valid << 10) | (self.box << 9) | (self.stage << 6) | self.link

    def covers(self, stage, link):
        if not self.valid or self.stage != stage:
            return False
        if self.box:
            # a box label frees the bit its box exchanges, bit 0 at stage m
            free = 0 if stage == LOG_PORTS else stage
            mask = ~(1 << free) & 0x3F
            return (link & mask) == (self.link & mask)
        return link == self.link


@dataclass
class Fabric:
    """Fault and partition view published to the port."""

    labels: list = field(default_factory=list)
    stagem_enable: int = 0
    stagem_active: int = 0
    stage0_bypass: int = 0
    free_mask: int = 0x3F
    gen: int = 0
    purged: set = field(default_factory=set)  # (stage, link) dead without a label

    def path_links(self, source, dest, secondary):
        start = source ^ 1 if secondary else source
        return {stage: ((dest >> stage) << stage) | (start & ((1 << stage) - 1))
                for stage in range(LOG_PORTS, 0, -1)}

    def path_ok(self, source, dest, secondary):
        links = self.path_links(source, dest, secondary)
        if (self.stage0_bypass >> (dest >> 1)) & 1 and links[1] != dest:
            return False
        if any((stage, link) in self.purged for stage, link in links.items()):
            return False
        return not any(label.covers(stage, link) for label in self.labels
                       for stage, link in links.items())

    def select(self, source, dest):
        """Path bit for the pair, or None when it is unavailable."""
        if self.path_ok(source, dest, False):
            return 0
        box = source >> 1
        exists = (self.stagem_enable >> box) & 1 and (self.stagem_active >> box) & 1
        if exists and self.path_ok(source, dest, True):
            return 1
        return None

    def inside(self, source, dest):
        fixed = ~self.free_mask & 0x3F
        return (dest & fixed) == (source & fixed)

    def classify(self, source, dest):
        """(status code or None, path bit) for a unicast packet."""
        if not self.inside(source, dest):
            return CODE_OUTSIDE, None
        path = self.select(source, dest)
        if path is None or self.select(dest, source) is None:
            return CODE_UNREACHABLE, None
        return None, path


def data_worm(header, payload, abort=False):
    """Expected link flits of a data packet. An abort entry is the aborted tail."""
    words = [header.pack()] + payload
    flits = [make_flit(0, int(i == 0), 0, 0, w) for i, w in enumerate(words)]
    if abort:
        flits.append("abort")
    else:
        flits.append(make_flit(0, 0, 1, 0, packet_crc(words)))
    return flits


def ack_flit(port, dest, space, nack, seq, gen, path):
    header = Header(pkt_type=1, space=space, dest=dest, source=port, bcast=0, path=path,
                    retransmit=nack, resync=0, seq=seq, gen=gen)
    word = header.pack()
    header = Header(**{**header.__dict__, "bcast": ack_crc6(ack_crc_message(word))})
    return make_flit(1, 1, 1, 0, header.pack())


class TxModel:
    """Sequence numbers and outstanding packets of one source."""

    def __init__(self, port, fabric):
        self.port = port
        self.fabric = fabric
        self.seq = [0] * 64
        self.outstanding = {}  # dest -> list of (seq, header, payload)
        self.resync = [0] * 64

    def packet(self, dest, payload_beats):
        """Expected (status code, flits) for an ingress unicast packet."""
        code, path = self.fabric.classify(self.port, dest)
        if code is not None:
            return code, []
        header = Header(pkt_type=0, space=0, dest=dest, source=self.port, bcast=0, path=path,
                        retransmit=0, resync=self.resync[dest], seq=self.seq[dest],
                        gen=self.fabric.gen)
        if len(payload_beats) > 16:
            return CODE_OVERLENGTH, data_worm(header, payload_beats[:16], abort=True)
        self.resync[dest] = 0
        self.outstanding.setdefault(dest, []).append((self.seq[dest], header, payload_beats))
        self.seq[dest] = (self.seq[dest] + 1) % UNI_SEQ_MODULUS
        return None, data_worm(header, payload_beats)

    def acknowledge(self, dest, seq):
        entries = self.outstanding.get(dest, [])
        for index, entry in enumerate(entries):
            if entry[0] == seq:
                del entries[: index + 1]
                return index + 1
        return 0

    def drop(self, dest):
        """Outstanding packets to dest are dropped. Returns how many."""
        count = len(self.outstanding.pop(dest, []))
        if count:
            self.resync[dest] = 1
        return count

    def count(self):
        return sum(len(entries) for entries in self.outstanding.values())

    def resend(self, dest, path=None, gen=None):
        """Expected resends of everything outstanding to dest, in order."""
        flits = []
        for seq, header, payload in self.outstanding.get(dest, []):
            fields = {**header.__dict__, "retransmit": 1}
            if path is not None:
                fields["path"] = path
            if gen is not None:
                fields["gen"] = gen
            flits.append(data_worm(Header(**fields), payload))
        return flits
