"""Unit tests of tjw_normalizer against the normalization part of the reference model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tjw_framing import BODY, DROP, HDR, LINE, QUERY, SEP, URI, FByte, FEnd
from tjw_model import FlowState, Model

BEAT_BYTES = 32
MARKERS = 4
SECTION_BITS = 3
MARK_BITS = 32
POSITION_MASK = 0x3F

HEX = b"0123456789abcdefABCDEF"
NOT_HEX = b"ghijklmnopqrstuvwxyzGHIJKLMNOPQRSTUVWXYZ"
SEP_BYTES = b" ?\r\n%0a"
TEXT_SECTIONS = (LINE, URI, QUERY, HDR, BODY)


class NormalizerModel(Model):
    """The model's normalization, with its output bytes and request ends recorded in order."""

    def __init__(self):
        super().__init__()
        self.items = []

    def _token_byte(self, state, value, section):
        # The model folds case as bytes enter its tokenizer, so we fold here too. SEP bytes
        # pass unchanged.
        if section != SEP and 0x41 <= value <= 0x5A:
            value |= 0x20
        self.items.append(("byte", value, section, state.request.image, int(state.request.no_dict)))

    def end(self, flow, state, reqnum, image, flags):
        self._end(flow, state, FEnd(reqnum, image, flags))
        self.items.append(("end", reqnum, image, flags))

    def take(self):
        items, self.items = self.items, []
        return items


class Beat:
    """One byte beat: 32 lanes of (keep, value, section, plus, image, no_dict) and markers.
    Lanes start as holes with random contents, which the normalizer must ignore."""

    def __init__(self, rng):
        self.lanes = [(0, rng.getrandbits(8), rng.randrange(7), rng.getrandbits(1),
                       rng.getrandbits(1), rng.getrandbits(1)) for _ in range(BEAT_BYTES)]
        self.marks = []

    def encode(self):
        fields = dict(data=0, keep=0, section=0, plus=0, image=0, no_dict=0, mark_valid=0, mark=0)
        for lane, (keep, value, section, plus, image, no_dict) in enumerate(self.lanes):
            fields["data"] |= value << (8 * lane)
            fields["keep"] |= keep << lane
            fields["section"] |= section << (SECTION_BITS * lane)
            fields["plus"] |= plus << lane
            fields["image"] |= image << lane
            fields["no_dict"] |= no_dict << lane
        for slot, (position, reqnum, image, flags) in enumerate(self.marks):
            word = position | reqnum << 6 | image << 22 | flags << 23
            fields["mark"] |= word << (MARK_BITS * slot)
            fields["mark_valid"] |= 1 << slot
        return fields


class Segment:
    def __init__(self, flow, beats, init, close, items):
        self.flow = flow
        self.beats = beats
        self.init = init
        self.close = close
        self.items = items


class FlowSource:
    """Byte stream of one flow: requests of runs of one section, cut into beats on demand."""

    def __init__(self, rng, flow, model):
        self.rng = rng
        self.flow = flow
        self.model = model
        self.state = FlowState()
        self.started = False
        self.reqnum = rng.getrandbits(16)
        self.queue = []
        self.new_request()

    def new_request(self):
        self.open = False
        self.has_text = False
        self.image = self.rng.getrandbits(1)
        self.no_dict = int(self.rng.random() < 0.2)

    def restart(self):
        self.state.fresh()
        self.queue = []
        self.new_request()

    def run(self, style):
        """Queue one run of bytes of one section."""
        rng = self.rng
        section = rng.choice(TEXT_SECTIONS + (SEP,))
        plus = int(section in (QUERY, BODY) and rng.random() < 0.7)
        length = rng.randint(1, 24)
        values = bytearray()
        if section == SEP:
            values += bytes(rng.choice(SEP_BYTES) for _ in range(length))
        elif style == "escapes":
            while len(values) < length:
                roll = rng.random()
                if roll < 0.5:
                    values += b"%" + bytes([rng.choice(HEX), rng.choice(HEX)])
                elif roll < 0.6:
                    values += b"%" + bytes([rng.choice(HEX)])
                elif roll < 0.7:
                    values += rng.choice([b"%", b"%%", b"%G", b"%4g", b"%+", b"+"])
                else:
                    values += bytes([rng.choice(HEX + NOT_HEX)])
        elif style == "binary":
            values += bytes(rng.getrandbits(8) for _ in range(length))
        else:
            values += bytes(rng.randrange(0x21, 0x7F) for _ in range(length))
        self.queue += [(value, section, plus) for value in values]

    def next_byte(self, style):
        if not self.queue:
            self.run(style)
        return self.queue.pop(0)

    def put(self, beat, lane, value, section, plus=0):
        """Place a request byte and run the model on it."""
        beat.lanes[lane] = (1, value, section, plus, self.image, self.no_dict)
        self.open = True
        self.has_text = self.has_text or section != DROP
        self.model._byte(self.state, FByte(value, section, bool(plus), self.image,
                                           bool(self.no_dict)))

    def drop(self, beat, lane):
        """Place a DROP byte of the open request."""
        value = self.rng.choice(HEX + b"\r\n;")
        beat.lanes[lane] = (1, value, DROP, 0, self.image, self.no_dict)
        self.model._byte(self.state, FByte(value, DROP, False, self.image, bool(self.no_dict)))

    def mark(self, beat, position):
        """End the open request after the first position lanes of the beat."""
        flags = self.rng.getrandbits(9)
        beat.marks.append((position, self.reqnum, self.image, flags))
        self.model.end(self.flow, self.state, self.reqnum, self.image, flags)
        self.reqnum = (self.reqnum + 1) & 0xFFFF
        self.new_request()

    def can_end(self, beat):
        return self.has_text and len(beat.marks) < MARKERS

    def random_beat(self, profile, close=False):
        """A beat with holes, DROP bytes and request ends as the profile asks."""
        rng = self.rng
        beat = Beat(rng)
        if self.can_end(beat) and rng.random() < profile["end"] / 4:
            self.mark(beat, 0)
        limit = MARKERS - 1 if close else MARKERS
        for lane in range(BEAT_BYTES):
            roll = rng.random()
            if roll < profile["hole"]:
                pass
            elif roll < profile["hole"] + profile["drop"] and self.open:
                self.drop(beat, lane)
            else:
                value, section, plus = self.next_byte(profile["style"])
                self.put(beat, lane, value, section, plus)
            if self.has_text and len(beat.marks) < limit and rng.random() < profile["end"]:
                self.mark(beat, lane + 1)
        if close and self.open:
            last = max([lane + 1 for lane in range(BEAT_BYTES) if beat.lanes[lane][0]] +
                       [position for position, *_ in beat.marks] + [0])
            self.mark(beat, rng.randint(last, BEAT_BYTES))
        return beat

    def segment(self, beats, close=False):
        """Turn built beats into a segment and collect the model's output for it."""
        init = not self.started
        self.started = True
        segment = Segment(self.flow, beats, init, close, self.model.take())
        if close:
            self.started = False
            self.restart()
        return segment


PROFILES = {
    "plain": dict(hole=0.1, drop=0.05, end=0.03, style="text"),
    "escapes": dict(hole=0.05, drop=0.05, end=0.04, style="escapes"),
    "sparse": dict(hole=0.5, drop=0.35, end=0.08, style="escapes"),
    "dense": dict(hole=0.0, drop=0.0, end=0.0, style="escapes"),
    "ends": dict(hole=0.2, drop=0.2, end=0.25, style="text"),
    "binary": dict(hole=0.1, drop=0.1, end=0.03, style="binary"),
}


class Harness:
    def __init__(self, dut, seed, valid_chance=0.9, ready_chance=0.8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = NormalizerModel()
        self.sources = {}
        self.valid_chance = valid_chance
        self.ready_chance = ready_chance
        self.ready_pattern = None
        self.queue = []
        self.expected = []
        self.open_segment = None
        self.done = 0
        self.beats_out = 0
        self.errors = []

    def source(self, flow):
        if flow not in self.sources:
            self.sources[flow] = FlowSource(self.rng, flow, self.model)
        return self.sources[flow]

    def add(self, segment):
        self.queue.append(segment)
        self.expected.append(segment)

    def add_random(self, flows, segments, profiles, max_beats=6, close_chance=0.05):
        for _ in range(segments):
            source = self.source(self.rng.choice(flows))
            count = self.rng.randint(1, max_beats)
            close = self.rng.random() < close_chance
            profile = PROFILES[self.rng.choice(profiles)]
            beats = [source.random_beat(profile, close=close and index == count - 1)
                     for index in range(count)]
            self.add(source.segment(beats, close))

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_byte_valid.value = 0
        dut.m_norm_ready.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_byte_ready.value) == 0, "ready high during reset"
            assert int(dut.m_norm_valid.value) == 0, "valid high during reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive(self, segment, index):
        dut = self.dut
        fields = segment.beats[index].encode()
        for name, value in fields.items():
            getattr(dut, "s_byte_" + name).value = value
        dut.s_byte_flow.value = segment.flow
        dut.s_byte_first.value = int(index == 0)
        dut.s_byte_last.value = int(index == len(segment.beats) - 1)
        dut.s_byte_init.value = int(index == 0 and segment.init)
        dut.s_byte_close.value = int(index == len(segment.beats) - 1 and segment.close)
        dut.s_byte_valid.value = 1

    def ready_now(self, cycle):
        if self.ready_pattern is not None:
            return self.ready_pattern(cycle)
        return self.rng.random() < self.ready_chance

    async def run(self, limit=100000):
        """Drive the queued segments and check every output segment until all are back."""
        dut = self.dut
        beats = [(segment, index) for segment in self.queue for index in range(len(segment.beats))]
        self.queue = []
        position = 0
        for cycle in range(limit):
            offered = position < len(beats) and self.rng.random() < self.valid_chance
            if offered:
                self.drive(*beats[position])
            else:
                dut.s_byte_valid.value = 0
            dut.m_norm_ready.value = int(self.ready_now(cycle))
            await ReadOnly()
            taken = offered and int(dut.s_byte_ready.value) == 1
            if int(dut.m_norm_valid.value) and int(dut.m_norm_ready.value):
                self.collect(self.sample())
            await RisingEdge(dut.clk)
            if taken:
                position += 1
            if position >= len(beats) and self.done == len(self.expected):
                break
        else:
            raise AssertionError(f"timeout: {self.done} of {len(self.expected)} segments came back")
        dut.s_byte_valid.value = 0

    def sample(self):
        dut = self.dut
        names = ("data", "keep", "section", "image", "no_dict", "mark_valid", "mark", "flow",
                 "first", "last", "init", "close")
        return {name: int(getattr(dut, "m_norm_" + name).value) for name in names}

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def collect(self, beat):
        """Add one output beat to its segment, and check the segment at its last beat."""
        self.beats_out += 1
        if beat["first"]:
            if self.open_segment is not None:
                self.error(f"beat {self.beats_out}: first inside an open segment")
            self.open_segment = {"flow": beat["flow"], "init": beat["init"], "items": []}
        elif self.open_segment is None:
            self.error(f"beat {self.beats_out}: beat outside a segment")
            return
        elif beat["init"]:
            self.error(f"beat {self.beats_out}: init without first")
        piece = self.open_segment
        if beat["flow"] != piece["flow"]:
            self.error(f"beat {self.beats_out}: flow {beat['flow']:#x} inside a segment of "
                       f"{piece['flow']:#x}")
        if beat["close"] and not beat["last"]:
            self.error(f"beat {self.beats_out}: close without last")
        count = bin(beat["keep"]).count("1")
        if beat["keep"] != (1 << count) - 1:
            self.error(f"beat {self.beats_out}: keep {beat['keep']:#x} is not a thermometer")
        marks = []
        for slot in range(MARKERS):
            if beat["mark_valid"] >> slot & 1:
                word = beat["mark"] >> (MARK_BITS * slot) & 0xFFFFFFFF
                marks.append((word & POSITION_MASK, ("end", word >> 6 & 0xFFFF, word >> 22 & 1,
                                                     word >> 23)))
        if beat["mark_valid"] != (1 << len(marks)) - 1:
            self.error(f"beat {self.beats_out}: marker valid bits {beat['mark_valid']:#x}")
        if [position for position, _ in marks] != sorted(position for position, _ in marks) or \
                any(position > count for position, _ in marks):
            self.error(f"beat {self.beats_out}: marker positions {[p for p, _ in marks]} "
                       f"for {count} bytes")
        for lane in range(count + 1):
            while marks and marks[0][0] == lane:
                piece["items"].append(marks.pop(0)[1])
            if lane < count:
                piece["items"].append(("byte", beat["data"] >> (8 * lane) & 0xFF,
                                       beat["section"] >> (SECTION_BITS * lane) & 7,
                                       beat["image"] >> lane & 1, beat["no_dict"] >> lane & 1))
        if beat["last"]:
            piece["close"] = beat["close"]
            self.check_segment(piece)
            self.open_segment = None

    def check_segment(self, piece):
        number = self.done
        self.done += 1
        if number >= len(self.expected):
            self.error(f"segment {number} of flow {piece['flow']:#x} was never sent")
            return
        want = self.expected[number]
        got = (piece["flow"], piece["init"], piece["close"])
        if got != (want.flow, int(want.init), int(want.close)):
            self.error(f"segment {number}: flow, init, close {got}, expected "
                       f"{(want.flow, int(want.init), int(want.close))}")
        for index, (expected, seen) in enumerate(zip(want.items, piece["items"])):
            if expected != seen:
                self.error(f"segment {number} of flow {want.flow:#x}, item {index}: expected "
                           f"{expected}, seen {seen}, after {want.items[max(0, index - 4):index]}")
                return
        if len(want.items) != len(piece["items"]):
            self.error(f"segment {number} of flow {want.flow:#x}: {len(want.items)} items "
                       f"expected, {len(piece['items'])} seen")

    def check(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        assert self.done == len(self.expected)


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    harness = Harness(dut, seed, **kwargs)
    await harness.reset()
    return harness


def letters(rng, count):
    return [rng.choice(NOT_HEX) for _ in range(count)]


def escape(rng):
    return [0x25, rng.choice(HEX), rng.choice(HEX)]


def prefix_beats(rng, source, section, total):
    """Beats of one request that the normalizer shrinks to total bytes (mod 32) and that end
    in a held '%' and hex digit."""
    beats = []
    made = len(source.state.pending)
    for _ in range(rng.randint(0, 2)):
        beat = Beat(rng)
        for lane in range(BEAT_BYTES):
            roll = rng.random()
            if roll < 0.3:
                continue
            if roll < 0.6 and source.open:
                source.drop(beat, lane)
            else:
                source.put(beat, lane, rng.choice(NOT_HEX), section)
                made += 1
        beats.append(beat)
    # The last beat: escapes and letters worth the missing bytes, then the held escape
    missing = (total - made) % BEAT_BYTES
    if missing > BEAT_BYTES - 2:
        beat = Beat(rng)
        for lane in range(0, BEAT_BYTES, 2):
            source.put(beat, lane, rng.choice(NOT_HEX), section)
        beats.append(beat)
        missing -= BEAT_BYTES // 2
    body = []
    room = BEAT_BYTES - 2
    while len(body) < missing:
        pieces_left = missing - len(body)
        if (room - 3) >= (pieces_left - 1) and rng.random() < 0.4:
            body.append(escape(rng))
            room -= 3
        else:
            body.append(letters(rng, 1))
            room -= 1
    lanes = [value for piece in body for value in piece]
    holes = sorted(rng.sample(range(BEAT_BYTES - 2), BEAT_BYTES - 2 - len(lanes)))
    beat = Beat(rng)
    cursor = 0
    for lane in range(BEAT_BYTES - 2):
        if lane in holes:
            if rng.random() < 0.5 and source.open:
                source.drop(beat, lane)
            continue
        source.put(beat, lane, lanes[cursor], section)
        cursor += 1
    source.put(beat, BEAT_BYTES - 2, 0x25, section)
    source.put(beat, BEAT_BYTES - 1, rng.choice(HEX), section)
    beats.append(beat)
    return beats


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_random_beats(dut):
    """Holes, DROP runs, escapes and up to four ends per beat over six flows, with stalls."""
    harness = await start(dut, cocotb.RANDOM_SEED)
    flows = [0x000, 0x001, 0x002, 0x7FE, 0x803, 0xFFF]
    harness.add_random(flows, 1200, list(PROFILES))
    await harness.run()
    harness.check()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_full_rate(dut):
    """Back-to-back beats and segments with the output always ready."""
    harness = await start(dut, cocotb.RANDOM_SEED + 1, valid_chance=1.0, ready_chance=1.0)
    harness.add_random([0x010, 0x012], 600, ["dense", "escapes", "ends", "sparse"], max_beats=3)
    await harness.run()
    harness.check()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_marker_beyond_two_beats(dut):
    """A request end two beats and one byte into the repacker's pool.

    A residual of 31 bytes, then a beat whose chunk is 34 bytes long (two held escape bytes
    that stay literal and 32 letters) with an end after its last byte.
    """
    harness = await start(dut, cocotb.RANDOM_SEED + 2, valid_chance=1.0, ready_chance=0.7)
    rng = harness.rng
    for round_index in range(60):
        flow = 0x100 + round_index % 3
        source = harness.source(flow)
        section = rng.choice(TEXT_SECTIONS)
        beats = prefix_beats(rng, source, section, BEAT_BYTES - 1)
        beat = Beat(rng)
        for lane in range(BEAT_BYTES):
            source.put(beat, lane, rng.choice(NOT_HEX), section)
            if 0 < lane < BEAT_BYTES - 2 and len(beat.marks) < 2 and rng.random() < 0.1:
                source.mark(beat, lane + 1)
        source.mark(beat, BEAT_BYTES)
        beats.append(beat)
        close = rng.random() < 0.3
        if rng.random() < 0.5:
            beats.append(source.random_beat(PROFILES["plain"], close=close))
        harness.add(source.segment(beats, close))
        harness.add_random([0x200, 0x201], 2, ["sparse", "ends"], max_beats=2)
    await harness.run()
    harness.check()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_eleven_escapes(dut):
    """A held escape completed by a beat of ten more escapes and one letter, so the letter
    has eleven escapes ahead of it, within one segment and across segments."""
    harness = await start(dut, cocotb.RANDOM_SEED + 3, valid_chance=0.95, ready_chance=0.7)
    rng = harness.rng
    for round_index in range(60):
        flow = 0x300 + round_index % 4
        source = harness.source(flow)
        section = rng.choice(TEXT_SECTIONS)
        beats = prefix_beats(rng, source, section, rng.randrange(BEAT_BYTES))
        split = rng.random() < 0.5
        if split:
            harness.add(source.segment(beats))
            harness.add_random([0x380, 0x381], rng.randint(0, 2), ["escapes", "plain"],
                               max_beats=2)
            beats = []
        beat = Beat(rng)
        lanes = [rng.choice(HEX)]
        for _ in range(10):
            lanes += escape(rng)
        lanes.append(rng.choice(HEX + NOT_HEX + b"+ "))
        for lane, value in enumerate(lanes):
            source.put(beat, lane, value, section, int(section in (QUERY, BODY)))
        close = rng.random() < 0.3
        if close or rng.random() < 0.5:
            source.mark(beat, BEAT_BYTES)
        beats.append(beat)
        harness.add(source.segment(beats, close))
    await harness.run()
    harness.check()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_output_stalls(dut):
    """Long output stalls with beats of mostly removed bytes and many ends queued behind them."""
    harness = await start(dut, cocotb.RANDOM_SEED + 4, valid_chance=1.0)
    harness.add_random([0x020, 0x021, 0x022], 400, ["sparse", "ends", "dense"], max_beats=8,
                       close_chance=0.1)
    rng = harness.rng
    harness.ready_pattern = lambda cycle: (cycle // 40) % 2 == 1 and rng.random() < 0.9
    await harness.run()
    harness.check()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A reset with beats in flight, then every flow starts fresh."""
    harness = await start(dut, cocotb.RANDOM_SEED + 5)
    harness.add_random([0x030, 0x031], 40, list(PROFILES))
    task = cocotb.start_soon(harness.run())
    for _ in range(60):
        await RisingEdge(dut.clk)
    task.cancel()
    harness = Harness(dut, cocotb.RANDOM_SEED + 6)
    await harness.reset()
    harness.add_random([0x030, 0x031], 60, list(PROFILES))
    await harness.run()
    harness.check()
