"""Segments, beats and dictionary images for s_axis_seg and s_axi_dict."""

import random

import tjw_regs as regs

BEAT_BYTES = 32


class Beat:
    """One s_axis_seg beat. data holds the kept bytes only, keep their lanes."""

    __slots__ = ("flow", "data", "keep", "first", "last", "open", "close", "abort", "filler", "tag")

    def __init__(self, flow, data=b"", keep=None, first=False, last=False, open=False,
                 close=False, abort=False, filler=0, tag=None):
        self.flow = flow
        self.data = bytes(data)
        self.keep = (1 << len(self.data)) - 1 if keep is None else keep
        assert bin(self.keep).count("1") == len(self.data)
        self.first = first
        self.last = last
        self.open = open
        self.close = close
        self.abort = abort
        self.filler = filler
        self.tag = tag

    def tuser(self, flow_id_width):
        value = self.flow & ((1 << flow_id_width) - 1)
        for bit, flag in enumerate((self.first, self.last, self.open, self.close, self.abort)):
            value |= int(bool(flag)) << (flow_id_width + bit)
        return value

    def lanes(self):
        """tdata bytes and tkeep bits per lane, holes filled with junk."""
        tdata = bytearray(BEAT_BYTES)
        tkeep = [0] * BEAT_BYTES
        source = iter(self.data)
        junk = self.filler
        for lane in range(BEAT_BYTES):
            if (self.keep >> lane) & 1:
                tdata[lane] = next(source)
                tkeep[lane] = 1
            else:
                junk = (junk * 1103515245 + 12345) & 0x7FFFFFFF
                tdata[lane] = junk & 0xFF
        return bytes(tdata), tkeep

    def __repr__(self):
        flags = "".join(name for name, flag in (("F", self.first), ("L", self.last), ("O", self.open),
                                                ("C", self.close), ("A", self.abort)) if flag)
        return f"Beat(flow={self.flow:#x} {flags} {self.data!r})"


def random_keep(rng, count):
    """A tkeep pattern with exactly count bits set at random lanes."""
    lanes = rng.sample(range(BEAT_BYTES), count)
    keep = 0
    for lane in lanes:
        keep |= 1 << lane
    return keep


def segment_beats(flow, data, open=False, close=False, abort=False, rng=None, holes=0.0,
                  beat_sizes=None, tag=None):
    """Cut one segment into beats. With holes, that share of beats gets a sparse tkeep."""
    beats = []
    position = 0
    sizes = list(beat_sizes) if beat_sizes else None
    while True:
        if sizes:
            size = min(sizes.pop(0), len(data) - position)
        elif rng is not None and holes and rng.random() < holes:
            size = min(rng.randint(1, BEAT_BYTES), len(data) - position)
        else:
            size = min(BEAT_BYTES, len(data) - position)
        chunk = data[position:position + size]
        position += size
        if rng is not None and holes and size < BEAT_BYTES:
            keep = random_keep(rng, size)
        else:
            keep = (1 << size) - 1
        beats.append(Beat(flow, chunk, keep, filler=position * 7 + flow, tag=tag))
        if position >= len(data):
            break
    beats[0].first = True
    beats[0].open = open
    beats[-1].last = True
    beats[-1].close = close
    beats[-1].abort = abort
    return beats


def cut(data, rng, low=64, high=1460, cuts=None):
    """Split a flow's bytes into segment payloads at random or given offsets."""
    if cuts is not None:
        edges = [0] + sorted(cuts) + [len(data)]
        return [data[a:b] for a, b in zip(edges, edges[1:])]
    pieces = []
    position = 0
    while position < len(data):
        size = rng.randint(low, high)
        pieces.append(data[position:position + size])
        position += size
    return pieces or [b""]


def flow_segments(flow, data, rng, low=64, high=1460, open=True, close=False, holes=0.0):
    """All segments of one flow's byte stream, as lists of beats."""
    pieces = cut(data, rng, low, high)
    segments = []
    for index, piece in enumerate(pieces):
        segments.append(segment_beats(flow, piece, open=open and index == 0,
                                      close=close and index == len(pieces) - 1,
                                      rng=rng, holes=holes))
    return segments


def interleave(segments_by_flow, rng, repeat=0.0):
    """Merge flows at segment boundaries in random order. repeat is the chance that a flow
    sends its next segment right after the last one."""
    queues = {flow: list(segments) for flow, segments in segments_by_flow.items() if segments}
    active = list(queues)
    beats = []
    current = None
    while active:
        if current in queues and queues[current] and rng.random() < repeat:
            flow = current
        else:
            flow = rng.choice(active)
        beats.extend(queues[flow].pop(0))
        if not queues[flow]:
            active.remove(flow)
        current = flow
    return beats


# Dictionary images

def word_bytes(word, rng=None):
    low = word & ((1 << 64) - 1)
    high = (word >> 64) & 0xFF
    pad = bytes(rng.randrange(256) for _ in range(7)) if rng else bytes(7)
    return low.to_bytes(8, "little") + bytes([high]) + pad


def option_word(sections=0, minimum=0, ignored=0):
    """Bigram option word: section mask in bits 4:0, minimum length in bits 15:8."""
    return (sections & 0x1F) | (minimum & 0xFF) << 8 | (ignored & ((1 << 48) - 1)) << 16


def with_options(image, word):
    """An image file with the option word, from one in the release 1.3 format or a full one."""
    return bytes(image[:regs.IMAGE_BYTES]) + (word & ((1 << 64) - 1)).to_bytes(8, "little")


def random_image(seed, dict_addr_width=11, density=0.4, codebook=None, option_word=None):
    """A dictionary image of random Bloom words, so that most tokens hit something. With an
    option word the file runs to 0x1804F, else it stops at 0x18047 as in release 1.3."""
    rng = random.Random(seed)
    words = 1 << dict_addr_width
    image = bytearray(regs.IMAGE_BYTES)
    for partition in range(3):
        for index in range(words):
            word = 0
            for bit in range(72):
                if rng.random() < density:
                    word |= 1 << bit
            offset = partition * regs.PARTITION_STRIDE + 16 * index
            image[offset:offset + 16] = word_bytes(word, rng)
    if codebook is None:
        codebook = [[rng.randrange(256) for _ in range(8)] for _ in range(9)]
    for vector, levels in enumerate(codebook):
        offset = regs.CODEBOOK_OFFSET + 8 * vector
        image[offset:offset + 8] = bytes(levels)
    if option_word is not None:
        return with_options(image, option_word)
    return bytes(image)


def uniform_image(word, codebook, dict_addr_width=11):
    """Every word the same: every token hits the same levels."""
    image = bytearray(regs.IMAGE_BYTES)
    for partition in range(3):
        for index in range(1 << dict_addr_width):
            offset = partition * regs.PARTITION_STRIDE + 16 * index
            image[offset:offset + 16] = word_bytes(word)
    for vector, levels in enumerate(codebook):
        offset = regs.CODEBOOK_OFFSET + 8 * vector
        image[offset:offset + 8] = bytes(levels)
    return bytes(image)


def bursts(base, data, beats=256):
    """(address, bytes) pairs of INCR bursts of at most beats 8-byte beats, never crossing 4 KB."""
    out = []
    position = 0
    while position < len(data):
        address = base + position
        room = 4096 - (address % 4096)
        size = min(len(data) - position, beats * 8, room)
        out.append((address, data[position:position + size]))
        position += size
    return out
