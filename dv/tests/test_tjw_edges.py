"""Boundary cases of the normalized stream and of the level encoders."""

import urllib.parse

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv
from tjw_framing import DROP, FByte, FlowFramer

BEAT = traffic.BEAT_BYTES


def normalized_ends(stream, plus_sections=()):
    """Decoded length of a segment's requests up to each request end, and the decoded bytes.

    We frame with the model's framer, drop DROP bytes, and decode every run of one section with
    urllib.parse.unquote_to_bytes, which the specification names as the reference."""
    framer = FlowFramer()
    items = framer.feed(stream, 0)
    ends = []
    decoded = bytearray()
    run = bytearray()
    run_section = None

    def flush():
        decoded.extend(urllib.parse.unquote_to_bytes(bytes(run)) if run else b"")
        run.clear()

    for item in items:
        if not isinstance(item, FByte):
            flush()
            run_section = None
            ends.append(len(decoded))
            continue
        if item.section == DROP:
            continue
        if item.section != run_section:
            flush()
            run_section = item.section
        run.append(0x20 if item.plus and item.value == 0x2B else item.value)
    flush()
    return ends, bytes(decoded)


def padded(build, target, minimum=0, limit=400):
    """The first request build(pad) whose decoded length is target modulo a beat and at least
    minimum."""
    for pad in range(1, limit):
        request = build(pad)
        ends, _ = normalized_ends(request)
        if len(ends) == 1 and ends[0] % BEAT == target % BEAT and ends[0] >= minimum:
            return request
    raise AssertionError("no padding reaches the target lane")


def body_request(pad, body):
    return http.post(b"/" + b"b" * pad, body)


def escape_run(count, start=0x41):
    return b"".join(b"%%%02X" % (start + index % 26) for index in range(count))


# Images for the level encoders

def pattern_word(vector_levels):
    """A 72-bit word with the given levels set, as {vector: [levels]}."""
    word = 0
    for vector, levels in vector_levels.items():
        for level in levels:
            word |= 1 << (8 * vector + level)
    return word


def neighbour_words():
    """Words in which a vector and level 0 of the vector after it are both set, and words in
    which a vector is empty while the next one holds level 0."""
    words = []
    for top in range(1, 8):
        words.append(pattern_word({vector: [top, 0] if vector else [top] for vector in range(9)}))
        words.append(pattern_word({vector: [top] for vector in range(9)} | {8: [0]}))
    for empty in range(8):
        levels = {vector: [5] for vector in range(9) if vector != empty}
        levels[empty + 1] = [0]
        words.append(pattern_word(levels))
    words.append(pattern_word({vector: [0] for vector in range(0, 9, 2)}))
    words.append(pattern_word({vector: [7, 0] for vector in range(9)}))
    return words


def neighbour_image(dict_addr_width):
    """Partition 0 cycles through the neighbour words; partitions 1 and 2 are all ones, so the
    ANDed word of a token is its partition 0 word."""
    words = neighbour_words()
    image = bytearray(regs.IMAGE_BYTES)
    for index in range(regs.PARTITION_STRIDE // 16):
        for partition in range(3):
            word = words[index % len(words)] if partition == 0 else (1 << 72) - 1
            offset = partition * regs.PARTITION_STRIDE + 16 * index
            image[offset:offset + 16] = traffic.word_bytes(word)
    # Every level of every vector scores differently
    for vector in range(9):
        offset = regs.CODEBOOK_OFFSET + 8 * vector
        image[offset:offset + 8] = bytes(3 + 29 * level + vector for level in range(8))
    return bytes(image)


@cocotb.test()
async def test_levels_next_vector(dut):
    """Tokens whose word holds a vector and level 0 of the next vector, or an empty vector before
    a set one."""
    env = TjwEnv(dut, seed=91)
    await env.start()
    await env.load_and_commit(0, neighbour_image(env.dict_addr_width))
    for flow in range(0xC00, 0xC10):
        words = b"&".join(http.random_word(env.rng, 1, 9) for _ in range(40))
        env.send(env.flow_beats(flow, http.post(b"/l", words), close=True))
    await env.drain()
    await env.check_counters()
    env.check()
    assert any(verdict.scores != [0] * 8 for _, verdict in env.scoreboard.received), "no token scored"


@cocotb.test()
async def test_request_end_on_last_lane(dut):
    """A request ends right after the last byte of a normalized beat, on a token byte and on a
    separator, alone and followed by more bytes of the segment or another flow."""
    env = TjwEnv(dut, seed=92)
    await env.setup()
    builders = [
        lambda pad: body_request(pad, b"k=v&name=" + b"w" * 5),
        lambda pad: body_request(pad, b"q=" + escape_run(7) + b"x"),
        lambda pad: body_request(pad, b"a=%41%42%43"),
        lambda pad: http.chunked(b"/" + b"c" * pad, [b"x=1", b"23", b"yz"]),
        lambda pad: http.get(b"/" + b"g" * pad + b"?a=b"),
        # One-character tokens, so that the last beat holds 15 to 17 ends, the last one on lane 32
        lambda pad: body_request(pad, b"&a" * 40),
        lambda pad: body_request(pad, b"&a" * 17),
    ]
    for before in (b"&", b"a"):
        for last_beat in (b"a&" * 15 + b"aa", b"&a" * 16, b"aa" + b"&a" * 15, b"a&" * 14 + b"aaaa"):
            builders.append(lambda pad, body=b"a&" * 20 + before + last_beat: body_request(pad, body))
    flow = 0xD00
    for build in builders:
        for beats in (1, 2, 3):
            request = padded(build, 0, BEAT * beats)
            # Alone, then followed by another request of the flow, then by another flow
            env.send(traffic.segment_beats(flow, request, open=True))
            env.send(traffic.segment_beats(flow + 1, request + http.get(b"/next?x=y"), open=True, close=True))
            env.send(traffic.segment_beats(flow + 2, request, open=True, close=True))
            env.send(traffic.segment_beats(flow + 3, http.get(b"/other"), open=True, close=True))
            flow += 4
    await env.drain()

    # Close and abort in the middle of a token that fills a beat
    for beats in (1, 2):
        for ending in ("close", "abort"):
            start = b"GET /" + b"t" * (BEAT * beats - 5)
            env.send(traffic.segment_beats(flow, start, open=True, close=ending == "close",
                                           abort=ending == "abort"))
            start = http.post(b"/p", b"x" * 200)[:BEAT * (beats + 2)]
            env.send(traffic.segment_beats(flow + 1, start, open=True, close=ending == "close",
                                           abort=ending == "abort"))
            flow += 2
    await env.drain()

    # Many requests in one segment, each ending on the last lane
    stream = b""
    for index in range(12):
        build = builders[index % len(builders)]
        stream += padded(build, 0)
    ends, _ = normalized_ends(stream)
    assert all(end % BEAT == 0 for end in ends), ends
    env.send(traffic.segment_beats(flow, stream, open=True, close=True))
    env.send(traffic.segment_beats(flow + 1, stream, open=True, close=True, rng=env.rng, holes=0.5))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_escape_only_beats(dut):
    """Beats that hold nothing but escapes, at every alignment, with request ends after them."""
    env = TjwEnv(dut, seed=93)
    await env.setup()
    flow = 0xE00
    for shift in range(BEAT):
        for count in (11, 21, 32, 43):
            query = escape_run(count, 0x41 + shift % 20)
            request = http.get(b"/" + b"e" * (shift + 1) + b"?" + query)
            body = http.post(b"/" + b"f" * (shift + 1), escape_run(count, 0x61))
            env.send(traffic.segment_beats(flow, request + body, open=True, close=True))
            flow += 1
        await env.drain()

    # Escapes split over segments at every offset, with lower-case digits and bad escapes
    lower = b"".join(b"%%%02x" % (0x61 + index % 26) for index in range(40))
    for shift in range(6):
        request = http.get(b"/" + b"s" * shift + b"?q=" + lower + b"%4" + escape_run(11) + b"%zz")
        cuts = list(range(20 + shift, len(request), 37))
        env.send(env.flow_beats(flow, request, cuts=cuts, close=True))
        flow += 1
    await env.drain()
    await env.check_counters()
    env.check()


def drop_heavy_request(rng, chunks, extension):
    """A chunked request whose chunk-size lines are long and whose chunks are short, so that
    several input beats leave only a few bytes."""
    body = b""
    for _ in range(chunks):
        data = bytes(rng.choice(b"abc&=%+") for _ in range(rng.randint(1, 3)))
        data = data.replace(b"%", b"%41")
        body += b"%x;%s\r\n%s\r\n" % (len(data), b"e" * rng.randint(extension // 2, extension), data)
    body += b"0\r\n\r\n"
    head = http.request_head(b"POST", b"/d", [(b"Transfer-Encoding", b"chunked"),
                                              (b"Content-Type", http.FORM)])
    return head + body


@cocotb.test()
async def test_removed_bytes_before_ends(dut):
    """Several input beats of DROP bytes and escapes collapse into one output beat before a
    request end."""
    env = TjwEnv(dut, seed=94)
    await env.setup()
    flow = 0xF00
    for extension in (20, 40, 90, 200):
        for chunks in (1, 3, 8):
            stream = b"".join(drop_heavy_request(env.rng, chunks, extension) for _ in range(3))
            escapes = http.get(b"/x?" + escape_run(60)) + http.post(b"/y", escape_run(50, 0x61))
            env.send(traffic.segment_beats(flow, stream + escapes + stream, open=True, close=True))
            env.send(traffic.segment_beats(flow + 1, escapes + stream, open=True, close=True,
                                           rng=env.rng, holes=0.4))
            flow += 2
    await env.drain()

    # The same with the verdict port stalling, so that the pipeline backs up
    env.set_backpressure(0.5, long_chance=0.01, long_cycles=(50, 300))
    segments = {}
    for index in range(24):
        requests = [drop_heavy_request(env.rng, env.rng.randint(1, 6), env.rng.choice((30, 120)))
                    for _ in range(env.rng.randint(1, 3))]
        requests.append(http.get(b"/z?" + escape_run(env.rng.randint(10, 40))))
        env.rng.shuffle(requests)
        segments[0xF80 + index] = env.flow_segments(0xF80 + index, b"".join(requests), close=True,
                                                    low=40, high=400)
    env.send(traffic.interleave(segments, env.rng, repeat=0.5))
    await env.drain()
    env.set_backpressure(0)
    await env.check_counters()
    env.check()
