"""HTTP/2 at the top level: the specification's examples, browsers and uploads, frames cut and packed
anywhere, bound and detected connections, and both versions mixed."""

import random

import cocotb
import hpack

import tjw_h2_env as h2
import tjw_http as http
import tjw_traffic as traffic
import tjw_vhost as vh
from tjw_corpus import h2_sessions
from tjw_env import TjwEnv
from tjw_h2_env import data_frame, get_fields, headers_frame, post_fields

# RFC 7541 Appendix C.3 (raw literals) and C.4 (Huffman), one header block per request
C3 = [bytes.fromhex("828684410f7777772e6578616d706c652e636f6d"),
      bytes.fromhex("828684be58086e6f2d6361636865"),
      bytes.fromhex("828785bf400a637573746f6d2d6b65790c637573746f6d2d76616c7565")]
C4 = [bytes.fromhex("828684418cf1e3c2e5f23a6ba0ab90f4ff"),
      bytes.fromhex("828684be5886a8eb10649cbf"),
      bytes.fromhex("828785bf408825a849e95ba97d7f8925a849e95bb8e8b4bf")]

COMMON = [(b"user-agent", b"Mozilla/5.0 (X11; Linux x86_64) Gecko/20100101 Firefox/115.0"),
          (b"accept", b"text/html,application/xhtml+xml;q=0.9,*/*;q=0.8"),
          (b"accept-language", b"en-US,en;q=0.9"),
          (b"cookie", b"session=6c7f2e1a9b3d4c5e; theme=dark")]


def example_connection(blocks):
    data = h2.start()
    for index, fragment in enumerate(blocks):
        data += headers_frame(1 + 2 * index, fragment)
    return data


def example_fields():
    decoder = hpack.Decoder()
    return [decoder.decode(fragment, raw=True) for fragment in C3]


@cocotb.test()
async def test_rfc7541_examples(dut):
    """The requests of RFC 7541 Appendix C.3 as three HEADERS frames on one connection, those of
    C.4 on a second, and C.3 again on a third after HPACK_SLOT is set to 256. Each gives request
    numbers 0 to 2 on streams 1, 3 and 5 without a flag, and scores as its HTTP/1.1 twin."""
    env = TjwEnv(dut, seed=5101)
    await h2.start_h2(env)
    plain, huffman, small, twin = 0x2A1, 0x2A2, 0x2A3, 0x3A1
    env.send(h2.beats(env, plain, example_connection(C3), cuts=[]))
    env.send(h2.beats(env, huffman, example_connection(C4), cuts=[]))
    env.send(h2.beats(env, twin, b"".join(h2.twin_request(fields) for fields in example_fields()), cuts=[]))
    await h2.quiet(env)
    await env.reg_write(h2.HPACK_SLOT, 256)
    env.send(h2.beats(env, small, example_connection(C3), cuts=[]))
    await h2.quiet(env)
    await env.reg_write(h2.HPACK_SLOT, 4096)

    wanted = [(0, 1, 0), (1, 3, 0), (2, 5, 0)]
    wrong = []
    for flow, what in ((plain, "C.3"), (huffman, "C.4"), (small, "C.3 with 256-byte slots")):
        wrong += h2.expect_records(env, flow, wanted, what)
        wrong += h2.expect_twins(env, flow, twin, [1, 3, 5], what)
    await h2.finish(env)
    h2.conclude(env, wrong)


@cocotb.test()
async def test_upload_and_get_example(dut):
    """The specification's example: an upload on stream 1, a GET on stream 3, then the upload's
    DATA a=1+2 with END_STREAM, all in one segment. The GET leaves first as request 0 and the
    upload follows as request 1, with its form body scored as a=1 2."""
    env = TjwEnv(dut, seed=5102)
    await h2.start_h2(env)
    flow, twin = 0x015, 0x115
    encoder = hpack.Encoder()
    upload = post_fields(b"/form", b"a=1+2")
    get = get_fields(b"/status")
    data = (h2.start() + headers_frame(1, h2.block(upload, encoder), end_stream=False)
            + headers_frame(3, h2.block(get, encoder)) + data_frame(1, b"a=1+2", end_stream=True))
    env.send(h2.beats(env, flow, data, cuts=[]))
    env.send(h2.beats(env, twin, h2.twin_request(get) + h2.twin_request(upload, b"a=1+2"), cuts=[]))
    await h2.finish(env)
    wrong = h2.expect_records(env, flow, [(0, 3, 0), (1, 1, 0)], "upload and GET")
    wrong += h2.expect_twins(env, flow, twin, [3, 1], "upload and GET")
    h2.conclude(env, wrong)


def browser_connection(rng):
    """A browser's GETs, first as Huffman literals with incremental indexing and then mostly as
    references, then two uploads whose DATA interleaves, with a GET between. Returns the bytes,
    the cuts of its segments, the requests as (stream, fields, body) in the order they end, and
    where the interleaved beat starts."""
    encoder = hpack.Encoder()
    gets = [get_fields(b"/index.html", extra=COMMON), get_fields(b"/static/app.js", extra=COMMON),
            get_fields(b"/search?q=%3Cscript%3Ealert(1)%3C%2Fscript%3E&page=2", extra=COMMON)]
    form = b"comment=nice+post&user=alice&id=1%27+or+%271%27%3D%271"
    document = b'{"order_id": "ord_77", "items": [{"sku": "SKU-4410", "quantity": 2}], "note": "../../etc/passwd"}'
    uploads = [(7, post_fields(b"/comment", form, extra=COMMON), form),
               (9, post_fields(b"/api/v1/orders", document, extra=COMMON + [(b"content-type", b"application/json")],
                               form=False), document)]
    data = h2.start()
    for index, fields in enumerate(gets):
        data += headers_frame(1 + 2 * index, h2.block(fields, encoder, huffman=True))
    for stream, fields, _ in uploads:
        data += headers_frame(stream, h2.block(fields, encoder, huffman=True), end_stream=False)
    cuts = [len(data)]

    # Three DATA frames of two streams in one beat
    packed = data_frame(7, form[:1]) + data_frame(9, document[:1]) + data_frame(7, form[1:2])
    assert len(packed) == 30
    data += packed
    late = get_fields(b"/img/logo.png", extra=COMMON)
    data += headers_frame(11, h2.block(late, encoder, huffman=True))

    # The rest in frames of random size
    positions = {7: 2, 9: 1}
    bodies = {7: form, 9: document}
    ended = []
    while positions:
        stream = rng.choice(sorted(positions))
        size = rng.randint(1, 24)
        start = positions[stream]
        piece = bodies[stream][start:start + size]
        final = start + size >= len(bodies[stream])
        if rng.random() < 0.3:
            cuts.append(len(data) + rng.randint(1, 8 + len(piece)))
        data += data_frame(stream, piece, end_stream=final)
        if final:
            del positions[stream]
            ended.append(stream)
        else:
            positions[stream] = start + size
    requests = [(1 + 2 * index, fields, b"") for index, fields in enumerate(gets)] + [(11, late, b"")]
    requests += [(stream, fields, body) for stream in ended for other, fields, body in uploads if other == stream]
    return data, sorted(set(cuts)), requests


@cocotb.test()
async def test_browser_connection(dut):
    """GETs, then two uploads whose DATA interleaves in one beat (three frames of streams 7, 9 and
    7) and across segments, with a GET on stream 11 between. Verdicts in end order, each scored as
    its HTTP/1.1 twin."""
    env = TjwEnv(dut, seed=5103)
    await h2.start_h2(env)
    env.set_backpressure(0.2)
    rng = random.Random(5103)
    wrong = []
    for index, flow in enumerate((0x040, 0x041, 0x7FF)):
        data, cuts, requests = browser_connection(rng)
        twin = 0x900 + index
        env.send(h2.beats(env, flow, data, cuts=cuts, holes=0.2 * index))
        env.send(h2.beats(env, twin, b"".join(h2.twin_request(fields, body) for _, fields, body in requests),
                             low=40, high=400))
        await h2.quiet(env)
        wrong += h2.expect_records(env, flow, [(number, stream, 0) for number, (stream, _, _) in enumerate(requests)],
                                   "browser")
        wrong += h2.expect_twins(env, flow, twin, [stream for stream, _, _ in requests], "browser")
    await h2.finish(env)
    h2.conclude(env, wrong)


@cocotb.test()
async def test_header_blocks_split_with_other_flows(dut):
    """A header block in a HEADERS frame and two CONTINUATION frames, cut into two segments at
    every seventh byte of its frames, each cut on a flow of its own, with HTTP/1.1 and HTTP/2
    segments of other flows between the halves. A second request then references what the block
    inserted."""
    env = TjwEnv(dut, seed=5104)
    await h2.start_h2(env)
    first = get_fields(b"/catalog/list?sort=price&filter=%22%3E%3Csvg%20onload%3Dalert(1)%3E", extra=COMMON)
    second = get_fields(b"/catalog/list?page=3", extra=COMMON)
    encoder = hpack.Encoder()
    fragment = h2.block(first, encoder, huffman=True)
    third = len(fragment) // 3
    head = h2.start()
    frames = (headers_frame(1, fragment[:third], end_headers=False)
              + h2.continuation(1, fragment[third:2 * third], end_headers=False)
              + h2.continuation(1, fragment[2 * third:]))
    data = head + frames + headers_frame(3, h2.block(second, encoder, huffman=True))
    twin = 0x0FF
    env.send(h2.beats(env, twin, h2.twin_request(first) + h2.twin_request(second), cuts=[]))
    busy = random.Random(5104)
    flows = []
    for index, offset in enumerate(range(len(head) + 1, len(head) + len(frames), 7)):
        flow = 0x100 + index
        flows.append(flow)
        halves = h2.segments(env, flow, data, cuts=[offset], holes=0.3)
        env.send(halves[0])
        for segment in env.other_flows(2, exclude=range(0x0F0, 0x300)):
            env.send(segment)
        other = 0x200 + index
        env.send(h2.beats(env, other, example_connection(C4[:busy.randint(1, 3)]), low=16, high=64))
        env.send(halves[1])
    await h2.finish(env)
    wrong = []
    for flow in flows:
        wrong += h2.expect_records(env, flow, [(0, 1, 0), (1, 3, 0)], "split block")
        wrong += h2.expect_twins(env, flow, twin, [1, 3], "split block")
    h2.conclude(env, wrong)


@cocotb.test()
async def test_frames_packed_in_beats(dut):
    """Beats holding two and three frame headers: three DATA frames that end an upload, two GETs,
    a PING and a WINDOW_UPDATE, and a HEADERS and DATA frame that open and end a request."""
    env = TjwEnv(dut, seed=5105)
    await h2.start_h2(env)
    flow, twin = 0x321, 0x322
    encoder = hpack.Encoder()
    get = get_fields(b"/")
    upload = post_fields(b"/p", b"a=1")
    short = post_fields(b"/p", b"x=1")
    opening = h2.start() + headers_frame(1, h2.block(get, encoder)) + headers_frame(
        3, h2.block(upload, encoder), end_stream=False)
    ends = data_frame(3, b"a") + data_frame(3, b"=") + data_frame(3, b"1", end_stream=True)
    gets = headers_frame(5, h2.block(get, encoder)) + headers_frame(7, h2.block(get, encoder))
    control = h2.ping(b"tejatwaf") + h2.window_update(0, 4096)
    both = headers_frame(9, h2.block(short, encoder), end_stream=False) + data_frame(9, b"x=1", end_stream=True)
    sizes = [len(ends), len(gets), len(control), len(both)]
    assert max(sizes) <= traffic.BEAT_BYTES, sizes
    env.send(h2.beats(env, flow, opening, close=False))
    env.send(h2.beats_of(flow, ends + gets + control + both, sizes, close=True))
    env.send(h2.beats(env, twin, h2.twin_request(get) + h2.twin_request(upload, b"a=1") + h2.twin_request(get)
                         + h2.twin_request(get) + h2.twin_request(short, b"x=1"), cuts=[]))
    await h2.finish(env)
    streams = [1, 3, 5, 7, 9]
    wrong = h2.expect_records(env, flow, [(number, stream, 0) for number, stream in enumerate(streams)], "packed")
    wrong += h2.expect_twins(env, flow, twin, streams, "packed")
    h2.conclude(env, wrong)


@cocotb.test()
async def test_priority_and_padding(dut):
    """HEADERS frames with PRIORITY, PADDED or both, pad lengths 0 and up to the payload's length
    less one, and padded DATA frames whose padding runs across beats and segments."""
    env = TjwEnv(dut, seed=5106)
    await h2.start_h2(env)
    flow, twin = 0x0A0, 0x0A1
    encoder = hpack.Encoder()
    body = b"name=" + b"%3Cimg+src%3Dx+onerror%3Dalert(1)%3E" * 3
    requests = [(1, get_fields(b"/a?b=c", extra=COMMON[:1]), b""), (3, get_fields(b"/d"), b""),
                (5, post_fields(b"/e", body), body), (7, get_fields(b"/f?g=h"), b"")]
    data = h2.start()
    data += headers_frame(1, h2.block(requests[0][1], encoder), priority=True)
    data += headers_frame(3, h2.block(requests[1][1], encoder), pad=0, priority=True)
    data += headers_frame(5, h2.block(requests[2][1], encoder), end_stream=False, pad=40)
    cuts = [len(data) - 20]
    data += data_frame(5, body[:10], pad=0) + data_frame(5, b"", pad=60)
    cuts.append(len(data) - 30)
    data += data_frame(5, body[10:], pad=90) + data_frame(5, b"", end_stream=True, pad=0)
    cuts.append(len(data) - 5)
    data += headers_frame(7, h2.block(requests[3][1], encoder), pad=33)
    env.send(h2.beats(env, flow, data, cuts=cuts, holes=0.3))
    env.send(h2.beats(env, twin, b"".join(h2.twin_request(fields, body) for _, fields, body in requests),
                         cuts=[]))
    await h2.finish(env)
    streams = [1, 3, 5, 7]
    wrong = h2.expect_records(env, flow, [(number, stream, 0) for number, stream in enumerate(streams)], "padding")
    wrong += h2.expect_twins(env, flow, twin, streams, "padding")
    h2.conclude(env, wrong)


@cocotb.test()
async def test_trailers(dut):
    """Uploads that end with trailers, which are header fields of their request, one of them
    with an attack string, and a trailers block cut into CONTINUATION frames."""
    env = TjwEnv(dut, seed=5107)
    await h2.start_h2(env)
    flow = 0x055
    encoder = hpack.Encoder()
    body = b"file=report.txt&size=1234"
    data = h2.start()
    data += headers_frame(1, h2.block(post_fields(b"/upload", body)[:-1], encoder), end_stream=False)
    data += data_frame(1, body)
    data += headers_frame(1, h2.block([(b"x-checksum", b"9f86d081"), (b"x-comment", b"' or 1=1 union select "
                                                                                  b"password from users--")], encoder))
    data += headers_frame(3, h2.block(post_fields(b"/upload", body)[:-1], encoder), end_stream=False)
    data += data_frame(3, body)
    trailer = h2.block([(b"x-upload-status", b"<script>alert(document.cookie)</script>")], encoder, huffman=True)
    data += headers_frame(3, trailer[:5], end_headers=False) + h2.continuation(3, trailer[5:])
    data += headers_frame(5, h2.block(get_fields(b"/done"), encoder))
    env.send(h2.beats(env, flow, data, low=20, high=80))
    await h2.finish(env)
    wrong = h2.expect_records(env, flow, [(0, 1, 0), (1, 3, 0), (2, 5, 0)], "trailers")
    h2.conclude(env, wrong)


@cocotb.test()
async def test_bound_and_detected_connections(dut):
    """A connection is HTTP/2 when its binding's HTTP2 bit says so, or, unbound, when its first
    beat starts with PRI and SP. A flow bound without the bit, and an unbound one whose first beat
    holds only PRI, frame the preface as HTTP/1.1, and so does every flow while H2_CTRL is clear."""
    env = TjwEnv(dut, seed=5108)
    await h2.start_h2(env, vhosts=True)
    connection = example_connection(C3)
    detected, bound, bound_h1, short, h1, late = 0x011, 0x012, 0x013, 0x014, 0x015, 0x016
    await h2.bind(env, bound, vhost=3)
    await h2.bind(env, bound_h1, vhost=2, http2=False)
    env.send(h2.beats(env, detected, connection, cuts=[]))
    env.send(h2.beats(env, bound, connection, cuts=[]))
    env.send(h2.beats(env, bound_h1, connection, cuts=[]))
    env.send(h2.beats_of(short, connection, [3, 29], open=True, close=True))
    env.send(h2.beats(env, h1, http.get(b"/plain") * 2, cuts=[]))
    await h2.quiet(env)
    await env.reg_write(h2.H2_CTRL, 0)
    env.send(h2.beats(env, late, connection, cuts=[]))
    await h2.quiet(env)
    await env.reg_write(h2.H2_CTRL, h2.H2_ENABLE)
    await h2.finish(env)
    wrong = []
    for flow, http2, vhost in ((detected, 1, 0), (bound, 1, 3), (bound_h1, 0, 2), (short, 0, 0), (h1, 0, 0),
                               (late, 0, 0)):
        for side, verdicts in (("model", h2.model_verdicts(env, flow)), ("block", env.verdicts(flow))):
            seen = {(h2.stream_of(verdict)[0], vh.vh_of(verdict).vhost) for verdict in verdicts}
            if seen != {(http2, vhost)}:
                wrong.append(f"flow {flow:#x}, {side}: (h2, vhost) {sorted(seen)}, expected {(http2, vhost)}")
    wrong += h2.expect_records(env, bound, [(0, 1, vh.VHOST_MISMATCH), (1, 3, vh.VHOST_MISMATCH),
                                            (2, 5, vh.VHOST_MISMATCH)], "bound to vhost 3", mask=vh.VHOST_MISMATCH)
    h2.conclude(env, wrong)


@cocotb.test()
async def test_http1_and_http2_flows_mixed(dut):
    """HTTP/2 sessions of the corpus and HTTP/1.1 requests on 48 flows, interleaved at segment
    ends, with gaps in tkeep and a stalling verdict port."""
    env = TjwEnv(dut, seed=5109)
    await h2.start_h2(env, vhosts=True)
    env.set_backpressure(0.3)
    rng = env.rng
    sessions = h2_sessions("heldout", 24, seed=5109)
    flows = rng.sample(range(env.flows), 48)
    streams = {}
    requests = 0
    for index, flow in enumerate(flows):
        if index % 2:
            data = b"".join(http.random_request(rng) for _ in range(rng.randint(1, 4)))
        else:
            session = sessions[index // 2]
            data = session.data
            requests += len(session.requests)
            if rng.random() < 0.3:
                await h2.bind(env, flow, vhost=rng.randrange(16))
        streams[flow] = h2.segments(env, flow, data, holes=0.1, low=24, high=700)
    env.send(traffic.interleave(streams, rng, repeat=0.3))
    await h2.finish(env, limit=400000)
    seen = sum(1 for _, verdict in env.scoreboard.received if h2.stream_of(verdict)[0])
    wrong = [] if seen == requests else [f"{seen} HTTP/2 verdicts for {requests} requests"]
    h2.conclude(env, wrong)


@cocotb.test()
async def test_two_ends_in_one_lane_group(dut):
    """Ten rounds on each of two connections, a segment a round (the second connection also cuts
    each round before its DATA): two uploads open, then a DATA frame of 20 one-letter words with
    END_STREAM on the first and one of a single word with END_STREAM on the second, which ends the
    segment. The first body takes three
    lane groups, and the second body's run is meant to start in the first one's last group so that
    both requests end there and their two verdicts leave the scoring unit in one cycle. The
    connection numbers them in that order, against the model."""
    env = TjwEnv(dut, seed=5131)
    await h2.start_h2(env)
    long_body = b" ".join(bytes([letter]) for letter in range(ord("a"), ord("a") + 20))
    sent = {}
    for flow in (0x2B1, 0x2B2):
        encoder = hpack.Encoder()
        data = h2.start()
        cuts = []
        for round_index in range(10):
            first, second = 1 + 4 * round_index, 3 + 4 * round_index
            for stream in (first, second):
                data += headers_frame(stream, h2.block(post_fields(b"/upload", b"x"), encoder), end_stream=False)
            if flow == 0x2B2:
                cuts.append(len(data))
            # The segment ends with the second body, so its run leaves at once
            data += data_frame(first, long_body, end_stream=True) + data_frame(second, b"z", end_stream=True)
            cuts.append(len(data))
        sent[flow] = (data, cuts[:-1])
    wanted = [(number, 1 + 4 * (number // 2) + 2 * (number % 2), 0) for number in range(20)]
    for flow, (data, cuts) in sent.items():
        env.send(h2.beats(env, flow, data, cuts=cuts))
    await h2.quiet(env)
    wrong = []
    for flow in sent:
        wrong += h2.expect_records(env, flow, wanted, "two ends in one lane group")
    await h2.finish(env)
    h2.conclude(env, wrong)
