import random
import zlib
from dataclasses import dataclass, field, replace

DATA_WIDTH = 32
DEST_WIDTH = 6
USER_WIDTH = 6  # tuser[5:0]; tuser[6] is the marker bit
MARKER_BIT = 1 << USER_WIDTH
EPOCH_WIDTH = 16  # checkpoint number in marker tdata[15:0]
MAX_PACKET_BEATS = 256


@dataclass(frozen=True)
class Beat:
    data: int
    last: int = 1
    dest: int = 0
    user: int = 0
    marker: int = 0
    framing: int = field(default=0, compare=False)  # flagged by the ingress, never on the bus

    @property
    def tuser(self):
        return self.marker << USER_WIDTH | self.user

    def key(self):
        """The 46 bits that the voter compares."""
        return (self.data, self.last, self.dest, self.user, self.marker)

    def stored(self):
        """The 45 bits kept in the epoch buffer."""
        return (self.data, self.last, self.dest, self.user)

    def corrupted(self, mask, field="data"):
        widths = {"data": DATA_WIDTH, "last": 1, "dest": DEST_WIDTH, "user": USER_WIDTH}
        value = getattr(self, field) ^ (mask & ((1 << widths[field]) - 1))
        return replace(self, **{field: value})

    def flagged(self):
        return replace(self, framing=1)


def marker(signature, dest=0, user=0):
    return Beat(signature & 0xFFFFFFFF, 1, dest, user, 1)


def from_bus(data, last, dest, tuser):
    return Beat(data, last, dest, tuser & (MARKER_BIT - 1), tuser >> USER_WIDTH & 1)


class Program:
    """The deterministic output of one replica's task, epoch by epoch.

    Every healthy replica runs the same program, so all three produce the same stream. An
    epoch is a list of packets followed by one marker. The marker carries the checkpoint
    number in tdata[15:0] and a signature of the epoch's content above it.
    """

    def __init__(self, seed, epochs, packets=(1, 4), beats=(1, 16), long_gaps=(), checkpoint_base=0):
        self.seed = seed
        self.epochs = epochs
        self.packets = packets
        self.beats = beats
        self.long_gaps = frozenset(long_gaps)  # (epoch, offset) with an idle gap past the skew limit before it
        self.checkpoint_base = checkpoint_base
        self._cache = {}

    def epoch(self, number):
        """Beats of epoch number, the marker last."""
        if number not in self._cache:
            rng = random.Random(f"{self.seed}:{number}")
            items = []
            for _ in range(rng.randint(*self.packets)):
                length = rng.randint(*self.beats)
                dest = rng.getrandbits(DEST_WIDTH)
                user = rng.getrandbits(USER_WIDTH)
                for index in range(length):
                    items.append(Beat(rng.getrandbits(DATA_WIDTH), int(index == length - 1), dest, user, 0))
            signature = zlib.crc32(repr((number, [beat.key() for beat in items])).encode()) & 0xFFFF
            items.append(marker(signature << EPOCH_WIDTH | self.checkpoint(number)))
            self._cache[number] = items
        return self._cache[number]

    def patch(self, number, items):
        """Replace the content of one epoch, the marker included."""
        self._cache[number] = list(items)

    def checkpoint(self, number):
        """Checkpoint number that the marker of program epoch number carries."""
        return (self.checkpoint_base + number) & ((1 << EPOCH_WIDTH) - 1)

    def program_epoch(self, checkpoint, near):
        """Program epoch of a checkpoint number, the one nearest to epoch near."""
        span = 1 << EPOCH_WIDTH
        offset = (checkpoint - self.checkpoint(near) + span // 2) % span - span // 2
        return near + offset

    def data_beats(self, number):
        return self.epoch(number)[:-1]

    def stream(self, first, last=None):
        """The data beats of epochs first to last, as the egress should send them."""
        last = self.epochs - 1 if last is None else last
        beats = []
        for number in range(first, last + 1):
            beats.extend(self.data_beats(number))
        return beats

    def position_after(self, number):
        """Position of the first beat after the marker of epoch number."""
        return (number + 1, 0)
