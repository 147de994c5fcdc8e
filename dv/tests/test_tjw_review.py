"""Cases from the design review and the review's follow-up questions."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv

VERDICT_LATENCY = 48


def latest_latency(env):
    return env.scoreboard.latencies[-1] if env.scoreboard.latencies else None


@cocotb.test()
async def test_body_ends_in_token(dut):
    """The end marker closes an open token, and the verdict does not wait for more traffic."""
    env = TjwEnv(dut, seed=31)
    await env.setup()
    env.send(env.flow_beats(0x10, http.post(b"/run", b"cmd=cat+/etc/passwd")))
    await env.drain(limit=500)
    latency = latest_latency(env)
    assert latency is not None and latency <= VERDICT_LATENCY, f"verdict after {latency} cycles"

    # A header line cut by MALFORMED_LINE in the middle of a token
    request = b"GET / HTTP/1.1\r\nX-Long: " + b"a" * 9000 + b"\r\n\r\n"
    env.send(env.flow_beats(0x11, request))
    await env.drain(limit=2000)
    latency = latest_latency(env)
    assert latency is not None and latency <= VERDICT_LATENCY, f"verdict after {latency} cycles"
    env.check()
    assert env.verdicts(0x10)[0].tokens >= 5
    assert env.verdicts(0x11)[0].flags == regs.MALFORMED_LINE


@cocotb.test()
async def test_verdict_port_stalls(dut):
    """Long stalls on the verdict port with two ends per lane group and with long bodies."""
    env = TjwEnv(dut, seed=32)
    await env.setup()
    env.watchdog_limit = 6000
    env.set_backpressure(0.3, long_chance=0.002, long_cycles=(300, 3000))
    segments = {}
    for flow in env.rng.sample(range(env.flows), 64):
        if flow % 2:
            data = b"".join(b"GET /a%d?b=c\r\n\r\n" % index for index in range(40))
        else:
            body = b"&".join(b"k%d=%s" % (index, b"v" * 40) for index in range(60))
            data = http.post(b"/long", body)
        segments[flow] = env.flow_segments(flow, data, close=True)
    env.send(traffic.interleave(segments, env.rng))
    await env.drain(limit=200000)
    env.check()


@cocotb.test()
async def test_same_bank_burst(dut):
    """Single-group segments of same-bank flows pile up behind backpressure and then run."""
    env = TjwEnv(dut, seed=33)
    await env.setup()
    flows = [0x010 + 2 * index for index in range(16)]
    segments = {flow: [] for flow in flows}
    for flow in flows:
        request = http.get(b"/aa/bb?cc=dd&ee=ff")
        segments[flow] = env.flow_segments(flow, request * 4, cuts=list(range(12, 4 * len(request), 12)),
                                           close=True)
    order = []
    for round_index in range(max(len(value) for value in segments.values())):
        for flow in flows:
            if round_index < len(segments[flow]):
                order += segments[flow][round_index]
    env.sink.pause = True
    env.send(order)
    await env.wait_cycles(3000)
    env.sink.pause = False
    await env.drain(limit=20000)
    env.check()


@cocotb.test()
async def test_escape_split_by_chunk_framing(dut):
    env = TjwEnv(dut, seed=37)
    await env.setup()
    head = http.request_head(b"POST", b"/f", [(b"Host", b"h"), (b"Transfer-Encoding", b"chunked"),
                                             (b"Content-Type", http.FORM)])
    body = b"4\r\nq=%2\r\n6\r\n7or1=1\r\n0\r\n\r\n"
    request = head + body
    env.send(env.flow_beats(0x70, request, cuts=[]))
    for offset in range(len(head) + 3, len(head) + 14):
        flow = 0x71 + offset - len(head)
        first, second = env.flow_segments(flow, request, cuts=[offset], close=True)
        env.send(first)
        for segment in env.other_flows(2, exclude=range(0x70, 0x90)):
            env.send(segment)
        env.send(second)
    await env.drain()
    env.check()


@cocotb.test()
async def test_non_utf8_escapes(dut):
    env = TjwEnv(dut, seed=38)
    await env.setup()
    env.send(env.flow_beats(0x80, http.get(b"/s?q=%E9t%E9") + http.get(b"/%C3%A9t%c3%a9/%ff%FE%zz%4")))
    await env.drain()
    env.check()


@cocotb.test()
async def test_long_cookie_then_injection(dut):
    env = TjwEnv(dut, seed=41)
    await env.setup()
    cookie = b"Cookie: session=" + b"ab" * 4492
    assert len(cookie) == 9000
    first = b"GET /home HTTP/1.1\r\nHost: h\r\n" + cookie + b"\r\n\r\n"
    second = http.get(b"/item?id=1%27+union+select+password+from+users--")
    env.send(env.flow_beats(0x90, first + second))
    await env.drain()
    env.check()
    flags = [verdict.flags for verdict in env.verdicts(0x90)]
    assert flags == [regs.MALFORMED_LINE, 0], f"flags {flags}"


@cocotb.test()
async def test_chunk_then_trailer(dut):
    env = TjwEnv(dut, seed=42)
    await env.setup()
    request = http.chunked(b"/t", [b"union"], trailers=[(b"select", b"1")], form=False)
    env.send(env.flow_beats(0x91, request))
    for cut in (request.index(b"0\r\n"), request.index(b"select")):
        env.send(env.flow_beats(0x92, request, cuts=[cut]))
    await env.drain()
    env.check()


@cocotb.test()
async def test_release_during_tvalid_gap(dut):
    env = TjwEnv(dut, seed=43)
    await env.setup()
    # Flow 0xA0 holds image 0, then image 1 becomes active
    env.send(env.flow_beats(0xA0, b"GET /old?q=abc HTTP/1.1\r\n"))
    await env.drain()
    await env.load_and_commit(1, traffic.random_image(9, env.dict_addr_width))

    # Flow 0xA1's segment pauses between its beats while the sweep runs
    request = http.post(b"/new", b"a=" + b"b" * 200)
    beats = env.flow_beats(0xA1, request, cuts=[])
    env.send(beats[:3])
    await env.source.wait()
    env.source.pause = True
    env.send(beats[3:])
    env.scoreboard.parking = True
    await env.reg_write(regs.DICT_RELEASE, 1)
    await env.wait_cycles(400)
    env.source.pause = False
    await env.source.wait()
    await env.wait_cycles(2)
    env.model_release()
    await env.poll(regs.STATUS, regs.STATUS_RELEASE_BUSY, 0)
    env.send(env.flow_beats(0xA0, b"Host: h\r\n\r\n" + http.get(b"/after"), open=False))
    await env.drain()
    env.scoreboard.parking = False
    env.check()
    assert [verdict.flags for verdict in env.verdicts(0xA0)] == [regs.TRUNCATED | regs.EXPIRED, 0]
    assert [verdict.flags for verdict in env.verdicts(0xA1)] == [0]


@cocotb.test()
async def test_transfer_encoding_lines(dut):
    env = TjwEnv(dut, seed=44)
    await env.setup()
    body = b"5\r\nq=abc\r\n0\r\n\r\n"
    gzip_then_chunked = (http.request_head(b"POST", b"/g", [(b"Host", b"h"), (b"Transfer-Encoding", b"gzip"),
                                                             (b"Transfer-Encoding", b"chunked")]) + body)
    lengths_then_chunked = (http.request_head(b"POST", b"/l", [(b"Content-Length", b"5"),
                                                                (b"Content-Length", b"7"),
                                                                (b"Transfer-Encoding", b"chunked")]) + body)
    env.send(env.flow_beats(0xB0, gzip_then_chunked + http.get(b"/next")))
    env.send(env.flow_beats(0xB1, lengths_then_chunked + http.get(b"/next")))
    await env.drain()
    env.check()
    for flow in (0xB0, 0xB1):
        assert [verdict.flags for verdict in env.verdicts(flow)] == [0, 0], f"flow {flow:#x}"


@cocotb.test()
async def test_huge_tokens(dut):
    """Tokens of 65,535 and 65,537 bytes; the length saturates for the check and the hash."""
    env = TjwEnv(dut, seed=45)
    await env.setup()
    await env.reg_write(regs.MIN_TOKEN_LEN, 65535)
    for flow, length in ((0xC0, 65535), (0xC1, 65537), (0xC2, 65534)):
        env.send(env.flow_beats(flow, http.post(b"/big", b"a" * length, form=False), low=1460, high=1460))
    await env.drain(limit=20000)
    await env.check_counters()
    env.check()
    tokens = [[verdict.tokens for verdict in env.verdicts(flow)] for flow in (0xC0, 0xC1, 0xC2)]
    assert tokens == [[1], [1], [0]], f"kept tokens {tokens}"
