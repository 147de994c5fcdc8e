"""Bursts of short encoded segments at full rate against the verdict latency bound."""

from collections import Counter

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from test_tjw_targets import LATENCY_TARGET, MAX_TOKEN_ENDS, start_encoded
from tjw_env import TjwEnv

BEAT = traffic.BEAT_BYTES
SEGMENT = 2 * BEAT
MIN_REQUEST = 32
WORD_BYTES = b"abcdefghijklmnopqrstuvwxyz0123456789"
LITERAL = frozenset(WORD_BYTES + b"/")
ATTACK_WORDS = [b"union", b"select", b"script", b"alert", b"passwd", b"exec", b"onload"]
GET_HEAD = b"GET /"
GET_TAIL = b" HTTP/1.1\r\n\r\n"
POST_HEAD = b"POST /x HTTP/1.1\r\nContent-Length: %04d\r\n\r\n"
DENSE_SIZES = (536, 540)
DENSE_ROUNDS = 20
COUNTERS = regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED, regs.CNT_FLAG_EARLY, regs.CNT_EARLY_ENDED]
SLOW_COUNTERS = (("SLOW_FRAMER", regs.CNT_SLOW_FRAMER), ("SLOW_NORMALIZER", regs.CNT_SLOW_NORMALIZER),
                 ("SLOW_TOKENIZER", regs.CNT_SLOW_TOKENIZER), ("SLOW_LANES", regs.CNT_SLOW_LANES),
                 ("SCRUB_HOLDS", regs.CNT_SCRUB_HOLDS), ("SLICE_WAITS", regs.CNT_SLICE_WAITS))


# One decoded byte in a chosen number of raw bytes, under NORM_CTRL = 7

def encodings(value):
    """{raw length: raw bytes} of the ways we write value. Each form is complete on its own, so
    nothing of it is held once its last byte is in."""
    digits = b"%d" % value
    forms = {3: b"%%%02X" % value, 5: b"%%25%02x" % value,
             6: b"%%%02X%%%02X" % (0xC0 | value >> 6, 0x80 | value & 0x3F),
             9: b"%%E0%%%02X%%%02X" % (0x80 | value >> 6, 0x80 | value & 0x3F),
             12: b"%%F0%%80%%%02x%%%02x" % (0x80 | value >> 6, 0x80 | value & 0x3F)}
    for width in range(len(digits), 8):
        padded = digits.rjust(width, b"0")
        forms.setdefault(3 + width, b"&#" + padded + b";")
        forms.setdefault(9 + width, b"%26%23" + padded + b"%3B")
        forms.setdefault(15 + width, b"%2526%2523" + padded + b"%253B")
    if value in LITERAL:
        forms[1] = bytes([value])
    return forms


def fill(rng, text, budget):
    """Units (raw, value) that decode to text in exactly budget raw bytes, or None."""
    choices = [encodings(value) for value in text]
    if not sum(min(forms) for forms in choices) <= budget <= sum(max(forms) for forms in choices):
        return None
    lengths = [min(forms) for forms in choices]
    extra = budget - sum(lengths)
    for _ in range(50 * len(text)):
        if not extra:
            return [(choices[index][length], value) for index, (length, value) in enumerate(zip(lengths, text))]
        index = rng.randrange(len(text))
        larger = [length for length in choices[index] if lengths[index] < length <= lengths[index] + extra]
        if larger:
            length = rng.choice(larger)
            extra -= length - lengths[index]
            lengths[index] = length
    return None


def literal(data):
    return [(bytes([value]), value) for value in data]


def get_request(rng, size, tokens, attack):
    """Units of a GET of exactly size raw bytes whose decoded text has tokens token ends. The path
    is padded with slashes, so that it has enough decoded bytes to spend its raw bytes on."""
    budget = size - len(GET_HEAD) - len(GET_TAIL)
    longest = 2 if tokens > 8 else 4
    words = [bytes(rng.choice(WORD_BYTES) for _ in range(rng.randint(1, longest))) for _ in range(tokens - 3)]
    if attack and words:
        words[0] = rng.choice(ATTACK_WORDS)
    path = b"/".join(words) + b"/"
    path += b"/" * max(0, -(-budget // 20) - len(path))
    units = fill(rng, path, budget)
    if units is None:
        return None
    return literal(GET_HEAD) + units + literal(GET_TAIL)


def dense_post(size):
    """Units of a POST of exactly size raw bytes whose body is one-letter tokens between encoded
    slashes, with as many token ends in every beat as the bound allows."""
    units = literal(POST_HEAD % (size - len(POST_HEAD % 0)))
    counts = Counter(offset // BEAT for offset in end_offsets(units))
    offset = len(units)
    while offset < size:
        room = size - offset
        if room > 4 and counts[(offset + 3) // BEAT] < MAX_TOKEN_ENDS:
            units += [(b"a", 0x61), (b"%2F", 0x2F)]
            counts[(offset + 3) // BEAT] += 1
            offset += 4
        else:
            pad = b"%2F" if room >= 3 else b"/"
            units.append((pad, 0x2F))
            offset += len(pad)
    return units


def end_offsets(units):
    """Raw offsets that complete a token end: the last byte of the delimiter behind each token."""
    offsets = []
    offset = 0
    in_token = False
    for raw, value in units:
        offset += len(raw)
        if http.is_delimiter(value):
            if in_token:
                offsets.append(offset - 1)
            in_token = False
        else:
            in_token = True
    return offsets


class Burst:
    """Short segments of many flows at full rate. Every segment holds the rest of its flow's open
    request and the start of the next, so that it ends exactly one request, in its first beat
    (early) or in its second (late). No flow sends two segments in a row, so that every segment
    start is paced against one of another flow."""

    def __init__(self, env, flows, dense_share, attack_share=0.0, long_share=0.0):
        self.rng = env.rng
        self.flows = list(flows)
        self.dense_share = dense_share
        self.attack_share = attack_share
        self.long_share = long_share
        self.open = {}
        self.previous = None
        self.beats = []
        self.tokens = 0
        self.raw = 0
        self.decoded = 0
        self.segments = 0

    def request(self, size, before, after, shift, cut):
        """A GET of size bytes that starts at shift in a segment with token ends before (per beat)
        and is cut at cut into the flow's next segment, where its rest has token ends after."""
        for attempt in range(200):
            tokens = self.rng.randint(9, 16) if self.rng.random() < self.dense_share else self.rng.randint(3, 6)
            units = get_request(self.rng, size, max(3, tokens - attempt // 20), self.rng.random() < self.attack_share)
            if units is None:
                continue
            here, there = list(before), list(after)
            for offset in end_offsets(units):
                if offset < cut:
                    here[(shift + offset) // BEAT] += 1
                else:
                    there[(offset - cut) // BEAT] += 1

            # The next request's head shares the rest's last beat and brings up to three token
            # ends of its own there
            shared = (size - cut) // BEAT
            if max(here + there[:shared]) <= MAX_TOKEN_ENDS and max(there[shared:]) <= MAX_TOKEN_ENDS - 3:
                self.count(units)
                return b"".join(raw for raw, _ in units), here, there
        raise AssertionError(f"no request of {size} bytes within the load")

    def count(self, units):
        self.tokens += len(end_offsets(units))
        self.raw += sum(len(raw) for raw, _ in units)
        self.decoded += len(units)

    def pick(self, early):
        """A flow whose open request ends in the wanted beat, or one to open."""
        ready = [flow for flow, (rest, _) in self.open.items()
                 if (len(rest) <= BEAT) == early and flow != self.previous]
        fresh = [flow for flow in self.flows if flow not in self.open]
        if ready and (not fresh or self.rng.random() < 0.9):
            return self.rng.choice(ready)
        return self.rng.choice(fresh)

    def segment(self, early):
        flow = self.pick(early)
        size = SEGMENT if self.rng.random() >= self.long_share else self.rng.randint(SEGMENT + 1, SEGMENT + 16)
        beats = [0] * 3
        opening = flow not in self.open
        if opening:
            first = MIN_REQUEST if early else self.rng.randint(BEAT + 1, SEGMENT - 1)
            rest, _, counts = self.request(first, beats, beats, 0, 0)
        else:
            rest, counts = self.open[flow]

        # The next request: its head fills the segment and its rest ends in the flow's next one
        cut = size - len(rest)
        following = self.rng.randint(1, BEAT) if self.rng.random() < 0.5 else self.rng.randint(BEAT + 1, SEGMENT - 1)
        data, _, counts_next = self.request(max(MIN_REQUEST, cut + following), counts, beats, len(rest), cut)
        self.open[flow] = (data[cut:], counts_next)
        self.send(flow, rest + data[:cut], opening)

    def whole(self, flow, units):
        """A segment of one whole request on a flow of its own."""
        self.count(units)
        self.send(flow, b"".join(raw for raw, _ in units), True)

    def send(self, flow, data, opening=False):
        self.beats += traffic.segment_beats(flow, data, open=opening)
        self.segments += 1
        self.previous = flow

    def close(self):
        """Each open request ends in a segment padded with line ends, which no request holds."""
        for flow, (rest, _) in self.open.items():
            self.send(flow, rest + b"\r\n" * ((SEGMENT - len(rest) + 1) // 2))
        self.open.clear()
        return self


def short_burst(env, count):
    burst = Burst(env, env.rng.sample(range(env.flows), 300), 0.35, long_share=0.2)
    for _ in range(count):
        burst.segment(env.rng.random() < 0.5)
    return burst.close()


def dense_burst(env, size, flows, attack_share):
    """Dense POSTs of one size, each on a flow of its own and followed by four short segments of 9
    to 16 tokens, late and early in turn."""
    burst = Burst(env, flows[:1000], 1.0, attack_share)
    for flow in flows[1000:]:
        burst.whole(flow, dense_post(size))
        for index in range(4):
            burst.segment(index % 2 == 1)
    return burst.close()


async def run_burst(dut, env, burst, label):
    """Send a burst and drain it. Returns the worst request-end and early latencies."""
    before = {name: await env.read_counter(index, check=False) for name, index in SLOW_COUNTERS}
    scoreboard = env.scoreboard
    end_count, early_count = len(scoreboard.end_latencies), len(scoreboard.early_latencies)
    tokens, stalls = env.model.counters[regs.CNT_TOKENS], env.stall_cycles
    env.send(burst.beats)
    await env.drain(limit=100000)
    figures = [f"{name} {await env.read_counter(index, check=False) - before[name]}" for name, index in SLOW_COUNTERS]
    ends, earlies = scoreboard.end_latencies[end_count:], scoreboard.early_latencies[early_count:]
    worst_end = max(ends) if ends else None
    worst_early = max(earlies) if earlies else None
    dut._log.info("%s: %d segments, %d beats, %d token ends, decoded to %.2f of the raw bytes", label,
                  burst.segments, len(burst.beats), burst.tokens, burst.decoded / burst.raw)
    dut._log.info("%s: worst request-end latency %s over %d verdicts, worst early latency %s over %d (target %d)",
                  label, worst_end, len(ends), worst_early, len(earlies), LATENCY_TARGET)
    dut._log.info("%s: %s, input stalls %d", label, ", ".join(figures), env.stall_cycles - stalls)

    # The model's token count checks the burst's own count of token ends, on which the load rests
    tokens = env.model.counters[regs.CNT_TOKENS] - tokens
    assert tokens == burst.tokens, f"the model counted {tokens} tokens, the burst was built with {burst.tokens}"
    return worst_end, worst_early


async def finish(env, worsts):
    await env.check_counters(COUNTERS)
    env.check()
    worst_end = max(worst for worst, _ in worsts)
    assert worst_end <= LATENCY_TARGET, f"worst request-end latency {worst_end} cycles"
    earlies = [worst for _, worst in worsts if worst is not None]
    if earlies:
        assert max(earlies) <= LATENCY_TARGET, f"worst early latency {max(earlies)} cycles"


@cocotb.test()
async def test_short_segments(dut):
    env = TjwEnv(dut, seed=91)
    await start_encoded(env)
    worsts = [await run_burst(dut, env, short_burst(env, 1500), "short segments")]
    await finish(env, worsts)


async def dense_then_short(dut, env, attack_share, label):
    share = 1000 + DENSE_ROUNDS
    flows = env.rng.sample(range(env.flows), share * len(DENSE_SIZES))
    worsts = []
    for number, size in enumerate(DENSE_SIZES):
        burst = dense_burst(env, size, flows[share * number:share * (number + 1)], attack_share)
        worsts.append(await run_burst(dut, env, burst, f"{label}, {size}-byte POSTs"))
    await finish(env, worsts)


@cocotb.test()
async def test_dense_then_short(dut):
    env = TjwEnv(dut, seed=92)
    await start_encoded(env)
    await dense_then_short(dut, env, 0.0, "dense then short")


@cocotb.test()
async def test_dense_then_short_early(dut):
    env = TjwEnv(dut, seed=93)
    await start_encoded(env)
    await env.reg_write(regs.EARLY_CTRL, regs.EARLY_ALL)
    await dense_then_short(dut, env, 0.5, "dense then short, early verdicts on")
