"""Term bigrams at the top level."""

import codecs
import os

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv
from tjw_model import Model, request_terms

BEAT = traffic.BEAT_BYTES
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases", "bigram_texts.txt")
CHECKED_COUNTERS = sorted(set(regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED, regs.CNT_FLAG_EARLY,
                                                     regs.CNT_EARLY_ENDED]))
QUERY_BODY = regs.SECTION_QUERY | regs.SECTION_BODY

# Score per term of each class with the uniform image: every word hits every vector at level 7
WEIGHTS = [6, 4, 9, 3, 5, 2, 7, 1]


def load_texts():
    texts = []
    with open(CASES, encoding="ascii") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            kind, text = line.split(None, 1)
            texts.append((kind, codecs.escape_decode(text)[0]))
    return texts


TEXTS = load_texts()


def carrier(kind, text):
    """A whole request that holds text where its kind says."""
    if kind == "query":
        return http.get(b"/q?" + text)
    if kind == "form":
        return http.post(b"/f", text)
    if kind == "header":
        name, value = text.split(b" ", 1)
        return http.request_head(b"GET", b"/h", [(b"Host", b"example.com"), (name, value)])
    if kind == "path":
        return http.get(text + b"?k=v")
    return http.chunked(b"/c", text.split(b"|"))


def case_requests():
    return [carrier(kind, text) for kind, text in TEXTS]


def form_head(length):
    return (b"POST /f HTTP/1.1\r\nContent-Length: %d\r\n"
            b"Content-Type: application/x-www-form-urlencoded\r\n\r\n" % length)


def pairs_of(terms):
    return [term for term in terms if isinstance(term, tuple)]


def term_counts(data, option, norm=0):
    """(tokens, bigrams) of one request under the reset registers and an image's option word."""
    terms = request_terms(data, norm_ctrl=norm, option_word=option)
    pairs = pairs_of(terms)
    return len(terms) - len(pairs), pairs


def uniform(env, option):
    codebook = [[1] * 8] + [[weight] * 8 for weight in WEIGHTS]
    return traffic.with_options(traffic.uniform_image((1 << 72) - 1, codebook, env.dict_addr_width), option)


def uniform_scores(terms):
    return [terms * weight for weight in WEIGHTS]


def segment(flow, data, **options):
    return traffic.segment_beats(flow, data, **options)


async def bigram_count(env):
    return await env.read_counter(regs.CNT_BIGRAMS)


async def quiet(env):
    """Every beat taken and every verdict out, and the last requests framed."""
    await env.drain()
    await env.wait_cycles(64)


async def finish(env, limit=200000):
    await env.drain(limit=limit)
    env.set_backpressure(0)
    env.set_input_gaps(0)
    env.scoreboard.parking = False
    await env.check_counters(CHECKED_COUNTERS)
    for address in (regs.DICT_REFCOUNT0, regs.DICT_REFCOUNT1, regs.DICT_ACTIVE, regs.IRQ_STATUS):
        await env.reg_read(address)
    env.check()


def wrong_scores(env, flow, expected):
    """Verdicts of a flow that differ from (tokens, terms, flags) triples of the uniform image."""
    seen = [(verdict.tokens, verdict.scores, verdict.flags) for verdict in env.verdicts(flow)]
    wanted = [(tokens, uniform_scores(terms), flags) for tokens, terms, flags in expected]
    return [] if seen == wanted else [f"flow {flow:#x}: seen {seen}, expected {wanted}"]


# Dense form bodies

def dense_body(rng, length):
    """A form body of runs of short tokens: runs of 3-byte tokens put 16 lookups in any full beat,
    runs of 2-byte tokens 20 or 22, and mixed runs with 1-byte tokens fall between."""
    out = bytearray()
    while len(out) < length:
        kind = rng.choice(("three", "two", "mixed", "mixed"))
        for _ in range(rng.randint(4, 16)):
            if kind == "three":
                size = 3
            elif kind == "two":
                size = 2
            else:
                size = rng.choice((1, 2, 2, 3))
            out += bytes(rng.choice(b"abcdefghijklmnopqrstuvwxyz0123456789") for _ in range(size))
            out += rng.choice((b"&", b"=", b"+"))
    body = bytes(out[:length])
    return body.rstrip(b"&=+") + b"z"


def lookup_positions(body, minimum=2):
    """Byte offset in the body of each lookup: where a token ends (its delimiter, or the body's
    last byte) and, for a paired token, its bigram too."""
    positions = []
    previous = None
    start = 0
    for index in range(len(body) + 1):
        if index < len(body) and body[index] not in b"&=+":
            continue
        length = index - start
        if length:
            where = min(index, len(body) - 1)
            positions.append(where)
            if length >= minimum and previous is not None and previous >= minimum:
                positions.append(where)
            previous = length
        start = index + 1
    return positions


def beat_lookups(segments, bodies):
    """Lookups in each beat that lies wholly inside a body, from the flow's segments."""
    ranges = []
    offset = 0
    for beats in segments:
        for beat in beats:
            ranges.append((offset, offset + len(beat.data)))
            offset += len(beat.data)
    counts = []
    for body_start, body in bodies:
        positions = [body_start + position for position in lookup_positions(body)]
        for low, high in ranges:
            if body_start <= low and high <= body_start + len(body) and high - low == BEAT:
                counts.append(sum(1 for position in positions if low <= position < high))
    return counts


# Option word

@cocotb.test()
async def test_option_minimum_length(dut):
    """Bigram minimum lengths of 0, 1 and 2 in the option word all pair no one-character token,
    so the same traffic gives the same verdicts under each."""
    env = TjwEnv(dut, seed=501)
    await env.start()
    words = traffic.random_image(51, env.dict_addr_width)
    requests = case_requests()
    stream = b"".join(requests)
    results = []
    for number, (image, minimum, full) in enumerate([(0, 0, True), (1, 1, True), (0, 2, False)]):
        option = traffic.option_word(regs.SECTION_ALL, minimum, ignored=0 if full else (1 << 48) - 1)
        if full:
            await env.load_image(image, traffic.with_options(words, option))
        else:
            await env.write_options(image, option)
        await env.commit(image)
        before = await bigram_count(env)
        flow = 0x40 + number
        env.send(env.flow_beats(flow, stream, close=True, low=20, high=300))
        await quiet(env)
        counted = await bigram_count(env) - before
        pairs = [pair for request in requests for pair in pairs_of(request_terms(request, option_word=option))]
        assert pairs and counted == len(pairs), f"minimum {minimum}: {counted} bigrams, {len(pairs)} expected"
        short = [pair for pair in pairs if min(len(pair[0]), len(pair[1])) < 2]
        assert not short, f"minimum {minimum}: one-character tokens paired in the model: {short}"
        results.append([(verdict.cls, verdict.tokens, verdict.flags, verdict.scores)
                        for verdict in env.verdicts(flow)])
    await finish(env)
    assert results[0] == results[1] == results[2], "the verdicts depend on a minimum length below 2"


@cocotb.test()
async def test_release_13_reload(dut):
    """A bigram image in slot 0, a commit away to slot 1, then slot 0 reloaded from a file that
    stops at 0x18047 and committed: the first burst clears the option word, so the verdicts are
    those of the file alone. Slot 1 gets its option word before its first commit and then a file
    without one, which leaves the option word in place."""
    env = TjwEnv(dut, seed=502)
    await env.start()
    option_0 = traffic.option_word(QUERY_BODY | regs.SECTION_HDR, 2)
    option_1 = traffic.option_word(regs.SECTION_ALL, 3)
    stream = b"".join(case_requests())

    async def run(flow):
        before = await bigram_count(env)
        env.send(env.flow_beats(flow, stream, close=True, low=24, high=400))
        await quiet(env)
        return await bigram_count(env) - before

    await env.load_and_commit(0, traffic.random_image(52, env.dict_addr_width, option_word=option_0))
    assert await env.write_options(0, 0) == regs.SLVERR
    assert await run(0x10) > 0, "no bigram under the first image, or a refused burst cleared its options"

    await env.write_options(1, option_1)
    await env.load_image(1, traffic.random_image(53, env.dict_addr_width))
    await env.commit(1)
    assert await run(0x11) > 0, "the option word written before the first commit was lost"

    old_format = traffic.random_image(54, env.dict_addr_width)
    assert len(old_format) == regs.IMAGE_BYTES
    await env.load_image(0, old_format)
    await env.commit(0)
    flow = 0x12
    assert await run(flow) == 0, "bigrams after a release 1.3 file was loaded over a bigram image"

    reference = Model(flow_id_width=env.flow_id_width, dict_addr_width=env.dict_addr_width)
    reference.load_image(0, old_format)
    reference.reg_write(regs.DICT_COMMIT, 0)
    expected = [(verdict.cls, verdict.tokens, verdict.flags, verdict.scores)
                for verdict in reference.beat(flow, stream, True, True, open=True, close=True)]
    seen = [(verdict.cls, verdict.tokens, verdict.flags, verdict.scores) for verdict in env.verdicts(flow)]
    await finish(env)
    assert seen == expected, "the reloaded image does not score as the release 1.3 file alone"


# Lookups per beat

@cocotb.test()
async def test_dense_lookup_beats(dut):
    """Form bodies of 1 to 3 byte tokens, so that full beats carry 16 lookups and 17 to 22 (the
    most that 32 bytes can make), pipelined and cut into segments at random bytes, with checks on
    and other flows between: request ends and checks fall between tokens and their pairs."""
    env = TjwEnv(dut, seed=503)
    option = traffic.option_word(regs.SECTION_ALL, 2)
    await env.setup(data=traffic.random_image(55, env.dict_addr_width, option_word=option))
    await env.reg_write(regs.EARLY_CTRL, 0x54)
    for cls in range(8):
        await env.reg_write(regs.thresh(cls), 200000)
    rng = env.rng
    flows = rng.sample(range(env.flows), 12)
    per_beat = []
    streams = {}
    for flow in flows:
        data = b""
        bodies = []
        for _ in range(3):
            body = dense_body(rng, rng.randint(100, 320))
            head = form_head(len(body))
            bodies.append((len(data) + len(head), body))
            data += head + body
        segments = env.flow_segments(flow, data, close=True, low=20, high=200)
        per_beat += beat_lookups(segments, bodies)
        streams[flow] = segments
    env.set_backpressure(0.1)
    env.send(traffic.interleave(streams, rng, repeat=0.3))
    await finish(env)

    # Beats of more than eight lookups need a second lane group, a full-rate exception
    slow = 0
    for index in (regs.CNT_SLOW_TOKENIZER, regs.CNT_SLOW_LANES):
        slow += await env.read_counter(index, check=False)
    assert slow, "beats of 16 and more lookups took no extra tokenizer or lane scheduler cycle"
    early = sum(1 for _, verdict in env.scoreboard.received if verdict.flags & regs.EARLY)
    dut._log.info("%d early of %d verdicts; lookups in full body beats: %s", early,
                  len(env.scoreboard.received), sorted(set(per_beat)))
    assert 16 in per_beat, "no full beat with exactly 16 lookups"
    assert any(17 <= count <= 32 for count in per_beat), "no full beat with 17 or more lookups"


# Pairs across boundaries, with the uniform image

@cocotb.test()
async def test_pairs_across_boundaries(dut):
    """The specification's examples with the option word 0x0214 on the uniform image, where every
    term adds its class weight, so the scores count tokens and bigrams: a pair across beats,
    across segments with other flows between, across a check, across held normalizer tails and
    across chunk framing."""
    env = TjwEnv(dut, seed=504)
    option = 0x0214
    await env.setup(data=uniform(env, option))
    wrong = []

    # Across beats: the beat ends at every byte
    request = b"GET /a?id=1+union+select+pass HTTP/1.1\r\n\r\n"
    tokens, pairs = term_counts(request, option)
    assert (tokens, pairs) == (9, [(b"union", b"select"), (b"select", b"pass")]), (tokens, pairs)
    before = await bigram_count(env)
    flows = range(0x100, 0x100 + len(request) - 1)
    for flow, cut in zip(flows, range(1, len(request))):
        sizes = [cut] if cut <= BEAT else [BEAT, cut - BEAT]
        env.send(segment(flow, request, open=True, close=True, beat_sizes=sizes))
    await quiet(env)
    assert await bigram_count(env) - before == 2 * len(flows)
    for flow in flows:
        wrong += wrong_scores(env, flow, [(9, 11, 0)])

    # Across segments, with other flows between
    body = b"user=admin&pwd=secret"
    request = form_head(len(body)) + body
    tokens, pairs = term_counts(request, option)
    assert pairs == [(b"user", b"admin"), (b"admin", b"pwd"), (b"pwd", b"secret")], pairs
    cut = request.index(b"adm") + 3
    flow = 0x200
    env.send(segment(flow, request[:cut], open=True))
    for piece in env.other_flows(3, exclude=range(0x100, 0x500)):
        env.send(piece)
    env.send(segment(flow, request[cut:], close=True))
    await quiet(env)
    wrong += wrong_scores(env, flow, [(tokens, tokens + 3, 0)])

    # Across a check that fires: the pair after it counts at the end, which sends nothing
    await env.reg_write(regs.EARLY_CTRL, regs.early_class(2))
    body = b"user=admin&pwd=secret"
    request = form_head(len(body)) + body
    cut = request.index(b"pwd")
    first_tokens, first_pairs = term_counts(request[:cut], option)
    assert first_pairs == [(b"user", b"admin")], first_pairs
    before = await bigram_count(env)
    flow = 0x201
    env.send(segment(flow, request[:cut], open=True))
    env.send(segment(flow, request[cut:], close=True))
    await quiet(env)
    assert await bigram_count(env) - before == 3
    wrong += wrong_scores(env, flow, [(first_tokens, first_tokens + 1, regs.EARLY)])

    # Across a check that does not fire: class 3 never wins, so the end counts all three
    await env.reg_write(regs.EARLY_CTRL, regs.early_class(3))
    flow = 0x202
    env.send(segment(flow, request[:cut], open=True))
    env.send(segment(flow, request[cut:], close=True))
    await quiet(env)
    tokens, _ = term_counts(request, option)
    wrong += wrong_scores(env, flow, [(tokens, tokens + 3, 0)])

    # Across held normalizer tails, with the check on and off
    await env.reg_write(regs.NORM_CTRL, regs.NORM_ALL)
    held = [(b"GET /a?q=union%2", b"0select+pass HTTP/1.1\r\n\r\n", 0),
            (b"GET /a?q=union%25%3", b"2%30select+pass HTTP/1.1\r\n\r\n", regs.ENCODED),
            (b"a=union&", b"amp;select+pass", regs.ENCODED)]
    flow = 0x300
    for early in (0, regs.early_class(2)):
        await env.reg_write(regs.EARLY_CTRL, early)
        for first, second, flags in held:
            if first.startswith(b"a="):
                head = form_head(len(first + second))
                first, second = head + first, second
            request = first + second
            tokens, pairs = term_counts(request, option, norm=regs.NORM_ALL)
            assert pairs[-2:] == [(b"union", b"select"), (b"select", b"pass")], pairs
            before = await bigram_count(env)
            env.send(segment(flow, first, open=True))
            env.send(between_segments(env, flow))
            env.send(segment(flow, second, close=True))
            await quiet(env)
            assert await bigram_count(env) - before == len(pairs) + 1
            if not early:
                wrong += wrong_scores(env, flow, [(tokens, tokens + len(pairs), flags)])
            flow += 1
    await env.reg_write(regs.EARLY_CTRL, 0)
    await env.reg_write(regs.NORM_CTRL, 0)

    # Across chunk framing, cut into segments inside and around the chunk lines
    chunked = [[b"union", b" select"], [b"a=uni", b"on+sel", b"ect+pass"]]
    flow = 0x400
    for chunks in chunked:
        request = http.chunked(b"/c", chunks)
        tokens, pairs = term_counts(request, option)
        assert (b"union", b"select") in pairs, pairs
        start = request.index(b"\r\n\r\n") + 4
        for cut in range(start, start + 16):
            env.send(segment(flow, request[:cut], open=True))
            env.send(segment(flow, request[cut:], close=True))
            wanted = [(tokens, tokens + len(pairs), 0)]
            await quiet(env)
            wrong += wrong_scores(env, flow, wanted)
            flow += 1
    await finish(env)
    assert not wrong, "; ".join(wrong[:4])


def between_segments(env, flow):
    """A short request of another flow, in one segment."""
    other = (flow + env.flows // 2) % env.flows
    return segment(other, http.get(b"/o?union+select"), open=True, close=True)


# Chain breaks

@cocotb.test()
async def test_chain_breaks(dut):
    """The chain broken by a SEP byte, a section change, a request end (two pipelined requests and
    a third's start in one beat) and a short kept token; a token too short to be kept, which
    breaks nothing; a close and an abort with B open; a release sweep that ends a request in the
    middle of its chain."""
    env = TjwEnv(dut, seed=505)
    await env.start()
    option_0 = traffic.option_word(regs.SECTION_ALL, 2)
    option_1 = traffic.option_word(QUERY_BODY, 3)

    # No image yet: NO_DICT requests form no bigrams
    env.send(segment(0x08, http.get(b"/?q=union+select+pass"), open=True, close=True))
    await quiet(env)
    assert [verdict.flags for verdict in env.verdicts(0x08)] == [regs.NO_DICT]
    assert await bigram_count(env) == 0
    await env.load_image(1, traffic.random_image(57, env.dict_addr_width, option_word=option_1))
    await env.load_and_commit(0, traffic.random_image(56, env.dict_addr_width, option_word=option_0))

    async def counted(flow, pieces, expected=None, pause=False):
        before = await bigram_count(env)
        for piece in pieces:
            env.send(piece)
        await quiet(env)
        seen = await bigram_count(env) - before
        if expected is not None:
            assert seen == expected, f"flow {flow:#x}: {seen} bigrams, {expected} expected"
        return seen

    # A SEP byte: between the request line and a header, and a stray CR in a header
    request = b"GET /x?a=select HTTP/1.1\r\nHost: union\r\nX-A: union\rselect\r\n\r\n"
    pairs = pairs_of(request_terms(request, option_word=option_0))
    assert pairs == [(b"http", b"1.1"), (b"host", b"union"), (b"x-a", b"union")], pairs
    await counted(0x10, [segment(0x10, request, open=True, close=True)], 3)

    # A section change: the chunked body's last token and the trailer
    request = http.chunked(b"/k", [b"ab=cd+union"], trailers=[(b"select", b"pass")])
    pairs = pairs_of(request_terms(request, option_word=option_0))
    assert (b"cd", b"union") in pairs and (b"select", b"pass") in pairs, pairs
    assert (b"union", b"select") not in pairs, pairs
    await counted(0x11, [segment(0x11, request, open=True, close=True)], len(pairs))

    # A request end: the end of one, a whole second request and the third's start in one beat
    first = form_head(10) + b"k=ab+union"
    second = b"GET /?select HTTP/1.1\r\n\r\n"
    third = b"POST /?pass+word HTTP/1.1\r\n\r\n"
    stream = first + second + third
    lead = len(first) - 5
    sizes = [BEAT] * (lead // BEAT) + ([lead % BEAT] if lead % BEAT else []) + [BEAT]
    assert stream[lead:lead + BEAT] == b"union" + second + b"PO"
    pairs = [pair for request in (first, second, third) for pair in pairs_of(request_terms(request, option_word=option_0))]
    assert all(pair[1] != b"select" for pair in pairs), pairs
    await counted(0x12, [segment(0x12, stream, open=True, close=True, beat_sizes=sizes)], len(pairs))

    # A short kept token breaks the chain; with MIN_TOKEN_LEN 2 it is not kept and breaks nothing
    request = b"GET /?q=union+a+select+pass HTTP/1.1\r\n\r\n"
    pairs = pairs_of(request_terms(request, option_word=option_0))
    assert pairs == [(b"select", b"pass"), (b"http", b"1.1")], pairs
    await counted(0x13, [segment(0x13, request, open=True, close=True)], 2)
    await env.reg_write(regs.MIN_TOKEN_LEN, 2)
    await counted(0x14, [segment(0x14, request, open=True, close=True)], 3)
    await env.reg_write(regs.MIN_TOKEN_LEN, 1)

    # A close or abort with B open, on the segment's last beat or an empty beat after it, with
    # the check off and on
    body = b"user=admin&pwd=sec"
    cut_request = form_head(40) + body
    expected = len(pairs_of(request_terms(cut_request, option_word=option_0)))
    flow = 0x20
    for early in (0, regs.EARLY_ALL):
        await env.reg_write(regs.EARLY_CTRL, early)
        for ending in ("close", "abort"):
            for empty in (False, True):
                if empty:
                    pieces = [segment(flow, cut_request, open=True),
                              segment(flow, b"", close=ending == "close", abort=ending == "abort")]
                else:
                    pieces = [segment(flow, cut_request, open=True, close=ending == "close",
                                      abort=ending == "abort")]
                await counted(flow, pieces, expected)
                flow += 1
    await env.reg_write(regs.EARLY_CTRL, 0)
    truncated = [verdict for flow in range(0x20, 0x24) for verdict in env.verdicts(flow)]
    assert all(verdict.flags & regs.TRUNCATED for verdict in truncated), truncated

    # A release sweep ends a request in the middle of its chain; the flow's next request holds
    # the other image and pairs by its options
    flow = 0x30
    env.send(segment(flow, b"GET /?q=union+sel", open=True))
    env.send(segment(0x31, b"GET /?q=etc+pass", open=True))
    await quiet(env)
    await env.commit(1)
    assert await env.write_options(0, 0) == regs.SLVERR, "option word written while a request holds its image"
    env.send(segment(0x31, b"wd+root HTTP/1.1\r\n\r\n", close=True))
    await quiet(env)
    before = await bigram_count(env)
    await env.release()
    await env.drain()
    env.scoreboard.parking = False
    expired = env.verdicts(flow)
    assert [verdict.flags & (regs.TRUNCATED | regs.EXPIRED) for verdict in expired] == \
        [regs.TRUNCATED | regs.EXPIRED], expired
    assert await bigram_count(env) - before == 1, "the bigram open at the sweep was not charged once"
    env.send(segment(flow, b"ect+pass HTTP/1.1\r\n\r\nGET /?etc+passwd+root+x HTTP/1.1\r\n\r\n", close=True))
    await quiet(env)
    assert [verdict.image for verdict in env.verdicts(flow)] == [0, 1]
    assert [verdict.image for verdict in env.verdicts(0x31)] == [0]
    await finish(env)


# Stored errors

@cocotb.test()
async def test_ecc_on_bigrams(dut):
    """Partition words stored with a corrected error in every lane in the first half of each
    partition, and with an uncorrectable one in the last 128 words of partition 2: bigrams count
    their words in ECC_CORRECTED and ECC_UNCORR, set DICT_ERROR and score corrected words
    exactly."""
    env = TjwEnv(dut, seed=509)
    await env.start()
    # The scrubber would repair the corrected copies behind the model's back
    await env.reg_write(regs.SCRUB_CTRL, regs.scrub_ctrl(False, 0x1000))
    image = traffic.random_image(63, env.dict_addr_width, option_word=traffic.option_word(regs.SECTION_ALL, 2))
    injected = None
    for address, chunk in traffic.bursts(regs.DICT_IMG0, image):
        offset = address % regs.PARTITION_STRIDE
        if address >= regs.CODEBOOK_OFFSET:
            inject = 0
        elif offset < regs.PARTITION_STRIDE // 2:
            inject = regs.ecc_inject(5)
        elif address >= 3 * regs.PARTITION_STRIDE - 2048:
            inject = regs.ecc_inject(9, 61, double=True)
        else:
            inject = 0
        if inject != injected:
            await env.reg_write(regs.ECC_INJECT, inject)
            injected = inject
        await env.dict_write(address, chunk)
    await env.commit(0)
    rng = env.rng
    streams = {}
    for flow in rng.sample(range(env.flows), 24):
        data = b"".join(carrier(*rng.choice(TEXTS)) for _ in range(3))
        streams[flow] = env.flow_segments(flow, data, close=True, low=32, high=400)
    env.send(traffic.interleave(streams, rng))
    await finish(env)
    flagged = sum(1 for _, verdict in env.scoreboard.received if verdict.flags & regs.DICT_ERROR)
    dut._log.info("%d of %d verdicts with DICT_ERROR", flagged, len(env.scoreboard.received))
    assert 0 < flagged < len(env.scoreboard.received)
    assert await env.read_counter(regs.CNT_ECC_CORRECTED) and await env.read_counter(regs.CNT_ECC_UNCORR)


# Backpressure

@cocotb.test()
async def test_verdict_stall(dut):
    """The verdict port held low under a bigram image and pair-heavy traffic until the stall has
    reached s_axis_seg_tready, then random backpressure: nothing lost, no hang."""
    env = TjwEnv(dut, seed=506)
    option = traffic.option_word(regs.SECTION_ALL, 2)
    await env.setup(data=traffic.random_image(58, env.dict_addr_width, option_word=option))
    rng = env.rng
    streams = {}
    for flow in rng.sample(range(env.flows), 48):
        requests = []
        for _ in range(4):
            kind, text = rng.choice(TEXTS)
            requests.append(carrier(kind, text) if rng.random() < 0.6 else http.random_request(rng, 2))
        streams[flow] = env.flow_segments(flow, b"".join(requests), close=True, low=32, high=600)
    env.sink.pause = True
    env.send(traffic.interleave(streams, rng, repeat=0.2))
    held = 0
    for _ in range(30000):
        await env.wait_cycles(1)
        if dut.s_axis_seg_tvalid.value and not dut.s_axis_seg_tready.value:
            held += 1
            if held >= 500:
                break
        else:
            held = 0
    assert held >= 500, "the stalled verdict port never held the input"
    await env.wait_cycles(2000)
    env.set_backpressure(0.4, long_chance=0.002, long_cycles=(100, 800))
    await finish(env)
    assert env.stall_cycles > 500


# Commit under every flow

@cocotb.test()
async def test_commit_all_flows(dut):
    """Every flow holds an open request, in the middle of a chain, while the active image changes
    from one with bigrams to one without, and back: each request is scored wholly under the
    options of the image it holds, and no bigram joins two requests."""
    env = TjwEnv(dut, seed=507)
    await env.start()
    await env.load_image(1, traffic.random_image(60, env.dict_addr_width))
    await env.load_and_commit(0, traffic.random_image(59, env.dict_addr_width,
                                                      option_word=traffic.option_word(regs.SECTION_QUERY, 2)))
    rng = env.rng
    # Short words, bare LF and no version keep every flow's segment to one beat
    words = [word for word in http.WORDS if 3 <= len(word) <= 5]
    pieces = {}
    for flow in range(env.flows):
        w = [rng.choice(words) for _ in range(8)]
        pieces[flow] = [
            b"GET /?q=" + w[0] + b"+" + w[1][:2],
            w[1][2:] + b"+" + w[2] + b"\n\nGET /?" + w[3] + b"+" + w[4][:2],
            w[4][2:] + b"+" + w[5] + b"\n\nGET /?" + w[6] + b"+" + w[7] + b"\n\n"]
        assert max(len(piece) for piece in pieces[flow]) <= BEAT
    before = await bigram_count(env)
    for phase, image in enumerate((1, 0, None)):
        order = list(range(env.flows))
        rng.shuffle(order)
        for flow in order:
            env.send(segment(flow, pieces[flow][phase], open=phase == 0, close=phase == 2))
        await quiet(env)
        if image is None:
            break
        holders = regs.DICT_REFCOUNT0 if image else regs.DICT_REFCOUNT1
        count, _ = await env.reg_read(holders)
        assert count == env.flows, f"{count} open requests before the commit of image {image}"
        await env.commit(image)
    await finish(env)
    assert await bigram_count(env) - before == 3 * env.flows
    held = {}
    for _, verdict in env.scoreboard.received:
        held.setdefault(verdict.flow, []).append((verdict.request, verdict.image))
    wrong = [flow for flow in range(env.flows) if held.get(flow) != [(0, 0), (1, 1), (2, 0)]]
    assert not wrong, f"{len(wrong)} flows with requests on the wrong image, first {wrong[0]:#x}"


# Random traffic

def random_option(rng):
    ignored = rng.getrandbits(48) if rng.random() < 0.3 else 0
    return traffic.option_word(rng.getrandbits(5), rng.choice((0, 1, 2, 2, 3, 4, 6)), ignored)


def random_stream(rng, count):
    requests = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.3:
            requests.append(carrier(*rng.choice(TEXTS)))
        elif roll < 0.5:
            body = dense_body(rng, rng.randint(20, 200))
            requests.append(form_head(len(body)) + body)
        elif roll < 0.7:
            requests.append(http.nasty_request(rng, encoded=True))
        else:
            requests.append(http.random_request(rng, rng.choice((1, 2, 4))))
    return b"".join(requests)


@cocotb.test()
async def test_random_bigrams(dut):
    """Random option words, rewritten between phases with or without the codebook, or left out
    so that the first burst clears them; random traffic on many flows, requests left open across
    commits, release sweeps, random backpressure and input gaps."""
    env = TjwEnv(dut, seed=508)
    rng = env.rng
    await env.start()
    await env.load_image(1, traffic.random_image(62, env.dict_addr_width, option_word=random_option(rng)))
    await env.load_and_commit(0, traffic.random_image(61, env.dict_addr_width, option_word=random_option(rng)))
    await env.reg_write(regs.NORM_CTRL, rng.choice((0, regs.NORM_ALL, rng.randrange(8))))
    await env.reg_write(regs.SECTION_MASK, rng.choice((regs.SECTION_ALL, 0x1E, 0x15)))
    await env.reg_write(regs.MIN_TOKEN_LEN, rng.choice((1, 1, 2, 3)))
    await env.reg_write(regs.EARLY_CTRL, rng.choice((0, regs.EARLY_ALL, 0x54)))
    for cls in range(8):
        await env.reg_write(regs.thresh(cls), rng.choice((0, 50000, 300000)))
    env.set_backpressure(0.3, long_chance=0.0003, long_cycles=(100, 1000))
    env.set_input_gaps(0.1)
    pool = rng.sample(range(env.flows), 40)
    left = {}
    active = 0
    total = await bigram_count(env)
    for phase in range(5):
        streams = {}
        for flow in rng.sample(pool, 16):
            data = left.pop(flow, b"") + random_stream(rng, rng.randint(1, 3))
            if rng.random() < 0.3:
                cut = rng.randrange(len(data) // 2, len(data))
                data, left[flow] = data[:cut], data[cut:]
            ending = rng.random()
            streams[flow] = env.flow_segments(flow, data, open=False, close=flow not in left and ending < 0.7,
                                              abort=flow not in left and ending > 0.95,
                                              low=16, high=400, holes=0.1)
        env.send(traffic.interleave(streams, rng, repeat=0.3))
        await quiet(env)
        await env.check_counters(CHECKED_COUNTERS)

        inactive = 1 - active
        if env.model.refcount[inactive]:
            await env.release()
            await env.drain()
            env.scoreboard.parking = False
        roll = rng.random()
        base = regs.image_base(inactive)
        codebook = bytes(rng.randrange(256) for _ in range(72))
        if roll < 0.4:
            await env.write_options(inactive, random_option(rng))
        elif roll < 0.7:
            option = random_option(rng).to_bytes(8, "little")
            await env.dict_write(base + regs.CODEBOOK_OFFSET, codebook + option)
        else:
            await env.dict_write(base + regs.CODEBOOK_OFFSET, codebook)
        await env.commit(inactive)
        active = inactive
    for flow, data in left.items():
        env.send(env.flow_beats(flow, data, open=False, close=True, low=16, high=400))
    await finish(env)
    total = await bigram_count(env) - total
    dut._log.info("%d bigrams over %d verdicts", total, len(env.scoreboard.received))
    assert total > 0, "no bigram in the random traffic"
