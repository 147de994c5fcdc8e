"""Interleaved flows and the requirements' corner cases."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv


@cocotb.test()
async def test_interleaved_flows(dut):
    env = TjwEnv(dut, seed=21)
    await env.setup()
    env.set_backpressure(0.2)
    segments = {}
    for flow in env.rng.sample(range(env.flows), 48):
        data = b"".join(http.random_request(env.rng) for _ in range(env.rng.randint(1, 4)))
        small = env.rng.random() < 0.5
        segments[flow] = env.flow_segments(flow, data, close=env.rng.random() < 0.5, holes=0.2,
                                           low=1 if small else 64, high=100 if small else 1460)
    env.send(traffic.interleave(segments, env.rng, repeat=0.4))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_load_with_traffic(dut):
    """Image 1 is loaded while requests on image 0 run, then committed between requests."""
    env = TjwEnv(dut, seed=30)
    await env.setup(image_seed=4, image=0)
    env.set_backpressure(0.1)
    segments = {}
    for flow in env.rng.sample(range(env.flows), 256):
        data = b"".join(http.random_request(env.rng) for _ in range(env.rng.randint(1, 3)))
        segments[flow] = env.flow_segments(flow, data, close=True)
    env.send(traffic.interleave(segments, env.rng))
    image = traffic.random_image(12, env.dict_addr_width)
    before = env.accepted_beats
    await env.load_image(1, image)
    overlap = env.accepted_beats - before
    await env.drain()
    await env.commit(1)
    env.send(traffic.interleave({flow: env.flow_segments(flow, http.random_request(env.rng), close=True)
                                 for flow in range(64)}, env.rng))
    await env.drain()
    await env.check_counters()
    env.check()
    assert overlap > 1000, f"only {overlap} beats went in during the load"


@cocotb.test()
async def test_all_flows(dut):
    """Every flow ID holds a request cut in two segments, and all first halves go first."""
    env = TjwEnv(dut, seed=22)
    await env.setup()
    env.set_backpressure(0.05)
    firsts, seconds = {}, {}
    for flow in range(env.flows):
        request = http.random_request(env.rng, body_chance=0.1, chunk_chance=0.05)
        cut = env.rng.randint(1, len(request) - 1)
        firsts[flow] = [traffic.segment_beats(flow, request[:cut], open=True, rng=env.rng)]
        seconds[flow] = [traffic.segment_beats(flow, request[cut:], close=True, rng=env.rng)]
    env.send(traffic.interleave(firsts, env.rng))
    env.send(traffic.interleave(seconds, env.rng))
    await env.drain(limit=60000)
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_split_escape(dut):
    """A %27 cut after '%' and after '%2', with other flows in between."""
    env = TjwEnv(dut, seed=23)
    await env.setup()
    request = http.get(b"/s?q=%27or1=1&r=%3cb%3E")
    for flow, offset in ((0x101, request.index(b"%27") + 1), (0x102, request.index(b"%27") + 2),
                         (0x103, request.index(b"%3E") + 2)):
        first, second = env.flow_segments(flow, request, cuts=[offset], close=True)
        env.send(first)
        for segment in env.other_flows(3, exclude=(0x101, 0x102, 0x103)):
            env.send(segment)
        env.send(second)
    await env.drain()
    env.check()


@cocotb.test()
async def test_token_on_beat_end(dut):
    """A token ends on a beat's last byte and its delimiter opens the next segment."""
    env = TjwEnv(dut, seed=24)
    await env.setup()
    for flow, length, gap in ((0x200, 59, 0), (0x201, 27, 2), (0x202, 91, 5)):
        request = b"GET /" + b"x" * length + b"?k=v HTTP/1.1\r\nHost: example.com\r\n\r\n"
        cut = 5 + length
        assert cut % 32 == 0 and request[cut:cut + 1] == b"?"
        first, second = env.flow_segments(flow, request, cuts=[cut], close=True)
        env.send(first)
        for segment in env.other_flows(gap, exclude=(0x200, 0x201, 0x202)):
            env.send(segment)
        env.send(second)
    await env.drain()
    env.check()


@cocotb.test()
async def test_two_and_a_half_requests(dut):
    """One beat holds the end of a request, a whole second one and the start of a third."""
    env = TjwEnv(dut, seed=25)
    await env.setup()
    first = http.request_head(b"GET", b"/first?a=b", [(b"Host", b"h")])
    second = b"GET /two\r\n\r\n"
    third = http.post(b"/third", b"x=union+select")
    data = first + second + third
    tail = len(first) % 32 or 32
    beat_sizes = [32] * (len(first) // 32) + [32]
    assert tail < 32 and tail + len(second) < 32
    for flow in (0x300, 0x301):
        beats = traffic.segment_beats(flow, data, open=True, close=flow == 0x301, beat_sizes=beat_sizes,
                                      rng=env.rng, holes=0.0 if flow == 0x300 else 0.5)
        env.send(beats)
    # Ends of two requests plus the next one's start in one beat, twice in a row
    tiny = b"GET /a\r\n\r\n" * 3 + b"GET /b?c"
    env.send(traffic.segment_beats(0x302, tiny + b"=d\r\n\r\n", open=True))
    await env.drain()
    env.check()


@cocotb.test()
async def test_chunk_size_line_split(dut):
    env = TjwEnv(dut, seed=26)
    await env.setup()
    head = http.request_head(b"POST", b"/up", [(b"Host", b"h"), (b"Transfer-Encoding", b"chunked"),
                                              (b"Content-Type", http.FORM)])
    body = b"1a;name=value\r\n" + b"q=select+name+from+users%3" + b"\r\n" + b"0\r\n\r\n"
    request = head + body
    start = len(head)
    cuts = [start + 1, start + 3, start + 13, start + 14]
    for flow, cut in zip(range(0x400, 0x404), cuts):
        first, second = env.flow_segments(flow, request, cuts=[cut], close=True)
        env.send(first)
        for segment in env.other_flows(2, exclude=range(0x400, 0x404)):
            env.send(segment)
        env.send(second)
    # Every byte of the body a segment of its own
    env.send(traffic.segment_beats(0x404, head, open=True))
    for index in range(len(body)):
        env.send(traffic.segment_beats(0x404, body[index:index + 1], close=index == len(body) - 1))
    await env.drain()
    env.check()


@cocotb.test()
async def test_close_mid_token(dut):
    env = TjwEnv(dut, seed=27)
    await env.setup()
    env.send(env.flow_beats(0x500, b"GET /abc?q=sel", close=True))
    env.send(env.flow_beats(0x501, http.post(b"/p", b"cmd=cat+/etc/passwd")[:-3], abort=True))
    env.send(env.flow_beats(0x502, b"GET /abc?q=sel", cuts=[12]))
    env.send([traffic.Beat(0x502, b"", 0, first=True, last=True, close=True)])
    await env.drain()
    await env.check_counters()
    env.check()
    assert [verdict.flags for verdict in env.verdicts(0x500)] == [regs.TRUNCATED]
    assert [verdict.flags for verdict in env.verdicts(0x501)] == [regs.TRUNCATED | regs.ABORTED]
    assert [verdict.flags for verdict in env.verdicts(0x502)] == [regs.TRUNCATED]


@cocotb.test()
async def test_commit_with_open_requests(dut):
    """Commit while every flow holds an open request, release, reload the old image and go on."""
    env = TjwEnv(dut, seed=28)
    await env.setup(image_seed=1, image=0)
    heads, tails = {}, {}
    for flow in range(env.flows):
        request = http.random_request(env.rng, body_chance=0.3, chunk_chance=0.1)
        cut = env.rng.randint(1, len(request) - 1)
        heads[flow] = [traffic.segment_beats(flow, request[:cut], open=True, rng=env.rng)]
        tails[flow] = request[cut:]
    env.send(traffic.interleave(heads, env.rng))
    await env.drain(limit=60000)

    await env.load_and_commit(1, traffic.random_image(2, env.dict_addr_width))
    finished = env.rng.sample(range(env.flows), env.flows // 4)
    env.send(traffic.interleave({flow: [traffic.segment_beats(flow, tails[flow])] for flow in finished},
                                env.rng))
    await env.drain()
    await env.reg_read(regs.DICT_REFCOUNT0)

    # Image 0 is held by the rest, so it can't be written yet
    await env.dict_write(regs.DICT_IMG0, bytes(64))
    await env.release(limit=60000)
    await env.drain(limit=60000)
    env.scoreboard.parking = False
    await env.reg_read(regs.DICT_REFCOUNT0)
    await env.reg_read(regs.IRQ_STATUS)

    await env.load_and_commit(0, traffic.random_image(3, env.dict_addr_width))
    rest = [flow for flow in range(env.flows) if flow not in set(finished)]
    later = {}
    for flow in rest:
        data = tails[flow] + http.random_request(env.rng)
        later[flow] = env.flow_segments(flow, data, close=True, low=16, high=400)
    env.send(traffic.interleave(later, env.rng))
    await env.drain(limit=80000)
    await env.check_counters()
    env.check()
    expired = sum(1 for _, verdict in env.scoreboard.received if verdict.flags & regs.EXPIRED)
    assert expired == len(rest), f"{expired} requests expired, {len(rest)} held image 0"


@cocotb.test()
async def test_random_mix(dut):
    """Odd requests, tiny segments, sparse beats, reopens, aborts and segment framing errors."""
    env = TjwEnv(dut, seed=29000 + cocotb.RANDOM_SEED)
    await env.setup(image_seed=cocotb.RANDOM_SEED)
    env.set_backpressure(0.25)
    env.set_input_gaps(0.2)
    segments = {}
    for flow in env.rng.sample(range(env.flows), 48):
        segments[flow] = []
        reopen = False
        for _ in range(env.rng.randint(1, 3)):
            data = b"".join(http.nasty_request(env.rng) for _ in range(env.rng.randint(1, 4)))
            ending = env.rng.choice(["close", "abort", "cut", "reopen", "none"])
            if ending == "cut":
                data = data[:env.rng.randint(1, len(data))]
            opening = reopen or env.rng.random() < 0.5
            segments[flow] += env.flow_segments(flow, data, open=opening, close=ending in ("close", "cut"),
                                                abort=ending == "abort", holes=0.3, low=1, high=300)
            reopen = ending == "reopen"
    beats = traffic.interleave(segments, env.rng, repeat=0.3)
    for beat in beats:
        if beat.first and env.rng.random() < 0.03:
            beat.first = False
        if beat.last and env.rng.random() < 0.03:
            beat.last = False
    beats += traffic.segment_beats(0xFFF, http.get(b"/end"), open=True, close=True)
    env.send(beats)
    await env.drain()
    await env.check_counters()
    await env.reg_read(regs.IRQ_STATUS)
    env.check()
