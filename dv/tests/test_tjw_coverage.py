"""Directed cases for lines and branches the other top-level tests leave unexercised."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv


def head(lines):
    return b"\r\n".join(lines) + b"\r\n\r\n"


@cocotb.test()
async def test_queued_dictionary_bursts(dut):
    """Short bursts issued at once, so addresses queue ahead of their data."""
    env = TjwEnv(dut, seed=71)
    await env.setup()
    image = traffic.random_image(21, env.dict_addr_width)
    base = regs.image_base(1)

    # The driver queues only two data beats by default, which keeps addresses in step with data
    channel = env.dict_master.w_channel
    channel.queue_occupancy_limit = -1
    for beats in (1, 4, 1, 2):
        writes = [cocotb.start_soon(env.dict_write(address, chunk))
                  for address, chunk in traffic.bursts(base, image[:512], beats=beats)]
        for write in writes:
            await write
    channel.queue_occupancy_limit = 2

    await env.load_image(1, image)
    await env.commit(1)
    requests = [http.get(b"/queued?user=admin&id=7"), http.post(b"/form", b"q=select+*+from+t")]
    env.send(env.flow_beats(0x123, b"".join(requests)))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_many_ends_in_one_beat(dut):
    """Five or more request ends in one beat, and a close that brings a fifth marker."""
    env = TjwEnv(dut, seed=72)
    await env.setup()

    # Ten three-byte requests in one beat
    env.send(env.flow_beats(0x21, b"A\n\n" * 10, cuts=[]))
    await env.drain()

    # Four ends, then a request cut by the close in the same beat
    env.send(env.flow_beats(0x22, b"A\n\n" * 4 + b"GET /open", cuts=[], close=True))
    await env.drain()

    await env.check_counters()
    env.check()
    assert len(env.verdicts(0x21)) == 10
    assert env.verdicts(0x22)[-1].flags & regs.TRUNCATED


@cocotb.test()
async def test_length_and_type_values(dut):
    """Content-Length and Content-Type values at the edges of their rules."""
    env = TjwEnv(dut, seed=73)
    await env.setup()
    cases = {
        # Trailing blanks after the digits
        0x31: head([b"POST /a HTTP/1.1", b"Content-Length: 7 \t "]) + b"x=1&y=2",
        # One past 2^32 - 1
        0x32: head([b"POST /b HTTP/1.1", b"Content-Length: 4294967296"]) + b"z=3",
        # A CR inside the media type keeps it from matching
        0x33: head([b"POST /c HTTP/1.1", b"Content-Length: 9",
                    b"Content-Type: application/x-www-form-urlencoded\r;charset=utf-8"]) + b"a+b=c+d+e",
        # A coding longer than the match window, then chunked
        0x34: head([b"POST /d HTTP/1.1", b"Transfer-Encoding: " + b"x" * 70 + b", chunked"])
        + b"4\r\nk=v+\r\n0\r\n\r\n",
        # A media type longer than the match window
        0x35: head([b"POST /e HTTP/1.1", b"Content-Length: 5",
                    b"Content-Type: application/x-www-form-urlencoded" + b"x" * 40]) + b"a+b=c",
    }
    for flow, data in cases.items():
        env.send(env.flow_beats(flow, data + http.get(b"/after"), close=True))
    await env.drain()
    await env.check_counters()
    env.check()
    assert env.verdicts(0x32)[0].flags & regs.MALFORMED_LENGTH


@cocotb.test()
async def test_bad_chunk_sizes(dut):
    """Chunk-size lines that overflow or carry a stray byte after the digits."""
    env = TjwEnv(dut, seed=74)
    await env.setup()
    start = head([b"POST /up HTTP/1.1", b"Transfer-Encoding: chunked"])
    cases = {
        0x41: start + b"100000000\r\n" + b"q" * 16,
        0x42: start + b"5x\r\nhello\r\n0\r\n\r\n",
        0x43: start + b"000000000005;ext=1\r\nhello\r\n0\r\n\r\n",
    }
    for flow, data in cases.items():
        env.send(env.flow_beats(flow, data + http.get(b"/after"), close=True))
    await env.drain()
    await env.check_counters()
    env.check()
    assert env.verdicts(0x41)[0].flags & regs.MALFORMED_CHUNK
    assert env.verdicts(0x42)[0].flags & regs.MALFORMED_CHUNK


@cocotb.test()
async def test_held_escape_fills_two_beats(dut):
    """A beat that ends in an unfinished escape, followed at once by a full beat.

    The held bytes and the next beat make 34 normalized bytes on top of a 30-byte residual, so
    two whole output beats leave together.
    """
    env = TjwEnv(dut, seed=75)
    await env.setup()
    segments = []
    for index, flow in enumerate(range(0x50, 0x58)):
        first = b"GET /" + b"a" * 25 + b"%4"
        second = b"z" + bytes([0x62 + index % 20]) * 40
        data = first + second + b" HTTP/1.1\r\n\r\n"
        segments += env.flow_segments(flow, data, cuts=[], close=True)
    for segment in segments:
        env.send(segment)
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_front_tail_flushes(dut):
    """Every length of the front half's held escape, 1 to 8, ended by a section change in the
    next beat or the flow's next segment, and by a request end right behind it."""
    env = TjwEnv(dut, seed=74)
    await env.setup()
    await env.reg_write(regs.NORM_CTRL, regs.NORM_PCT_NESTED)
    beat = traffic.BEAT_BYTES
    other = 0x7F0
    flow = 0x140
    for sequence in (b"%25%34%31", b"%%34%31", b"%254%31"):
        for length in range(1, len(sequence)):
            prefix = sequence[:length]

            # A URI run that ends in the prefix at a beat end, SEP opening the next beat
            head = b"GET /"
            first = head + b"a" * ((-len(head) - len(prefix)) % beat) + prefix
            rest = b" HTTP/1.1\r\n\r\n"
            env.send(traffic.segment_beats(flow, first + rest, open=True, close=True))
            env.send(traffic.segment_beats(flow + 1, first, open=True))
            env.send(traffic.segment_beats(other, http.get(b"/between"), open=True, close=True))
            env.send(traffic.segment_beats(flow + 1, rest, close=True))

            # A form body that ends in the prefix, with no close on its beat
            env.send(traffic.segment_beats(flow + 2, http.post(b"/e", b"v=" + prefix), open=True))
            flow += 3
    await env.drain()
    await env.check_counters(regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED])
    env.check()
