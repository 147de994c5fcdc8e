"""Dense escapes, request ends on every lane and beats full of short tokens."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv

BEAT = traffic.BEAT_BYTES
SHIFTS = (0, 1, 2, 3, 4, 5, 6, 7, 13, 29, 30, 31)


def escapes(rng, count):
    """count escapes of random byte values, hex digits in random case."""
    out = bytearray()
    for _ in range(count):
        digits = b"%02x" % rng.randrange(256)
        out += b"%" + bytes(c ^ 0x20 if c >= 0x61 and rng.random() < 0.5 else c for c in digits)
    return bytes(out)


def escaped_get(pad, escape_count, rng):
    """A GET whose query is escapes only, with its decoded length."""
    request = http.get(b"/" + b"p" * pad + b"?" + escapes(rng, escape_count))
    return request, len(request) - 2 * escape_count


def escaped_post(pad, escape_count, rng):
    request = http.post(b"/" + b"p" * pad, escapes(rng, escape_count))
    return request, len(request) - 2 * escape_count


def escaped_chunked(pad, sizes, rng):
    """A chunked form body of escapes. Chunk framing is dropped, so it is taken off the length."""
    chunks = [escapes(rng, size) for size in sizes]
    request = http.chunked(b"/" + b"p" * pad, chunks)
    framing = sum(len(b"%x\r\n" % len(chunk)) + 2 for chunk in chunks) + len(b"0\r\n")
    return request, len(request) - framing - 2 * sum(sizes)


def token_ends_by_beat(stream, request_ends):
    """Token ends per 32-byte beat of a decoded stream. An end is placed in the beat holding the
    byte after the token, or in the token's own beat when a request ends right after it."""
    counts = {}
    for index in range(len(stream)):
        if http.is_delimiter(stream[index]):
            continue
        after = index + 1
        if after < len(stream) and not http.is_delimiter(stream[after]) and after not in request_ends:
            continue
        beat = index // BEAT if after in request_ends or after == len(stream) else after // BEAT
        counts[beat] = counts.get(beat, 0) + 1
    return counts


@cocotb.test()
async def test_dense_escapes(dut):
    env = TjwEnv(dut, seed=81)
    await env.setup()

    # Whole requests at every start offset
    flow = 0x800
    for shift in SHIFTS:
        for request in (escaped_get(3, 150, env.rng)[0], escaped_post(1, 170, env.rng)[0],
                        escaped_chunked(2, (40, 1, 77, 3), env.rng)[0]):
            env.send(traffic.segment_beats(flow, b"\n" * shift + request, open=True, close=True))
            flow += 1
    await env.drain()

    # One escape cut at each of its offsets, with other flows in between
    query = escapes(env.rng, 120)
    request = http.get(b"/e?" + query)
    body = escapes(env.rng, 90)
    form = http.post(b"/f", body)
    places = [(request, request.index(b"?") + 1 + 3 * index) for index in (0, 9, 10, 63, 119)]
    places += [(form, len(form) - len(body) + 3 * index) for index in (0, 31, 89)]
    flow = 0x900
    for data, escape in places:
        for offset in range(4):
            first, second = env.flow_segments(flow, data, cuts=[escape + offset], close=True)
            env.send(first)
            for segment in env.other_flows(2, exclude=range(0x800, 0xA00)):
                env.send(segment)
            env.send(second)
            flow += 1
        # The same escape in four segments
        env.send(env.flow_beats(flow, data, cuts=[escape + 1, escape + 2, escape + 3], close=True))
        flow += 1
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_ends_on_beat_boundaries(dut):
    env = TjwEnv(dut, seed=82)
    await env.setup()

    # Pad each request so that its decoded end lands on the next wanted lane
    def builder(kind):
        if kind == 0:
            count = env.rng.randint(0, 12)
            return lambda pad: escaped_get(pad, count, env.rng)
        if kind == 1:
            count = env.rng.randint(1, 20)
            return lambda pad: escaped_post(pad, count, env.rng)
        if kind == 2:
            sizes = [env.rng.randint(1, 9) for _ in range(env.rng.randint(1, 3))]
            return lambda pad: escaped_chunked(pad, sizes, env.rng)
        return lambda pad: (http.get(b"/" + b"q" * pad), len(http.get(b"/" + b"q" * pad)))

    for flow, targets in ((0xA00, list(range(BEAT + 1))), (0xA01, list(range(BEAT, -1, -1))),
                          (0xA02, [env.rng.randrange(BEAT + 1) for _ in range(40)])):
        stream = b""
        decoded = 0
        landed = set()
        for index, target in enumerate(targets):
            build = builder(index % 4)
            _, base = build(1)
            pad = 1 + (target - decoded - base) % BEAT
            request, length = build(pad)
            stream += request
            decoded += length
            assert decoded % BEAT == target % BEAT
            landed.add(decoded % BEAT)
        assert flow == 0xA02 or landed == set(range(BEAT))
        env.send(traffic.segment_beats(flow, stream, open=True, close=True))
        await env.drain()

    # Many ends per beat
    for flow, unit in ((0xA10, b"a\n\n"), (0xA11, b"GET /a\r\n\r\n"), (0xA12, b"G /%41\n\n"),
                       (0xA13, b"a\r\n\r\n\n")):
        for shift in (0, 1, 2):
            env.send(traffic.segment_beats(flow, b"\n" * shift + unit * 40, open=True, close=True))
            flow += 0x10
    mixed = b"".join(env.rng.choice((b"a\n\n", b"GET /x?%2a\n\n", b"P /\r\n\r\n", b"b c\n\n"))
                     for _ in range(120))
    env.send(traffic.segment_beats(0xA80, mixed, open=True, close=True))
    await env.drain()
    await env.check_counters()
    env.check()


def token_request(rng, body_tokens):
    """One-character tokens in the request line, query, a header and a form body."""
    path = b"/" + b"/".join(bytes([rng.choice(b"abcdefghij")]) for _ in range(rng.randint(4, 24)))
    query = b"&".join(b"%c=%c" % (rng.choice(b"klmnop"), rng.choice(b"qrstuv")) for _ in range(rng.randint(3, 12)))
    value = b",".join(bytes([rng.choice(b"wxyz")]) for _ in range(rng.randint(4, 30)))
    body = b"&".join(b"%c=%c" % (rng.choice(b"abc"), rng.choice(b"xyz")) for _ in range(body_tokens))
    head = http.request_head(b"G", path + b"?" + query, [(b"X", value), (b"Content-Length", b"%d" % len(body)),
                                                        (b"Content-Type", http.FORM)], version=b"H/1")
    return head + body


@cocotb.test()
async def test_token_dense_beats(dut):
    env = TjwEnv(dut, seed=83)
    await env.setup()
    seen = set()
    for minimum in (1, 2, 1):
        await env.reg_write(regs.MIN_TOKEN_LEN, minimum)
        base = 0xB00 + 0x100 * len(seen)
        for index in range(24):
            # Body lengths vary so that request ends fall at many lanes of the dense beats
            shift = index % 4
            requests = [token_request(env.rng, env.rng.randint(1, 40)) for _ in range(3)]
            stream = b"\n" * shift + b"".join(requests)
            ends = set()
            position = shift
            for request in requests:
                position += len(request)
                ends.add(position)
            counts = token_ends_by_beat(stream, ends)
            seen.update(counts.values())
            env.send(traffic.segment_beats(base + index, stream, open=True, close=True))

        # A beat whose 16 own token ends follow one carried in from the beat before
        for lead in range(3):
            body = b"a" * (lead + 1) + b"&a" * 80
            head = http.request_head(b"G", b"/a/b", [(b"Content-Length", b"%d" % len(body)),
                                                     (b"Content-Type", http.FORM)], version=b"H/1")
            fill = (BEAT - (len(head) + len(body)) % BEAT) % BEAT
            stream = b"\n" * fill + head + body
            counts = token_ends_by_beat(stream, {len(stream)})
            seen.update(counts.values())
            env.send(traffic.segment_beats(base + 0x40 + lead, stream, open=True, close=True))
        await env.drain()

    env.log.info("token ends per beat seen: %s", sorted(seen))
    assert {15, 16, 17} <= seen, f"token ends per beat {sorted(seen)}"
    await env.check_counters()
    env.check()
