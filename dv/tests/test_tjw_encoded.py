"""Nested percent, overlong UTF-8 and character-reference decoding at the top level."""

import codecs
import copy
import os

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv
from tjw_normalize import PercentStage, fold

BEAT = traffic.BEAT_BYTES
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases", "encoded_sequences.txt")
CHECKED_COUNTERS = regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED]
LINE_LIMIT = 8192
SECTIONS = ("uri", "query", "header", "form", "body")


def load_sequences():
    groups = {}
    with open(CASES, encoding="ascii") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            group, text = line.split(None, 1)
            groups.setdefault(group, []).append(codecs.escape_decode(text)[0])
    return groups


SEQUENCES = load_sequences()
DECODING = SEQUENCES["nested"] + SEQUENCES["entity"] + SEQUENCES["overlong"]
FAILING = SEQUENCES["failing"]
PREFIXES = SEQUENCES["prefixes"]
LONG_LINE_SEQUENCES = SEQUENCES["longline"]

# The longest undecided tails: front (second-level escape) and back (reference), with the byte
# that completes each and one that leaves it literal
FRONT_TAILS = [(b"%25%34%3", b"1", b"G"), (b"%25%32%3", b"7", b"%"), (b"%%34%3", b"1", b"z")]
BACK_TAILS = [(b"&#0000065", b";", b"5"), (b"&#x000041", b"g", b"F"), (b"&#0000039", b"x", b"0")]


# Set-up and checks

async def start(env, norm=regs.NORM_ALL, image_seed=7):
    await env.setup(image_seed=image_seed)
    await env.reg_read(regs.ID)
    await set_norm(env, norm)


async def set_norm(env, value):
    await env.reg_write(regs.NORM_CTRL, value)
    await env.reg_read(regs.NORM_CTRL)


async def finish(env, limit=100000):
    await env.drain(limit=limit)
    env.set_backpressure(0)
    await env.check_counters(CHECKED_COUNTERS)
    env.check()


def between(env, exclude):
    """A short request on another flow, to put between two segments of one."""
    flow = env.rng.randrange(env.flows)
    while flow in exclude:
        flow = env.rng.randrange(env.flows)
    return traffic.segment_beats(flow, http.get(b"/o?q=%2541&r=&#66;"), open=True, close=True)


def other_streams(env, count, exclude):
    """Short requests on count other flows, each flow's in its own list of segments."""
    flows = [flow for flow in env.rng.sample(range(env.flows), count + len(exclude)) if flow not in exclude]
    return {flow: env.flow_segments(flow, http.random_request(env.rng), close=True, low=16, high=200)
            for flow in flows[:count]}


def encoded_share(env):
    verdicts = [verdict for _, verdict in env.scoreboard.received]
    return sum(1 for verdict in verdicts if verdict.flags & regs.ENCODED), len(verdicts)


# Requests that carry a sequence

def carrier(section, text):
    """A whole request that holds text in one section."""
    if section == "uri":
        return http.get(b"/p" + text + b"/q?x=1")
    if section == "query":
        return http.get(b"/p?v=" + text + b"&w=2")
    if section == "header":
        return http.request_head(b"GET", b"/h", [(b"Host", b"example.com"), (b"X-Value", text)])
    if section == "form":
        return http.post(b"/f", b"v=" + text + b"&w=2")
    return http.post(b"/b", b"v=" + text, form=False)


def carried(section, sequence):
    """A request with ab, the sequence and cd in one section, and the sequence's offset."""
    text = b"ab" + sequence + b"cd"
    request = carrier(section, text)
    return request, request.index(text) + 2


def run_ends(prefix, turn):
    """A run cut right after prefix by a section change, a request end, a close, an abort and a
    reopen, each in a section picked by turn: (segments, ending) pairs, where each segment is
    sent with open and the last one with the ending."""
    value = b"ab" + prefix
    changes = [http.get(b"/" + value + b"?x=1"), http.get(b"/p?v=" + value),
               http.request_head(b"GET", b"/h", [(b"X-Value", value)])]
    ends = [http.post(b"/e", value, form=False) + http.get(b"/next?x=y"), http.post(b"/e", b"v=" + value),
            http.chunked(b"/k", [b"v=a", value])]
    cuts = [b"GET /p?v=" + value, b"GET /h HTTP/1.1\r\nX-Value: " + value, b"GET /" + value,
            body_head(90, True) + b"v=" + value]
    return [
        ([changes[turn % 3]], "close"),
        ([ends[turn % 3]], "close"),
        ([cuts[turn % 4]], "close"),
        ([cuts[(turn + 1) % 4]], "abort"),
        ([cuts[(turn + 2) % 4], http.get(b"/again?after=reopen")], "close"),
    ]


def long_line_request(prefix, where, rng):
    """A request whose line reaches the specification's limit right after prefix, so that the
    malformed-line cut falls inside the sequence."""
    filler = b"".join(http.random_word(rng, 3, 8) + b"/" for _ in range(LINE_LIMIT // 5))
    if where == "query":
        head = b"GET /long?v="
        room = LINE_LIMIT - len(head) - len(prefix)
        return head + filler[:room] + prefix + b"more HTTP/1.1\r\n\r\n"
    head = b"GET /h HTTP/1.1\r\n"
    name = b"X-Long: "
    room = LINE_LIMIT - len(name) - len(prefix)
    return head + name + filler[:room] + prefix + b"more\r\n\r\n"


# Every undecided tail, byte by byte

@cocotb.test()
async def test_undecided_tails(dut):
    """Each prefix of the sequences in the prefix group ends a segment, with another flow before
    the rest, and ends its run at a section change, a request end, a close, an abort and a reopen.
    A line over the limit cuts every prefix of the long-line group."""
    env = TjwEnv(dut, seed=301)
    await start(env)
    flow = 0x100
    turn = 0
    for index, sequence in enumerate(PREFIXES):
        if index == len(PREFIXES) // 2:
            env.set_backpressure(0.3, long_chance=0.005, long_cycles=(50, 300))
        for length in range(1, len(sequence) + 1):
            if length < len(sequence):
                request, offset = carried(SECTIONS[turn % len(SECTIONS)], sequence)
                cut = offset + length
                env.send(traffic.segment_beats(flow, request[:cut], open=True))
                env.send(between(env, (flow,)))
                env.send(traffic.segment_beats(flow, request[cut:], close=True))

                # The same cut by a beat end inside one segment
                sizes = [BEAT] * (cut // BEAT) + [cut % BEAT or BEAT]
                env.send(traffic.segment_beats(flow + 1, request, open=True, close=True, beat_sizes=sizes))
                flow += 2
            for segments, ending in run_ends(sequence[:length], turn):
                for number, data in enumerate(segments):
                    final = number == len(segments) - 1
                    env.send(traffic.segment_beats(flow, data, open=True, close=final and ending == "close",
                                                   abort=final and ending == "abort"))
                flow += 1
            turn += 1
        flow = 0x100 + (flow - 0x100) % 0xC00
        await env.drain()
    env.set_backpressure(0)

    # Lines over the limit, in the request line and in a header
    flows = range(0xE00, 0xE00 + sum(len(sequence) - 1 for sequence in LONG_LINE_SEQUENCES))
    flow = flows[0]
    for sequence in LONG_LINE_SEQUENCES:
        for length in range(1, len(sequence)):
            request = long_line_request(sequence[:length], ("query", "header")[flow % 2], env.rng)
            env.send(traffic.segment_beats(flow, request, open=True, close=True))
            flow += 1
    await finish(env)
    for flow in flows:
        flags = [verdict.flags for verdict in env.verdicts(flow)]
        assert flags and flags[0] & regs.MALFORMED_LINE, f"the long line of flow {flow:#x} was not cut: {flags}"
    encoded, total = encoded_share(env)
    dut._log.info("%d of %d verdicts flagged ENCODED", encoded, total)


# Sequences that fail

@cocotb.test()
async def test_sequences_left_literal(dut):
    """Sequences that must stay literal in whole or in part, whole in a section, split across
    segments at every byte and cut by a request end."""
    env = TjwEnv(dut, seed=304)
    await start(env)
    flow = 0x400
    for index, sequence in enumerate(FAILING):
        request, offset = carried(SECTIONS[index % len(SECTIONS)], sequence)
        env.send(traffic.segment_beats(flow, request, open=True, close=True))
        flow += 1
        for length in range(1, len(sequence)):
            request, offset = carried(SECTIONS[(index + length) % len(SECTIONS)], sequence)
            env.send(traffic.segment_beats(flow, request[:offset + length], open=True))
            env.send(between(env, (flow,)))
            env.send(traffic.segment_beats(flow, request[offset + length:], close=True))
            flow += 1
        env.send(traffic.segment_beats(flow, http.post(b"/e", b"v=ab" + sequence) + http.get(b"/n"),
                                       open=True, close=True))
        flow = 0x400 + (flow + 1 - 0x400) % 0x400
        if index == len(FAILING) // 2:
            env.set_backpressure(0.3)
    await finish(env)


def body_head(length, form):
    fields = [(b"Host", b"example.com"), (b"Content-Length", b"%d" % length)]
    if form:
        fields.append((b"Content-Type", http.FORM))
    return http.request_head(b"POST", b"/f", fields)


# Request heads that end holding tails, the bytes that finish the run, and the rest of the request.
# Each run that holds a tail carries no other sequence.
HELD = [
    (b"GET /r?v=ab&#6%25%3", b"35;cd ", b"HTTP/1.1\r\nHost: example.com\r\nX-Later: %2541\r\n\r\n"),
    (b"GET /r?v=&#x4%%3", b"41;x ", b"HTTP/1.1\r\nX-Later: &#66;\r\n\r\n"),
    (b"GET /h HTTP/1.1\r\nX-Value: ab&#00000", b"97;cd\r", b"\nX-Later: %%341\r\n\r\n"),
    (b"GET /h HTTP/1.1\r\nX-Value: ab%25%3", b"41cd\r", b"\nX-Other: &lt;\r\n\r\n"),
    (b"GET /u\xE0\x81", b"\x81x ", b"HTTP/1.1\r\nX-Later: \xC1\x81\r\n\r\n"),
    (b"GET /u%E0%81%", b"81x?", b"q=%2541 HTTP/1.1\r\n\r\n"),
    (body_head(7, True) + b"v=&am", b"p;", http.get(b"/later?q=%2541")),
    (body_head(8, False) + b"v=\xC0", b"\xA6lt;", http.get(b"/later?q=&#x4a;")),
    (b"GET /p?v=&#0000065", b"; ", b"HTTP/1.1\r\nX-Later: %25%34%31\r\n\r\n"),
    (b"GET /p?v=%25%32%3", b"7 ", b"HTTP/1.1\r\nX-Later: &apos;\r\n\r\n"),
]


def held_segments(flow, index):
    """The head of a request that ends holding tails, and the segment that finishes it. The run
    that held the tails ends in that segment's first beat."""
    head, closing, rest = HELD[index % len(HELD)]
    rest += http.get(b"/later?q=%2541&r=&#66;")
    first = traffic.segment_beats(flow, head, open=True)
    return first, traffic.segment_beats(flow, closing + rest, close=True, beat_sizes=[len(closing)])


@cocotb.test()
async def test_release_with_held_tails(dut):
    """A release sweep meets flows that hold tails of both kinds. Requests on the inactive image
    expire, their tails decoded ahead of the verdict; requests on the active image keep theirs."""
    env = TjwEnv(dut, seed=305)
    await start(env)
    rests = {}

    # Image 0 requests, then image 1 committed and its own requests
    for number in range(20):
        first, rests[0x500 + number] = held_segments(0x500 + number, number)
        env.send(first)
    await env.drain()
    await env.load_and_commit(1, traffic.random_image(8, env.dict_addr_width))
    for number in range(20):
        first, rests[0x600 + number] = held_segments(0x600 + number, number + 3)
        env.send(first)
    await env.drain()

    await env.release()
    await env.drain()
    expired = [verdict for _, verdict in env.scoreboard.received if verdict.flags & regs.EXPIRED]
    assert len(expired) == 20, f"{len(expired)} requests expired, 20 expected"

    # The rest of every request, with other flows between and the verdict port stalling
    env.set_backpressure(0.3, long_chance=0.005, long_cycles=(50, 300))
    flows = list(rests)
    env.rng.shuffle(flows)
    for flow in flows:
        env.send(rests[flow])
        env.send(between(env, flows))
    await env.drain()
    env.set_backpressure(0)

    # A sweep while the flows of the active image hold tails and traffic runs
    for number in range(20):
        first, rests[0x700 + number] = held_segments(0x700 + number, number + 5)
        env.send(first)
    await env.drain()
    for flow in range(0x700, 0x714):
        env.send(between(env, range(0x700, 0x714)))
        env.send(rests[flow])
    await env.release()
    await finish(env)
    for flow in range(0x600, 0x614):
        assert not any(verdict.flags & regs.TRUNCATED for verdict in env.verdicts(flow)), \
            f"flow {flow:#x} lost its request to the sweep"


# Longest tails carried from segment to segment

def filler(rng, size):
    """Letters with a delimiter every few bytes, at most eight token ends per beat."""
    data = bytearray()
    while len(data) < size:
        data += bytes(rng.choice(b"abcdefghijklmnopqrstuvwxyz") for _ in range(rng.randint(4, 9))) + b"="
    return bytes(data[:size])


def tail_piece(rng, decode):
    """A longest tail and the byte that follows it in the next segment."""
    kind = rng.randrange(3)
    if kind == 0:
        tail, good, bad = rng.choice(FRONT_TAILS)
    elif kind == 1:
        tail, good, bad = rng.choice(BACK_TAILS)
    else:
        # Both at once: the back tail waits for the byte the front tail decodes to
        tail, good, bad = rng.choice([(b"&#0000065%25%33%3", b"B", b"5"), (b"&#x00004%%3", b"1", b"G")])
    return tail, good if decode else bad


def carried_body(rng, pieces, low, high):
    """A body in pieces that each end with a longest tail, and the cut offsets after each tail."""
    body = bytearray(b"v=")
    cuts = []
    for _ in range(pieces):
        tail, follow = tail_piece(rng, rng.random() < 0.5)
        body += filler(rng, rng.randint(low, high) - len(tail)) + tail
        cuts.append(len(body))
        body += follow
    body += filler(rng, 20)
    return bytes(body), cuts


@cocotb.test()
async def test_longest_tails_every_segment(dut):
    """Segments that each hand the longest tails to the flow's next one, other flows between;
    then segments whose literal tails make the repacker stall, at full rate."""
    env = TjwEnv(dut, seed=306)
    await start(env)
    segments = {}
    for flow in range(0x200, 0x20C):
        body, cuts = carried_body(env.rng, 10, 24, 100)
        request = http.post(b"/t", body, form=flow % 2 == 0)
        offset = len(request) - len(body)
        segments[flow] = env.flow_segments(flow, request, cuts=[offset + cut for cut in cuts], close=True)
    segments.update(other_streams(env, 12, exclude=range(0x200, 0x20C)))
    env.set_backpressure(0.3, long_chance=0.003, long_cycles=(50, 300))
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()
    env.set_backpressure(0)
    await env.check_counters(CHECKED_COUNTERS)

    # Each flow alternates a segment that ends holding &#0000065 and one that opens with a digit,
    # which leaves those 9 bytes literal: 73 bytes out of 64 in, three beats from two
    flows = range(0x300, 0x306)
    rounds = 12
    bodies = {}
    for flow in flows:
        body = bytearray(b"v=")
        for _ in range(rounds):
            body += filler(env.rng, 64 - 9) + b"&#0000065" + b"5" + filler(env.rng, 63)
        bodies[flow] = bytes(body)
    heads = {flow: http.post(b"/s", bodies[flow], form=True)[:-len(bodies[flow])] for flow in flows}
    for flow in flows:
        env.send(traffic.segment_beats(flow, heads[flow] + bodies[flow][:64 - 9 + 2 + 9], open=True))
    await env.drain()
    stalled = await env.read_counter(regs.CNT_SLOW_NORMALIZER, check=False)
    beats, start_cycle = env.accepted_beats, env.cycle
    position = {flow: 64 - 9 + 2 + 9 for flow in flows}
    for _ in range(2 * rounds - 1):
        for flow in flows:
            piece = bodies[flow][position[flow]:position[flow] + 64]
            position[flow] += len(piece)
            env.send(traffic.segment_beats(flow, piece, close=position[flow] >= len(bodies[flow])))
    await env.source.wait()
    cycles = env.cycle - start_cycle
    rate = (env.accepted_beats - beats) / cycles
    await finish(env)
    stalls = await env.read_counter(regs.CNT_SLOW_NORMALIZER, check=False)
    others = [await env.read_counter(index, check=False)
              for index in range(regs.CNT_SLOW_FRAMER, regs.CNT_SLICE_WAITS + 1)]
    dut._log.info("literal longest tails: beats accepted on %.3f of %d cycles, SLOW_NORMALIZER %d "
                  "(%d before this part), counters 26 to 30 %s", rate, cycles, stalls, stalled, others)
    assert stalls > stalled, "SLOW_NORMALIZER did not count the repacker's stalls"


ESCAPE_KINDS = {
    "escapes": lambda rng: b"%%%02X" % rng.choice(b"abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ"),
    "nested escapes": lambda rng: b"%%25%02x" % rng.choice(b"abcdefghijklmnopqrstuvwxyz"),
    "references": lambda rng: b"&#%d;" % rng.choice(b"abcdefghijklmnopqrstuvwxyz"),
    "hex references": lambda rng: b"&#x%02X;" % rng.choice(b"abcdefghijklmnopqrstuvwxyz"),
    "overlong": lambda rng: bytes([0xC1, 0x80 | rng.choice(b"abcdefghijklmnopqrstuvwxyz") & 0x3F]),
}


@cocotb.test()
async def test_sequence_only_beats_full_rate(dut):
    """Bodies made wholly of escapes or wholly of references, in long segments at full rate."""
    env = TjwEnv(dut, seed=307)
    await start(env)
    for name, make in ESCAPE_KINDS.items():
        segments = {}
        for flow in range(0x380, 0x388):
            body = b"v="
            while len(body) < 1300:
                body += make(env.rng)
            segments[flow] = env.flow_segments(flow, http.post(b"/x", body), close=True, low=1460, high=1460)
        beats, offered = env.accepted_beats, env.offered_cycles
        env.send(traffic.interleave(segments, env.rng))
        await env.source.wait()
        offered = env.offered_cycles - offered
        rate = (env.accepted_beats - beats) / offered
        await env.drain()
        dut._log.info("%s only: beats accepted on %.4f of %d offered cycles", name, rate, offered)
        assert rate >= 0.99, f"{name}: beats accepted on {rate:.4f} of offered cycles"
    stalls = await env.read_counter(regs.CNT_SLOW_NORMALIZER, check=False)
    dut._log.info("SLOW_NORMALIZER %d", stalls)
    await finish(env)


# Chunk framing inside sequences

def chunked_request(chunks, form, extension=b""):
    """A chunked request and the offset of every chunk-size line."""
    fields = [(b"Host", b"example.com"), (b"Transfer-Encoding", b"chunked")]
    if form:
        fields.append((b"Content-Type", http.FORM))
    data = http.request_head(b"POST", b"/k", fields)
    lines = []
    for chunk in chunks:
        lines.append(len(data))
        data += b"%x%s\r\n" % (len(chunk), extension) + chunk + b"\r\n"
    lines.append(len(data))
    return data + b"0\r\n\r\n", lines


@cocotb.test()
async def test_chunk_lines_inside_sequences(dut):
    """Chunk-size lines at every byte inside second-level escapes, references and overlong forms,
    with segments cut inside those lines."""
    env = TjwEnv(dut, seed=308)
    await start(env)
    flow = 0x800
    for index, sequence in enumerate(PREFIXES):
        if index == len(PREFIXES) // 2:
            env.set_backpressure(0.3, long_chance=0.005, long_cycles=(50, 300))
        body = b"v=ab" + sequence + b"cd&w=" + sequence
        for cut in range(5, 4 + len(sequence)):
            if (index + cut) % 2:
                chunks = [body[:cut], body[cut:]]
            else:
                chunks = [body[:cut], body[cut:cut + 1], body[cut + 1:]]
            extension = b";ext=1" if cut % 3 == 0 else b""
            request, lines = chunked_request(chunks, form=(index + cut) % 3 != 0, extension=extension)
            cuts = [line + 1 for line in lines[1:]]
            pieces = env.flow_segments(flow, request, cuts=cuts, close=True)
            for piece in pieces:
                env.send(piece)
                env.send(between(env, (flow,)))
            flow = 0x800 + (flow + 1 - 0x800) % 0x200
    await finish(env)


# NORM_CTRL changed with requests open

def switch_run(model, flow, value, percent, later):
    """Move the flow's open run to value's percent bit, its step-3 bits, or both.

    The model takes NORM_CTRL at a run's first byte, but the hardware may decode a sequence that
    is held or in flight when the write lands under the new setting. We put the new setting into
    the run's decoder: a held second-level escape leaves as level-1 bytes, and the step-3 stage
    decides what it holds under the new bits."""
    state = model.flows.get(flow)
    decoder = state.decoder if state else None
    if decoder is None:
        return
    if later:
        decoder.step3.overlong = bool(value & regs.NORM_UTF8_OVERLONG)
        decoder.step3.entity = bool(value & regs.NORM_HTML_ENTITY)
    if not percent:
        return
    if value & regs.NORM_PCT_NESTED and decoder.level2 is None:
        decoder.level2 = PercentStage()
    elif not value & regs.NORM_PCT_NESTED and decoder.level2 is not None:
        released = bytearray()
        decoder.level2.finish(released)
        decoder.step3.decoded |= decoder.level2.decoded
        decoder.level2 = None
        out = bytearray()
        for byte in released:
            decoder.step3.push(byte, out)
        for byte in fold(out):
            model._token_byte(state, byte, state.run_section)


class NormWindow:
    """Requests open while NORM_CTRL changes may decode each sequence under either setting.

    Copies of the model are fed the same beats. Most switch the percent bit after one number of
    the flow's beats and the step-3 bits after another, counted from the window's opening, and
    move the open run along. The rest switch both at once and leave open runs alone, as the model
    itself does, for hardware that takes the setting per run. A spanning request may match any
    copy. The window opens with nothing in flight, because a copy cannot switch ahead of it.
    Requests that start after the write must match the env's own model, which took the new value
    when the write was answered."""

    def __init__(self, model, old, new, reach, skew):
        self.old = old
        self.new = new
        self.writing = True
        self.entries = []
        self.seen = {}
        base = copy.deepcopy(model)
        base.reg_write(regs.NORM_CTRL, old)
        never = reach + 1
        points = range(never + 1)
        self.copies = [(front, back, True, copy.deepcopy(base)) for front in points for back in points
                       if abs(front - back) <= skew or never in (front, back)]
        self.copies += [(point, point, False, copy.deepcopy(base)) for point in points]
        self.spanning = {(flow, state.framer.reqnum) for flow, state in model.flows.items()
                         if state.framer.open_request}

    def written(self):
        self.writing = False

    @property
    def done(self):
        return not self.writing and not self.spanning

    def setting(self, count, front, back):
        percent = self.old if count < front else self.new
        later = self.old if count < back else self.new
        return percent & regs.NORM_PCT_NESTED | later & (regs.NORM_UTF8_OVERLONG | regs.NORM_HTML_ENTITY)

    def before_beat(self, model, flow):
        state = model.flows.get(flow)
        return state.framer.starts if state else 0

    def after_beat(self, model, flow, starts, beat, verdicts):
        count = self.seen.get(flow, 0)
        self.seen[flow] = count + 1
        outcomes = {}
        for front, back, moves, shadow in self.copies:
            value = self.setting(count, front, back)
            shadow.reg_write(regs.NORM_CTRL, value)
            if moves and count in (front, back) and value != self.setting(count - 1, front, back):
                switch_run(shadow, flow, value, count == front, count == back)
            for verdict in shadow.beat(flow, *beat[:3], **beat[3]):
                outcomes.setdefault((verdict.flow, verdict.request), []).append(verdict)
        if self.writing:
            framer = model.flows[flow].framer
            started = framer.starts - starts
            for index in range(started):
                self.spanning.add((flow, (framer.next_reqnum - started + index) & 0xFFFF))
        alternates = {}
        tagged = []
        for verdict in verdicts:
            key = (verdict.flow, verdict.request)
            if key in self.spanning:
                self.spanning.discard(key)
                alternates[key] = outcomes.get(key, [])
                tagged.append((key, len(tagged)))
        return alternates, tagged

    def settle(self, model):
        """Token counts of the outcomes taken, into the model's TOKENS counter."""
        taken = 0
        for _, entry in self.entries:
            if entry.taken is not None and entry.taken is not entry.verdict:
                model.counters[regs.CNT_TOKENS] += entry.taken.tokens - entry.verdict.tokens
                taken += 1
        return taken


# Sequences of one decoding step of each kind at most, for traffic that spans a change
SINGLE = [b"%2541", b"%25%34%31", b"%%341", b"%253C", b"%252541", b"&#65;", b"&#x41;", b"&lt;", b"&#0000065",
          b"&#256;", b"\xC1\x81", b"%C1%81", b"\xE0\x81\x81", b"&#000006%2535;", b"%26%2366;"]


def single_sequence_request(rng):
    """A request in which every run holds at most one of SINGLE. The model decodes a run under one
    setting, so a run with two sequences could not follow a change that falls between them."""
    pick = lambda: rng.choice(SINGLE)
    fields = [(b"X-S%d" % number, b"ab" + pick() + b"cd") for number in range(rng.randint(2, 6))]
    target = b"/" + http.random_word(rng, 2, 6) + pick() + b"?v=" + pick() + b"x"
    if rng.random() < 0.5:
        return http.request_head(b"GET", target, fields)
    return http.post(target, b"v=" + pick() + b"&w=1", form=rng.random() < 0.5, headers=fields)


def open_window(env, old, new, reach, skew):
    window = NormWindow(env.model, old, new, reach, skew)
    env.window = window
    return window


async def write_norm(env, window, hold=0):
    """NORM_CTRL written once hold more beats went in."""
    target = env.accepted_beats + hold
    while env.accepted_beats < target:
        await env.wait_cycles(1)
    await env.reg_write(regs.NORM_CTRL, window.new)
    window.written()


async def close_window(env, window):
    await env.drain()
    assert window.done, f"requests {sorted(window.spanning)[:4]} never ended"
    env.window = None
    return window.settle(env.model)


@cocotb.test()
async def test_norm_ctrl_changes(dut):
    """NORM_CTRL written while flows hold tails, then while traffic runs, then between requests."""
    env = TjwEnv(dut, seed=310)
    await start(env)
    alternative = 0

    # Writes between two segments of flows that hold both tails, the rest of each request after
    for old, new in ((7, 0), (0, 7), (1, 6), (6, 3)):
        await set_norm(env, old)
        window = open_window(env, old, new, reach=6, skew=2)
        rests = {}
        for number in range(len(HELD)):
            flow = 0x200 + number
            first, rests[flow] = held_segments(flow, number + old)
            env.send(first)
        await env.drain()
        await write_norm(env, window)
        for flow, rest in rests.items():
            env.send(rest)
            env.send(between(env, rests))
        alternative += await close_window(env, window)
        await env.check_counters(CHECKED_COUNTERS)

    # Changes under traffic, with the verdict port stalling in the second half
    # Only bits that turn off, because a sequence that straddles the write under a bit that turns
    # on may be held by the hardware but was already let go by every copy
    for turn, (old, new) in enumerate(((7, 0), (6, 2))):
        if turn == 1:
            env.set_backpressure(0.3)
        await set_norm(env, old)
        segments = {}
        for flow in range(0x300, 0x306):
            stream = b"".join(single_sequence_request(env.rng) for _ in range(3))
            segments[flow] = env.flow_segments(flow, stream, close=True, low=16, high=90)
        window = open_window(env, old, new, reach=10, skew=2)
        env.send(traffic.interleave(segments, env.rng))
        await write_norm(env, window, hold=8)
        alternative += await close_window(env, window)
        await env.check_counters(CHECKED_COUNTERS)
    env.set_backpressure(0)

    # Exact results after a change between requests
    for norm in (7, 0, 5):
        await random_run(env, norm, range(0x400, 0x408), 2)
    dut._log.info("%d spanning requests took an outcome other than the env model's", alternative)
    await finish(env)


# Random encoded traffic

def overlong(value, size):
    if size == 2:
        return bytes([0xC0 | value >> 6, 0x80 | value & 0x3F])
    if size == 3:
        return bytes([0xE0, 0x80 | value >> 6, 0x80 | value & 0x3F])
    return bytes([0xF0, 0x80, 0x80 | value >> 6, 0x80 | value & 0x3F])


NAMED = {ord("<"): b"&lt;", ord(">"): b"&gt;", ord("&"): b"&amp;", ord('"'): b"&quot;", ord("'"): b"&apos;"}


def encode_byte(rng, value):
    """One byte written plainly or in one of the encodings, some of them broken."""
    roll = rng.random()
    if roll < 0.55:
        return bytes([value])
    if roll < 0.63:
        return (b"%%%02X" if rng.random() < 0.5 else b"%%%02x") % value
    if roll < 0.71:
        pattern = rng.choice([b"%%25%02X", b"%%25%%3%X%%3%X", b"%%%%3%X%%3%X", b"%%25%X%%3%X", b"%%2%%35%02X"])
        if pattern.count(b"%X") == 2:
            return pattern % (value >> 4, value & 15)
        return pattern % value
    if roll < 0.78:
        digits = b"%d" % value
        return b"&#" + b"0" * rng.randint(0, 7 - len(digits)) + digits + rng.choice([b";", b";", b""])
    if roll < 0.84:
        digits = (b"%x" if rng.random() < 0.5 else b"%X") % value
        marker = rng.choice((b"x", b"X"))
        return b"&#" + marker + b"0" * rng.randint(0, 6 - len(digits)) + digits + b";"
    if roll < 0.9 and value < 0x80:
        raw = overlong(value, rng.choice((2, 3, 4)))
        if rng.random() < 0.3:
            return b"".join(b"%%%02X" % byte for byte in raw)
        return raw
    if roll < 0.93 and value in NAMED:
        return NAMED[value]
    if roll < 0.97:
        return rng.choice(FAILING)
    return rng.choice(DECODING)


def encoded(rng, text):
    return b"".join(encode_byte(rng, value) for value in text)


ATTACK_TEXT = [b"<script>alert(1)</script>", b"' or '1'='1", b"../../etc/passwd", b"union select name from users",
               b"*)(uid=*))(|(uid=*", b";cat /etc/hostname", b"<!--#exec cmd=\"id\"-->", b"//user[name/text()='a']"]


def encoded_request(rng):
    """A random request with encoded bytes in its target, a header and its body."""
    text = lambda: rng.choice(ATTACK_TEXT) if rng.random() < 0.3 else http.random_word(rng, 2, 9)
    path = b"/" + b"/".join(encoded(rng, http.random_word(rng, 2, 8)) for _ in range(rng.randint(1, 3)))
    query = b"&".join(encoded(rng, http.random_word(rng, 1, 6)) + b"=" + encoded(rng, text())
                      for _ in range(rng.randint(0, 3)))
    target = (path + b"?" + query if query else path).replace(b" ", b"+")
    headers = [(b"Host", b"www.example.com"), (b"X-Data", encoded(rng, text()))]
    body = b"&".join(encoded(rng, http.random_word(rng, 1, 6)) + b"=" + encoded(rng, text()).replace(b" ", b"+")
                     for _ in range(rng.randint(1, 4)))
    body = body.replace(b"\r", b"").replace(b"\n", b"")
    headers[1] = (b"X-Data", headers[1][1].replace(b"\r", b"").replace(b"\n", b""))
    roll = rng.random()
    if roll < 0.35:
        return http.request_head(b"GET", target, headers)
    if roll < 0.7:
        return http.post(target, body, form=rng.random() < 0.7, headers=headers)
    pieces = []
    position = 0
    while position < len(body):
        size = rng.randint(1, 24)
        pieces.append(body[position:position + size])
        position += size
    return http.chunked(target, pieces, form=rng.random() < 0.7, headers=headers)


async def random_run(env, norm, flows, requests):
    await set_norm(env, norm)
    segments = {}
    for flow in flows:
        stream = b"".join(encoded_request(env.rng) if env.rng.random() < 0.8
                          else http.nasty_request(env.rng, encoded=True) for _ in range(requests))
        segments[flow] = env.flow_segments(flow, stream, close=True, low=8, high=300, holes=0.2)
    env.send(traffic.interleave(segments, env.rng, repeat=0.2))
    await env.drain(limit=200000)


@cocotb.test()
async def test_random_at_every_setting(dut):
    """Random encoded traffic at each NORM_CTRL setting in turn, changed between requests."""
    env = TjwEnv(dut, seed=309)
    await start(env, norm=0)
    for norm in range(8):
        env.set_backpressure(0.3 if norm % 2 else 0.0, long_chance=0.002 if norm % 2 else 0.0,
                             long_cycles=(50, 300))
        flows = env.rng.sample(range(env.flows), 12)
        before = len(env.scoreboard.received)
        await random_run(env, norm, flows, 2)
        await env.check_counters(CHECKED_COUNTERS)
        seen = [verdict for _, verdict in env.scoreboard.received[before:]]
        encoded_count = sum(1 for verdict in seen if verdict.flags & regs.ENCODED)
        dut._log.info("NORM_CTRL %d: %d verdicts, %d ENCODED", norm, len(seen), encoded_count)
        assert (encoded_count > 0) == (norm != 0), f"NORM_CTRL {norm}: {encoded_count} verdicts ENCODED"
    await finish(env)
