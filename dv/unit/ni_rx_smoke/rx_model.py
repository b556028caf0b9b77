"""Receiver rules of the ejection link, written from the interface specification."""

import sys
from dataclasses import dataclass, field
from pathlib import Path

# Header layout and both CRCs come from the project's reference model.
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from uk_model.header import Header, ack_crc6, with_ack_crc  # noqa: E402
from uk_model.header import packet_crc as reference_packet_crc  # noqa: E402

DATA_VC = 0
ACK_VC = 1
UNI_SEQ_MASK = 0xF
MCAST_COPY_MARK = 0x40  # top sequence bit of a multicast copy sent in the unicast space
DUPLICATE_WINDOW = 4
MAX_PAYLOAD_BEATS = 16
ADDR_MASK = 0x3F


@dataclass
class Flit:
    vc: int
    head: int
    tail: int
    poison: int
    data: int
    frame_parity: int = -1
    data_parity: int = -1

    def __post_init__(self):
        if self.frame_parity < 0:
            self.frame_parity = frame_parity(self.vc, self.head, self.tail, self.poison)
        if self.data_parity < 0:
            self.data_parity = odd_parity(self.data)

    def pack(self):
        return (
            (1 << 38)
            | (self.vc << 37)
            | (self.head << 36)
            | (self.tail << 35)
            | (self.poison << 34)
            | (self.frame_parity << 33)
            | (self.data << 1)
            | self.data_parity
        )

    @property
    def frame_ok(self):
        return self.frame_parity == frame_parity(self.vc, self.head, self.tail, self.poison)

    @property
    def data_ok(self):
        return self.data_parity == odd_parity(self.data)


def odd_parity(word):
    return (bin(word).count("1") + 1) & 1


def frame_parity(vc, head, tail, poison):
    return (vc ^ head ^ tail ^ poison ^ 1) & 1


def header(pkt_type, space, dest, source, bcast, seq, gen, path=0, retransmit=0, resync=0):
    return Header(ack=bool(pkt_type), multicast_space=bool(space), dest=dest, source=source,
                  bcast=bcast, path=path, retransmit=bool(retransmit), resync=bool(resync),
                  seq=seq, gen=gen).encode()


def fields(word):
    decoded = Header.decode(word)
    return {
        "pkt_type": int(decoded.ack),
        "space": int(decoded.multicast_space),
        "dest": decoded.dest,
        "source": decoded.source,
        "bcast": decoded.bcast,
        "retransmit": int(decoded.retransmit),
        "resync": int(decoded.resync),
        "seq": decoded.seq,
        "gen": decoded.gen,
    }


def packet_crc(words):
    return reference_packet_crc(words[0], words[1:])


def ack_word(dest, source, space, nack, seq, gen, path=0):
    return with_ack_crc(Header(multicast_space=bool(space), dest=dest, source=source, path=path,
                               retransmit=bool(nack), seq=seq, gen=gen)).encode()


@dataclass
class RxModel:
    own: int
    gen: int
    num_ports: int
    expected: list = field(default_factory=list)
    mcast_seq: list = field(default_factory=list)
    mcast_valid: list = field(default_factory=list)
    egress: list = field(default_factory=list)
    ack_reqs: list = field(default_factory=list)
    ack_rcvs: list = field(default_factory=list)
    parity_events: int = 0
    misroute_events: int = 0
    overflow_events: int = 0
    state: str = "idle"
    words: list = field(default_factory=list)
    poisoned: bool = False
    packet: dict = field(default_factory=dict)

    def __post_init__(self):
        self.expected = [0] * self.num_ports
        self.mcast_seq = [0] * self.num_ports
        self.mcast_valid = [False] * self.num_ports

    # ARRIVAL
    def arrive(self, flit):
        if not flit.frame_ok:
            self.parity_events += 1
            return
        poison = flit.poison
        if not flit.data_ok:
            self.parity_events += 1
            poison = 1
        if flit.vc == ACK_VC:
            self.acknowledgment(flit, poison)
        else:
            self.data(flit, poison)

    # ACKNOWLEDGMENT VC
    def acknowledgment(self, flit, poison):
        if not (flit.head and flit.tail) or poison:
            return
        hdr = fields(flit.data)
        if hdr["pkt_type"] != 1 or ack_crc6(flit.data) != hdr["bcast"]:
            return
        if hdr["dest"] != self.own:
            self.misroute_events += 1
            return
        self.ack_rcvs.append((hdr["source"], hdr["space"], hdr["retransmit"], hdr["seq"], hdr["gen"]))

    # DATA VC
    def data(self, flit, poison):
        if self.state == "open":
            if flit.head:
                self.close(aborted=True, tail_word=None, tail_poison=0)
            elif flit.tail:
                self.close(aborted=False, tail_word=flit.data, tail_poison=poison)
                return
            else:
                self.words.append(flit.data)
                self.poisoned |= bool(poison)
                return
        elif self.state == "drop":
            if flit.head:
                self.state = "idle"
            else:
                if flit.tail:
                    self.state = "idle"
                return
        if not flit.head:
            return
        self.decide(flit, poison)

    def decide(self, flit, poison):
        hdr = fields(flit.data)
        if poison or flit.tail or hdr["pkt_type"] != 0:
            self.state = "drop" if not flit.tail else "idle"
            return
        mismatch = (hdr["dest"] ^ self.own) & ~hdr["bcast"] & ADDR_MASK
        if mismatch:
            self.misroute_events += 1
            self.state = "drop"
            return
        if hdr["gen"] != self.gen:
            self.state = "drop"
            return
        source = hdr["source"] % self.num_ports
        if hdr["space"] == 0:
            distance = (self.expected[source] - hdr["seq"]) & UNI_SEQ_MASK
            duplicate = 1 <= distance <= DUPLICATE_WINDOW
            accept = distance == 0 or (hdr["resync"] and not duplicate)
            reack_seq = (self.expected[source] - 1) & UNI_SEQ_MASK
        else:
            duplicate = self.mcast_valid[source] and self.mcast_seq[source] == hdr["seq"]
            accept = not duplicate
            reack_seq = self.mcast_seq[source]
        if duplicate:
            self.ack_reqs.append((hdr["source"], hdr["space"], 0, reack_seq, self.gen))
        if accept:
            self.state = "open"
            self.words = []
            self.poisoned = False
            self.packet = dict(hdr, header_word=flit.data)
        else:
            self.state = "drop"

    def close(self, aborted, tail_word, tail_poison):
        hdr = self.packet
        self.state = "idle"
        good = (
            not aborted
            and not tail_poison
            and not self.poisoned
            and 1 <= len(self.words) <= MAX_PAYLOAD_BEATS
            and packet_crc([hdr["header_word"]] + self.words) == tail_word
        )
        if self.words:
            multicast = int(hdr["space"] == 1 or bool(hdr["seq"] & MCAST_COPY_MARK))
            self.egress.append((hdr["source"], multicast, tuple(self.words), not good))
        source = hdr["source"] % self.num_ports
        if good:
            if hdr["space"] == 0:
                self.expected[source] = (hdr["seq"] + 1) & UNI_SEQ_MASK
                self.mcast_valid[source] = False
                seq = hdr["seq"] & UNI_SEQ_MASK
            else:
                self.mcast_seq[source] = hdr["seq"]
                self.mcast_valid[source] = True
                seq = hdr["seq"]
            self.ack_reqs.append((hdr["source"], hdr["space"], 0, seq, hdr["gen"]))
        elif hdr["space"] == 1:
            self.ack_reqs.append((hdr["source"], 1, 1, hdr["seq"], hdr["gen"]))
