"""Unit tests of the hash engine against zlib.crc32 and crc32c."""

import random
import zlib

import cocotb
import crc32c
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

BEAT_BYTES = 32
TOKEN_ENDS = 16
MARKERS = 4
TE_W = 26
MK_W = 34
CHECK = 1 << 33
MAX_LEN = 65535


def parameter(dut, name, default):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return default


def token_hashes(token):
    """zlib and crc32c over the token and its saturated length."""
    length = min(len(token["bytes"]), MAX_LEN)
    message = bytes(token["bytes"]) + bytes([length & 0xFF, length >> 8])
    return zlib.crc32(message), crc32c.crc32c(message)


def pair_hashes(first, second):
    """Bigram hashes over the two tokens' hashes, low byte first, and two 0xFF bytes."""
    first_h1, first_h2 = token_hashes(first)
    second_h1, second_h2 = token_hashes(second)
    h1 = zlib.crc32(first_h1.to_bytes(4, "little") + second_h1.to_bytes(4, "little") + b"\xff\xff")
    h2 = crc32c.crc32c(first_h2.to_bytes(4, "little") + second_h2.to_bytes(4, "little")
                       + b"\xff\xff")
    return h1, h2


def record(hashes, image, no_dict, bigram, address_width):
    h1, h2 = hashes
    mask = (1 << address_width) - 1
    indices = [((h1 + i * h2) % (1 << 32)) & mask for i in range(3)]
    return (indices[0] | indices[1] << address_width | indices[2] << 2 * address_width
            | image << 3 * address_width | no_dict << (3 * address_width + 1)
            | bigram << (3 * address_width + 2))


def expected_record(token, address_width):
    return record(token_hashes(token), token["image"], token["no_dict"], 0, address_width)


def expected_pair(tokens, second, address_width):
    token = tokens[second]
    return record(pair_hashes(tokens[token["pair"]["first"]], token), token["image"],
                  token["no_dict"], 1, address_width)


def token_lengths(rng, count, long_tokens):
    lengths = [rng.choice([1, 1, 2, 3, rng.randint(1, 40), rng.randint(1, 300)]) for _ in range(count)]
    for length in long_tokens:
        lengths.insert(rng.randrange(len(lengths) + 1), length)
    return lengths


def flow_stream(rng, lengths, pair_rate=0.0, reserve_rate=0.1):
    """Bytes of one flow: tokens separated by 0 to 3 delimiter bytes. A listed token
    is followed by a bigram slot at pair_rate, which is kept when the token is kept
    and a kept token came before it, save for reserve_rate of them."""
    stream = []
    tokens = []
    for length in lengths:
        for _ in range(rng.choice([0, 1, 1, 1, 2, 3])):
            stream.append((0x20, False, False, None))
        token = {
            "bytes": [rng.randrange(0x21, 0x100) for _ in range(length)],
            "keep": rng.random() < 0.85,
            "listed": True,
            "image": rng.randrange(2),
            "no_dict": int(rng.random() < 0.1),
        }
        token["listed"] = token["keep"] or rng.random() < 0.5
        tokens.append(token)
        for offset, value in enumerate(token["bytes"]):
            stream.append((value, True, offset == 0, len(tokens) - 1))
    last_kept = None
    for number, token in enumerate(tokens):
        token["pair"] = None
        if pair_rate and token["listed"] and rng.random() < pair_rate:
            keep = token["keep"] and last_kept is not None and rng.random() >= reserve_rate
            token["pair"] = {"keep": keep, "first": last_kept}
        if token["listed"] and token["keep"]:
            last_kept = number
    return stream, tokens


def paired(token):
    return token["listed"] and token.get("pair") is not None


def flow_beats(rng, stream, tokens, empty_rate):
    """Cut a flow's bytes into beats of 0 to 32 bytes with at most 16 slots, token ends
    and bigram slots. A bigram slot follows its token, in slot 0 of the next beat when
    the token took slot 15, and then that beat must stay in the segment."""
    last_byte = {}
    for position, (_, _, _, token) in enumerate(stream):
        if token is not None:
            last_byte[token] = position
    ends_at = {}
    for token, position in last_byte.items():
        ends_at.setdefault(position, []).append(token)

    beats = []
    position = 0
    deferred = []
    while position < len(stream) or deferred:
        if rng.random() < empty_rate or position >= len(stream):
            size = 0
        else:
            size = rng.choice([BEAT_BYTES, BEAT_BYTES, rng.randint(1, BEAT_BYTES)])
            size = min(size, len(stream) - position)
        while True:
            ends = [t for p in range(position, position + size) for t in ends_at.get(p, [])]
            count = sum(1 for t in deferred if t < 0)
            count += sum(1 + paired(tokens[t]) for t in deferred + ends
                         if t >= 0 and tokens[t]["listed"])
            last_listed = [t for t in ends if tokens[t]["listed"]]
            overflow = (count == TOKEN_ENDS + 1 and last_listed and paired(tokens[last_listed[-1]]))
            if count <= TOKEN_ENDS or size == 0 or overflow:
                break
            size -= 1
        beat_bytes = stream[position:position + size]
        # A deferred bigram slot is held as the bitwise inverse of its token
        slots = []
        for t in deferred:
            if t < 0:
                slots.append((~t, 0, True))
            elif tokens[t]["listed"]:
                slots.append((t, 0, False))
                if paired(tokens[t]):
                    slots.append((t, 0, True))
        next_deferred = []
        for t in ends:
            end_position = last_byte[t] - position + 1
            at_end = end_position == size and position + size < len(stream)
            if at_end and rng.random() < 0.5:
                next_deferred.append(t)
            elif tokens[t]["listed"]:
                slots.append((t, end_position, False))
                if paired(tokens[t]):
                    slots.append((t, end_position, True))
        carry = len(slots) > TOKEN_ENDS
        if carry:
            next_deferred.insert(0, ~slots.pop()[0])
        beats.append({"bytes": beat_bytes, "slots": slots, "carry": carry})
        deferred = next_deferred
        position += size
    return beats


def segments_of(rng, beats, max_beats):
    segments = []
    index = 0
    while index < len(beats):
        count = rng.randint(1, max_beats)
        while index + count < len(beats) and beats[index + count - 1]["carry"]:
            count += 1
        segments.append(beats[index:index + count])
        index += count
    return segments


def build_traffic(rng, flows, tokens_per_flow, long_tokens=(), max_beats=6, empty_rate=0.03,
                  short_tokens=False, check_rate=0.0, pair_rate=0.0):
    """Segments of several flows interleaved at segment boundaries, some ending in a check."""
    pending = {}
    flow_tokens = {}
    for flow in flows:
        if short_tokens:
            lengths = [rng.choice([1, 1, 2]) for _ in range(tokens_per_flow)]
        else:
            lengths = token_lengths(rng, tokens_per_flow, long_tokens if flow == flows[0] else ())
        stream, tokens = flow_stream(rng, lengths, pair_rate)
        flow_tokens[flow] = tokens
        pending[flow] = segments_of(rng, flow_beats(rng, stream, tokens, empty_rate), max_beats)
    order = []
    started = set()
    while pending:
        flow = rng.choice(sorted(pending))
        segment = pending[flow].pop(0)
        final = not pending[flow]
        if final:
            del pending[flow]
        for number, beat in enumerate(segment):
            beat = dict(beat)
            beat["flow"] = flow
            beat["first"] = number == 0
            beat["last"] = number == len(segment) - 1
            beat["init"] = number == 0 and flow not in started
            beat["close"] = beat["last"] and final
            beat["check"] = beat["last"] and not beat["close"] and rng.random() < check_rate
            order.append(beat)
        started.add(flow)
    return order, flow_tokens


def encode_beat(rng, beat, tokens, address_width):
    data = keep = member = start = 0
    for lane, (value, is_member, is_start, _) in enumerate(beat["bytes"]):
        data |= value << (8 * lane)
        keep |= 1 << lane
        member |= int(is_member) << lane
        start |= int(is_start) << lane
    end_valid = end = 0
    expected_valid = 0
    expected = {}
    for slot, (t, position, bigram) in enumerate(beat["slots"]):
        token = tokens[t]
        if bigram:
            length = 0
            kept = token["pair"]["keep"]
        else:
            length = min(len(token["bytes"]), MAX_LEN)
            kept = token["keep"]
        entry = (position | length << 6 | int(kept) << 22 | token["image"] << 23
                 | token["no_dict"] << 24 | int(bigram) << 25)
        end |= entry << (slot * TE_W)
        end_valid |= 1 << slot
        if kept:
            expected_valid |= 1 << slot
            if bigram:
                expected[slot] = expected_pair(tokens, t, address_width)
            else:
                expected[slot] = expected_record(token, address_width)
    mark_count = rng.choice([0, 0, 0, 1, 2, MARKERS])
    if beat.get("check"):
        mark_count = min(mark_count, MARKERS - 1)
    positions = sorted(rng.randint(0, len(beat["slots"])) for _ in range(mark_count))
    # No marker between a token slot and its bigram slot
    positions = [p + 1 if p < len(beat["slots"]) and beat["slots"][p][2] else p
                 for p in positions]
    words = [rng.getrandbits(MK_W) & ~0x3F | position for position in positions]
    if beat.get("check"):
        # A check after every listed end of the segment's last beat
        words.append(CHECK | rng.getrandbits(23) << 6 | len(beat["slots"]))
        mark_count += 1
    mark_valid = (1 << mark_count) - 1
    mark = 0
    for number, word in enumerate(words):
        mark |= word << (number * MK_W)
    return {
        "data": data, "keep": keep, "member": member, "start": start,
        "end_valid": end_valid, "end": end, "mark_valid": mark_valid, "mark": mark,
        "flow": beat["flow"], "first": int(beat["first"]), "last": int(beat["last"]),
        "init": int(beat["init"]), "close": int(beat["close"]),
        "expected_valid": expected_valid, "expected": expected,
    }


class HashBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.address_width = parameter(dut, "DICT_ADDR_WIDTH", 11)
        self.flow_width = parameter(dut, "FLOW_ID_WIDTH", 12)
        self.tr_w = 3 * self.address_width + 3
        self.expected = []
        self.seen = 0
        self.errors = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        self.dut.m_rec_ready.value = 0
        await self.reset()

    def idle_inputs(self):
        dut = self.dut
        dut.s_tok_valid.value = 0
        for name in ("data", "keep", "member", "start", "end_valid", "end", "mark_valid",
                     "mark", "flow", "first", "last", "init", "close"):
            getattr(dut, "s_tok_" + name).value = 0

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            assert str(self.dut.s_tok_ready.value) == "0", "ready not low during reset"
        self.dut.rst_n.value = 1
        await Timer(1, "ps")

    async def drive(self, encoded, valid_rate=0.8):
        """Presents each beat at a falling edge, so it is taken at the next rising edge."""
        dut = self.dut
        for beat in encoded:
            while True:
                if self.rng.random() < valid_rate:
                    for name in ("data", "keep", "member", "start", "end_valid", "end",
                                 "mark_valid", "mark", "flow", "first", "last", "init", "close"):
                        getattr(dut, "s_tok_" + name).value = beat[name]
                    dut.s_tok_valid.value = 1
                    taken = int(dut.s_tok_ready.value) == 1
                else:
                    dut.s_tok_valid.value = 0
                    taken = False
                await FallingEdge(dut.clk)
                if taken:
                    self.expected.append(beat)
                    break
        dut.s_tok_valid.value = 0

    async def monitor(self, ready_rate):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < ready_rate)
            dut.m_rec_ready.value = ready
            if ready and int(dut.m_rec_valid.value):
                self.check(self.seen, dut)
                self.seen += 1

    def check(self, number, dut):
        if number >= len(self.expected):
            self.errors.append(f"output beat {number} with no input beat")
            return
        beat = self.expected[number]
        slot_valid = int(dut.m_rec_slot_valid.value)
        slots = int(dut.m_rec_slot.value)
        fields = {
            "mark_valid": int(dut.m_rec_mark_valid.value), "flow": int(dut.m_rec_flow.value),
            "first": int(dut.m_rec_first.value), "last": int(dut.m_rec_last.value),
            "init": int(dut.m_rec_init.value), "close": int(dut.m_rec_close.value),
        }
        for name, value in fields.items():
            if value != beat[name]:
                self.errors.append(f"beat {number}: {name} {value} expected {beat[name]}")
        mask = 0
        for marker in range(MARKERS):
            if beat["mark_valid"] >> marker & 1:
                mask |= ((1 << MK_W) - 1) << (marker * MK_W)
        if int(dut.m_rec_mark.value) & mask != beat["mark"] & mask:
            self.errors.append(f"beat {number}: markers differ")
        if slot_valid != beat["expected_valid"]:
            self.errors.append(f"beat {number}: slot_valid {slot_valid:#x} expected "
                               f"{beat['expected_valid']:#x}")
        for slot, record in beat["expected"].items():
            seen = slots >> (slot * self.tr_w) & ((1 << self.tr_w) - 1)
            if seen != record:
                self.errors.append(f"beat {number} slot {slot}: record {seen:#x} expected {record:#x}")

    async def run(self, order, tokens, valid_rate=0.8, ready_rate=0.7):
        encoded = [encode_beat(self.rng, beat, tokens[beat["flow"]], self.address_width)
                   for beat in order]
        monitor = cocotb.start_soon(self.monitor(ready_rate))
        await self.drive(encoded, valid_rate)
        for _ in range(200 + len(encoded) * 4):
            await FallingEdge(self.dut.clk)
            if self.seen >= len(self.expected):
                break
        for _ in range(10):
            await FallingEdge(self.dut.clk)
        monitor.cancel()
        assert not self.errors, "\n".join(self.errors[:20])
        assert self.seen == len(encoded), f"{self.seen} output beats for {len(encoded)} input beats"


def flow_ids(rng, width, count):
    """Distinct flows, half of them on one slice bank."""
    flows = set()
    while len(flows) < count:
        flows.add(rng.randrange(1 << width) & ~1 if len(flows) % 2 else rng.randrange(1 << width))
    return sorted(flows)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_first_cycle_after_reset(dut):
    """A one-token beat offered in the first cycle after reset is taken and hashed."""
    bench = HashBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    assert int(dut.s_tok_ready.value) == 1, "ready low in the first cycle after reset"
    stream, tokens = flow_stream(bench.rng, [5])
    tokens[0]["keep"] = tokens[0]["listed"] = True
    beat = {"bytes": stream, "slots": [(0, len(stream), False)], "flow": 3, "first": True,
            "last": True, "init": True, "close": True}
    await bench.run([beat], {3: tokens}, valid_rate=1.0, ready_rate=1.0)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_random_tokens(dut):
    """Tokens of 1 to 300 bytes cut at every position, four flows, backpressure."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 1)
    await bench.start()
    flows = flow_ids(bench.rng, bench.flow_width, 4)
    order, tokens = build_traffic(bench.rng, flows, 120, check_rate=0.3)
    await bench.run(order, tokens)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_back_to_back_segments(dut):
    """One-beat segments of two flows on one bank, full rate in and out."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 2)
    await bench.start()
    flows = [0x010, 0x012]
    order, tokens = build_traffic(bench.rng, flows, 150, max_beats=1, empty_rate=0.1)
    await bench.run(order, tokens, valid_rate=1.0, ready_rate=1.0)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_short_tokens(dut):
    """One- and two-byte tokens, up to sixteen ends per beat."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 3)
    await bench.start()
    flows = flow_ids(bench.rng, bench.flow_width, 3)
    order, tokens = build_traffic(bench.rng, flows, 400, max_beats=4, empty_rate=0.0,
                                  short_tokens=True)
    await bench.run(order, tokens, ready_rate=0.9)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_saturated_lengths(dut):
    """Tokens around 65,535 bytes and above, split over segments with another flow between."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 4)
    await bench.start()
    flows = [0x2A0, 0x2A1]
    order, tokens = build_traffic(bench.rng, flows, 4, long_tokens=(65534, 65535, 65536, 70001),
                                  max_beats=400)
    await bench.run(order, tokens, valid_rate=0.95, ready_rate=0.95)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with beats in flight, then fresh traffic is hashed from the initial state."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 5)
    await bench.start()
    flows = flow_ids(bench.rng, bench.flow_width, 2)
    order, tokens = build_traffic(bench.rng, flows, 30)
    encoded = [encode_beat(bench.rng, beat, tokens[beat["flow"]], bench.address_width)
               for beat in order]
    dut.m_rec_ready.value = 0
    driver = cocotb.start_soon(bench.drive(encoded[:20], 1.0))
    for _ in range(8):
        await FallingEdge(dut.clk)
    driver.cancel()
    bench.idle_inputs()
    await bench.reset()
    assert int(dut.m_rec_valid.value) == 0, "output valid after reset"
    bench.expected = []
    bench.seen = 0
    order, tokens = build_traffic(bench.rng, flows, 60)
    await bench.run(order, tokens)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_check_markers(dut):
    """Checks at most segment ends, tokens open across them, short segments of three flows.
    Every marker leaves whole, its check bit included."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 6)
    await bench.start()
    flows = flow_ids(bench.rng, bench.flow_width, 3)
    order, tokens = build_traffic(bench.rng, flows, 150, max_beats=2, empty_rate=0.1,
                                  check_rate=0.9)
    checks = sum(1 for beat in order if beat["check"])
    await bench.run(order, tokens, valid_rate=0.9, ready_rate=0.8)
    assert checks > 50, f"only {checks} checks"


def pair_cases(order, tokens):
    """Counts the kept bigram slots of the traffic by where their first token was."""
    cases = dict.fromkeys(("same_beat", "earlier_beat", "earlier_segment", "other_flows_between",
                           "slot_zero", "skipped_between", "no_dict", "reserved"), 0)
    seen = {}
    segment = {}
    for number, beat in enumerate(order):
        flow = beat["flow"]
        if beat["first"]:
            segment[flow] = number
        flow_tokens = tokens[flow]
        for slot, (t, _, bigram) in enumerate(beat["slots"]):
            token = flow_tokens[t]
            if not bigram:
                seen[flow, t] = (number, segment[flow])
                continue
            if not token["pair"]["keep"]:
                cases["reserved"] += 1
                continue
            first = token["pair"]["first"]
            where, first_segment = seen[flow, first]
            if where == number:
                cases["same_beat"] += 1
            elif first_segment == segment[flow]:
                cases["earlier_beat"] += 1
            else:
                cases["earlier_segment"] += 1
                if any(order[n]["flow"] != flow for n in range(where, number)):
                    cases["other_flows_between"] += 1
            cases["slot_zero"] += slot == 0
            cases["no_dict"] += token["no_dict"]
            cases["skipped_between"] += any(flow_tokens[u]["listed"] and not flow_tokens[u]["keep"]
                                            for u in range(first + 1, t))
    return cases


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigrams_random(dut):
    """Bigram slots among tokens of 1 to 300 bytes, four flows, checks and backpressure."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 7)
    await bench.start()
    flows = flow_ids(bench.rng, bench.flow_width, 4)
    order, tokens = build_traffic(bench.rng, flows, 150, check_rate=0.3, pair_rate=0.6)
    cases = pair_cases(order, tokens)
    await bench.run(order, tokens)
    for name in ("same_beat", "earlier_beat", "other_flows_between", "skipped_between",
                 "no_dict", "reserved"):
        assert cases[name] > 0, f"no bigram of case {name}: {cases}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigrams_short_tokens(dut):
    """Short tokens, nearly all paired, so that bigram slots often fall in slot 0
    after their token in slot 15 of the beat before."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 8)
    await bench.start()
    flows = flow_ids(bench.rng, bench.flow_width, 3)
    order, tokens = build_traffic(bench.rng, flows, 500, max_beats=3, empty_rate=0.02,
                                  short_tokens=True, check_rate=0.2, pair_rate=0.9)
    cases = pair_cases(order, tokens)
    await bench.run(order, tokens, ready_rate=0.9)
    assert cases["slot_zero"] > 10, f"only {cases['slot_zero']} bigrams in slot 0"
    assert cases["earlier_segment"] > 10, f"only {cases['earlier_segment']} across segments"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigrams_back_to_back(dut):
    """One-beat segments of two flows on one bank at full rate, so that a flow's
    next segment often reaches the last stage right behind its previous one."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 9)
    await bench.start()
    flows = [0x020, 0x022]
    order, tokens = build_traffic(bench.rng, flows, 200, max_beats=1, empty_rate=0.1,
                                  pair_rate=0.7)
    cases = pair_cases(order, tokens)
    await bench.run(order, tokens, valid_rate=1.0, ready_rate=1.0)
    assert cases["earlier_segment"] > 20, f"only {cases['earlier_segment']} across segments"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigrams_one_flow(dut):
    """A single flow in one- and two-beat segments, every segment behind its own flow's."""
    bench = HashBench(dut, cocotb.RANDOM_SEED + 10)
    await bench.start()
    order, tokens = build_traffic(bench.rng, [0x55], 300, max_beats=2, empty_rate=0.05,
                                  pair_rate=0.7)
    await bench.run(order, tokens, valid_rate=0.95, ready_rate=0.95)
