"""Verdict latency under the first target's load of small encoded requests."""

import time
from collections import Counter

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from test_tjw_targets import ACCEPT_TARGET, EARLY_COUNTERS, LATENCY_TARGET, NORM, measure_window
from tjw_env import TjwEnv

MAX_TOKEN_ENDS = 7
SEGMENT_BYTES = (64, 1460)
WORDS = [b"index", b"union", b"select", b"passwd", b"admin", b"login", b"search", b"order", b"item",
         b"page", b"user", b"query", b"value", b"script", b"alert", b"etc", b"exec", b"from", b"where",
         b"table", b"drop", b"insert", b"view", b"list", b"report", b"basket", b"profile", b"static",
         b"images", b"catalog", b"account", b"export", b"cmd", b"shell", b"onload", b"iframe"]
ENCODED_SHARE = 0.2
UPPER_SHARE = 0.3

WINDOW = 20000

# The layout size is run with the layout file list as RTL_F
LAYOUT_FLOW_ID_WIDTH = 8

SETTINGS = {
    "plain": dict(early=0, scrub=None),
    "early": dict(early=regs.EARLY_ALL, scrub=None),
    "early_scrub": dict(early=regs.EARLY_ALL, scrub=1),
}

# Streams that gave the slowest verdicts of those tried, one set per size
SEEDS = {
    "full": dict(plain=11, early=4, early_scrub=1),
    "layout": dict(plain=2, early=3, early_scrub=1),
}


class Text:
    """Request bytes, with a copy in which every encoded letter is plain token bytes."""

    def __init__(self):
        self.raw = bytearray()
        self.plain = bytearray()

    def add(self, data):
        self.raw += data
        self.plain += data

    def add_encoded(self, data, rng):
        for letter in data:
            if rng.random() < UPPER_SHARE:
                letter ^= 0x20
            form = rng.randrange(3)
            if form == 0:
                piece = b"%%%02X" % letter if rng.random() < 0.5 else b"%%%02x" % letter
            elif form == 1:
                piece = b"%%25%02x" % letter
            else:
                piece = b"&#%d;" % letter
            self.raw += piece
            self.plain += b"x" * len(piece)

    def add_value(self, rng):
        word = rng.choice(WORDS)
        if rng.random() < ENCODED_SHARE:
            self.add_encoded(word, rng)
        else:
            self.add(word)

    def add_pairs(self, rng, count):
        for index in range(count):
            if index:
                self.add(b"&")
            self.add(rng.choice(WORDS) + b"=")
            self.add_value(rng)

    def token_ends(self):
        """Offsets of the bytes that end a token of the decoded text: a delimiter after a token
        byte, and the last byte when a token runs to the request's end."""
        plain = self.plain
        ends = [index for index in range(1, len(plain))
                if http.is_delimiter(plain[index]) and not http.is_delimiter(plain[index - 1])]
        if plain and not http.is_delimiter(plain[-1]):
            ends.append(len(plain) - 1)
        return ends


def small_request(rng):
    post = rng.random() < 0.5
    text = Text()
    text.add(b"POST /" if post else b"GET /")
    text.add(b"/".join(rng.choice(WORDS) for _ in range(rng.randint(1, 3))))
    if rng.random() < 0.6:
        text.add(b"?")
        text.add_pairs(rng, rng.randint(1, 3))
    text.add(b" HTTP/1.1\r\nHost: www.example.com\r\n")
    if rng.random() < 0.5:
        text.add(b"User-Agent: " + rng.choice(WORDS) + b" " + rng.choice(WORDS) + b"\r\n")
    if not post:
        text.add(b"\r\n")
        return text
    body = Text()
    body.add_pairs(rng, rng.randint(1, 6))
    text.add(b"Content-Type: " + http.FORM + b"\r\n")
    text.add(b"Content-Length: %d\r\n\r\n" % len(body.raw))
    text.raw += body.raw
    text.plain += body.plain
    return text


def crowded(ends, window=traffic.BEAT_BYTES):
    """Whether some window of bytes holds more than MAX_TOKEN_ENDS token ends."""
    return any(ends[index + MAX_TOKEN_ENDS] - ends[index] < window
               for index in range(len(ends) - MAX_TOKEN_ENDS))


class FlowData:
    """One flow's requests back to back, with the token ends of the decoded text."""

    def __init__(self):
        self.data = bytearray()
        self.ends = []

    def fits(self, text):
        ends = [len(self.data) + end for end in text.token_ends()]
        recent = [end for end in self.ends if end > len(self.data) - traffic.BEAT_BYTES]
        return not crowded(recent + ends)

    def append(self, text):
        self.ends += [len(self.data) + end for end in text.token_ends()]
        self.data += text.raw


def load_beats(env, beats_wanted):
    """Requests spread over every flow, each flow's bytes cut into segments of 64 to 1,460 bytes,
    flows interleaved at segment ends. No 32 bytes of a flow hold more than MAX_TOKEN_ENDS token
    ends of the decoded text, so no beat does. A flow with fewer than 64 bytes takes more requests,
    because a shorter segment is outside the load."""
    rng = env.rng
    flows = {}
    total = 0
    while total < beats_wanted * traffic.BEAT_BYTES:
        flow = rng.randrange(env.flows)
        stream = flows.get(flow, FlowData())
        text = small_request(rng)
        if not stream.fits(text):
            continue
        stream.append(text)
        flows[flow] = stream
        total += len(text.raw)
    for flow, stream in flows.items():
        while len(stream.data) < SEGMENT_BYTES[0]:
            text = small_request(rng)
            if stream.fits(text):
                stream.append(text)

    segments = {}
    for flow, stream in flows.items():
        pieces = cut(bytes(stream.data), rng)
        opened, closed = rng.random() < 0.5, rng.random() < 0.7
        segments[flow] = [traffic.segment_beats(flow, piece, open=opened and index == 0,
                                                close=closed and index == len(pieces) - 1)
                          for index, piece in enumerate(pieces)]
    return traffic.interleave(segments, rng)


def cut(data, rng):
    """Pieces of SEGMENT_BYTES each, the last one included, so a short tail goes to its neighbour."""
    low, high = SEGMENT_BYTES
    pieces = []
    while data:
        size = rng.randint(low, high)
        if size >= len(data):
            size = len(data)
        elif len(data) - size < low:
            size = len(data) - low if len(data) - low >= low else len(data)
        pieces.append(data[:size])
        data = data[size:]
    return pieces


async def run_load(env, setting, seed, window):
    """The load under one setting: accept rate, worst request-end and early latencies up to the
    window's end, every verdict and the model's counters checked after the drain."""
    dut = env.dut
    early, scrub = SETTINGS[setting]["early"], SETTINGS[setting]["scrub"]
    # A file built at the layout width leaves words 512 and up zero, and at that width they
    # overwrite the words that exist, so the image is built at full width at both sizes
    await env.setup(data=traffic.random_image(seed))
    await env.reg_write(regs.NORM_CTRL, NORM)
    if early:
        await env.reg_write(regs.EARLY_CTRL, early)
    if scrub is not None:
        await env.reg_write(regs.SCRUB_CTRL, regs.scrub_ctrl(True, scrub))

    env.send(load_beats(env, window + 1000))
    accepted, _ = await measure_window(env, window)
    ends = list(env.scoreboard.end_latencies)
    earlies = list(env.scoreboard.early_latencies)
    await env.drain(limit=200000)

    rate = accepted / window
    worst_end = max(ends) if ends else None
    worst_early = max(earlies) if earlies else None
    label = f"{setting}, seed {seed}, {env.flows} flows"
    dut._log.info("%s: beats accepted on %.4f of %d cycles (target %.2f)", label, rate, window, ACCEPT_TARGET)
    dut._log.info("%s: worst request-end latency %s cycles over %d verdicts, worst early latency %s over %d "
                  "(target %d)", label, worst_end, len(ends), worst_early, len(earlies), LATENCY_TARGET)
    for name, values in (("request-end", ends), ("early", earlies)):
        slow = Counter(value for value in values if value >= LATENCY_TARGET - 2)
        dut._log.info("%s: %s latencies of %d cycles or more: %s", label, name, LATENCY_TARGET - 2,
                      ", ".join(f"{count} of {value}" for value, count in sorted(slow.items())) or "none")
    counters = regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED] + (EARLY_COUNTERS if early else [])
    await env.check_counters(counters)
    env.check()
    return rate, worst_end, worst_early


async def latency_case(dut, setting, window):
    started = time.time()
    size = "layout" if len(dut.s_axis_seg_tuser) - 5 == LAYOUT_FLOW_ID_WIDTH else "full"
    seed = SEEDS[size][setting]
    env = TjwEnv(dut, seed=seed)
    rate, worst_end, worst_early = await run_load(env, setting, seed, window)
    dut._log.info("%s at %s size: %.0f s", setting, size, time.time() - started)
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles"
    assert worst_end is not None and worst_end <= LATENCY_TARGET, f"worst request-end latency {worst_end} cycles"
    if SETTINGS[setting]["early"]:
        assert worst_early is not None and worst_early <= LATENCY_TARGET, \
            f"worst early latency {worst_early} cycles"


@cocotb.test()
async def test_request_end_latency(dut):
    await latency_case(dut, "plain", WINDOW)


@cocotb.test()
async def test_early_latency(dut):
    await latency_case(dut, "early", WINDOW)


@cocotb.test()
async def test_early_latency_scrub_interval_1(dut):
    await latency_case(dut, "early_scrub", WINDOW)
