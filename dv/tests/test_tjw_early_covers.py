"""Directed early verdict cases for releases, credits and markers that meet in one cycle."""

import cocotb
from cocotb.triggers import RisingEdge

import tjw_regs as regs
import tjw_traffic as traffic
from test_tjw_early import END_FLAGS, SQL, early, finish, pick_flows, segment, sql_form
from test_tjw_encoded import body_head
from tjw_env import TjwEnv

# Class 2 wins every request with a counted token, and its score saturates after 66,052 tokens
IMAGE_WEIGHTS = ([1, 2, 255, 3, 1, 2, 1, 3], [2, 1, 200, 1, 3, 1, 2, 1])
SATURATING_TOKENS = 66100

# Verdict FIFO entries and credits (TJW_CREDITS)
CREDITS = 64


async def start(env, early_ctrl=1 << 2):
    await env.start()
    await env.load_and_commit(0, image(env, 0))
    await env.reg_write(regs.EARLY_CTRL, early_ctrl)


def image(env, number):
    codebook = [[255] * 8] + [[weight] * 8 for weight in IMAGE_WEIGHTS[number]]
    return traffic.uniform_image((1 << 72) - 1, codebook, env.dict_addr_width)


def rest_tokens(count):
    """A body's rest that ends the token before it and holds count one-character tokens."""
    return b"&" + b"&".join(b"t" for _ in range(count))


# Saturation

@cocotb.test()
async def test_saturated_early_verdict(dut):
    """A class score saturates within one segment. Its check sends an early verdict with SATURATED
    and raises IRQ_SATURATED, and the close behind it sends nothing."""
    env = TjwEnv(dut, seed=501)
    await start(env)
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_SATURATED)
    flow = env.rng.randrange(env.flows)
    body = b"a&" * SATURATING_TOKENS
    env.send(segment(flow, body_head(len(body) + 4, True) + body, open=True))
    await env.drain(limit=40000)
    status, _ = await env.reg_read(regs.IRQ_STATUS)

    env.send(segment(flow, b"", close=True))
    await finish(env)
    verdicts = env.verdicts(flow)
    assert [verdict.flags for verdict in verdicts] == [regs.EARLY | regs.SATURATED], f"{verdicts}"
    assert verdicts[0].tokens == 0xFFFF and verdicts[0].scores[2] == 0xFFFFFFFF, f"{verdicts[0]}"
    assert status & regs.IRQ_SATURATED, f"IRQ_STATUS {status:#x}"
    assert await env.read_counter(regs.CNT_EARLY_ENDED) == 1


# Markers of one beat

@cocotb.test()
async def test_four_ends_and_a_check_in_one_beat(dut):
    """Tiny pipelined requests: a beat holds four request ends and leaves a fifth request open at
    the segment end, so the framer splits it. The first request of the beat starts in it or in the
    flow's previous segment."""
    env = TjwEnv(dut, seed=502)
    await start(env)
    await env.reg_write(regs.CONTROL, regs.CONTROL_COUNTER_CLEAR)
    flows = pick_flows(env, 16)
    for index, flow in enumerate(flows):
        if index % 2:
            env.send(segment(flow, b"GET /a", open=True))
            env.send(segment(flow, b"\n\n" + b"B\n\n" * 3 + b"C"))
        else:
            env.send(segment(flow, b"D\n\n", open=True))
            env.send(segment(flow, b"A\n\n" * 4 + b"C"))
        env.send(segment(flow, b"\n\n", close=True))
    await finish(env)
    for index, flow in enumerate(flows):
        assert len(env.verdicts(flow)) == (5 if index % 2 else 6), f"flow {flow:#x}: {env.verdicts(flow)}"
    slow = await env.read_counter(regs.CNT_SLOW_FRAMER, check=False)
    assert slow == len(flows), f"SLOW_FRAMER {slow}, {len(flows)} beats with four ends and a check"


# Skipped records beside verdicts

@cocotb.test()
async def test_skipped_end_then_verdict(dut):
    """A segment ends a request that had its early verdict and holds the whole next request, with
    few tokens, so both records reach the decision unit in one cycle on an idle port."""
    env = TjwEnv(dut, seed=503)
    await start(env)
    flows = pick_flows(env, 12)
    for index, flow in enumerate(flows):
        tokens = index % 4
        request, cut = sql_form(b"v=1", rest_tokens(tokens))
        env.send(segment(flow, request[:cut], open=True))
        await env.drain()
        rest = request[cut:] + (b"A\n\n" if index % 3 else b"GET / HTTP/1.1\r\n\r\n")
        env.send(segment(flow, rest, close=True))
        await env.drain()
    await finish(env)
    for flow in flows:
        verdicts = env.verdicts(flow)
        assert [(verdict.request, early(verdict)) for verdict in verdicts] == [(0, True), (1, False)], \
            f"flow {flow:#x}: {verdicts}"


def pair_rests(rng, count):
    """Rests of the first and second flow of each pair: the first long enough that its end shares
    a lane group with the second flow's segment."""
    rests = []
    for number in range(count):
        rests.append((rest_tokens(8 + number % 24), rest_tokens(rng.randrange(4))))
    return rests


@cocotb.test()
async def test_two_skipped_ends_beside_a_verdict(dut):
    """Pairs of flows whose early-verdicted requests end in back-to-back segments, so that both
    skipped ends share a lane group, behind tiny requests of other flows that keep the verdict FIFO
    busy under backpressure. The pairs hold image 0, or image 0 and image 1, and the tiny requests
    hold image 1."""
    env = TjwEnv(dut, seed=504)
    await start(env)
    count = 32
    rests = pair_rests(env.rng, count)
    flows = pick_flows(env, 2 * count + 64)
    pairs = [(flows[2 * number], flows[2 * number + 1]) for number in range(count)]
    fillers = flows[2 * count:]
    requests = {}
    for (first, second), (first_rest, second_rest) in zip(pairs, rests):
        requests[first] = sql_form(b"v=1", first_rest)
        requests[second] = sql_form(b"w=2", second_rest)

    # Early verdicts on image 0, then on image 1 for every other pair's second flow
    late = {second for number, (_, second) in enumerate(pairs) if number % 2}
    for flow, (request, cut) in requests.items():
        if flow not in late:
            env.send(segment(flow, request[:cut], open=True))
    await env.drain()
    await env.load_and_commit(1, image(env, 1))
    for flow in late:
        request, cut = requests[flow]
        env.send(segment(flow, request[:cut], open=True))
    await env.drain()

    # Tiny requests ahead of every pair, with the port held back often
    env.set_backpressure(0.6)
    for number, (first, second) in enumerate(pairs):
        for filler in env.rng.sample(fillers, 3):
            env.send(segment(filler, b"A\n\n" * env.rng.randint(1, 3), open=True, close=True))
        for flow in (first, second):
            request, cut = requests[flow]
            env.send(segment(flow, request[cut:]))
    await finish(env)

    for flow in requests:
        assert [early(verdict) for verdict in env.verdicts(flow)] == [True], f"flow {flow:#x}: {env.verdicts(flow)}"
    images = [env.verdicts(second)[0].image for _, second in pairs]
    assert images == [number % 2 for number in range(count)], f"images {images}"
    assert await env.read_counter(regs.CNT_EARLY_ENDED) == len(requests)


@cocotb.test()
async def test_empty_reopen_after_an_early_verdict(dut):
    """Requests whose check fires, then an open of each flow on an empty beat that also closes
    it. The open ends the request, whose end sends nothing, and the empty life sends nothing. The
    port checker counts the empty life as one that can't hold a request 0."""
    env = TjwEnv(dut, seed=508)
    await start(env)
    flows = pick_flows(env, 8)
    for index, flow in enumerate(flows):
        request, cut = sql_form(b"v=1", rest_tokens(index))
        env.send(segment(flow, request[:cut], open=True))
    await env.drain()

    for flow in flows:
        env.send(segment(flow, b"", open=True, close=True))
    await finish(env)
    for flow in flows:
        verdicts = env.verdicts(flow)
        assert [(verdict.request, early(verdict)) for verdict in verdicts] == [(0, True)], \
            f"flow {flow:#x}: {verdicts}"
    assert await env.read_counter(regs.CNT_EARLY_ENDED) == len(flows)


# Three credits and three releases in one cycle

def fifo_count(dut):
    """Records in the decision unit's FIFO, from its pointers, which run over twice its depth."""
    write = dut.u_decision.write_ptr_reg.value
    read = dut.u_decision.read_ptr_reg.value
    if not (write.is_resolvable and read.is_resolvable):
        return 0
    return (int(write) - int(read)) % (2 * CREDITS)


async def count_three_in_a_cycle(dut, counts):
    """Cycles in which the decision unit returns three credits and releases three references."""
    while True:
        await RisingEdge(dut.clk)
        credits = dut.u_decision.credit_return.value
        releases = dut.u_decision.img_release.value
        if credits.is_resolvable and int(credits) == 3:
            counts["credits"] += 1
        if releases.is_resolvable and int(releases) == 0b111:
            counts["releases"] += 1


@cocotb.test()
async def test_three_credits_and_releases_in_one_cycle(dut):
    """Pairs of early-verdicted requests end in back-to-back segments. The first segment holds 65
    to 71 one-character tokens, more than the lane scheduler takes at the rate they come, so the
    second segment, a single token, waits in its window and joins the first one's last group, and
    both skipped ends reach the decision unit in one cycle. Before each pair, tiny requests fill the
    verdict FIFO to two credits short while the port is held, and the port opens once the pair is
    in. A verdict then leaves and another is taken in every cycle for longer than the pair's way
    through the pipeline, so the pair's group returns three credits and releases three image
    references in one cycle."""
    env = TjwEnv(dut, seed=509)
    await start(env)
    count = 7
    flows = pick_flows(env, 2 * count + count * CREDITS)
    pairs = [(flows[2 * number], flows[2 * number + 1]) for number in range(count)]
    fillers = iter(flows[2 * count:])
    requests = {}
    for number, (first, second) in enumerate(pairs):
        requests[first] = sql_form(b"v=1", rest_tokens(64 + number))
        requests[second] = sql_form(b"w=2", b"&")
    for flow, (request, cut) in requests.items():
        env.send(segment(flow, request[:cut], open=True))
    await env.drain()

    counts = {"credits": 0, "releases": 0}
    cocotb.start_soon(count_three_in_a_cycle(dut, counts))
    for first, second in pairs:
        # Two of the tiny requests wait in the output buffer, whose credits are back
        env.sink.pause = True
        for _ in range(CREDITS):
            env.send(segment(next(fillers), b"A\n\n", open=True, close=True))
        for _ in range(4000):
            if fifo_count(dut) >= CREDITS - 2:
                break
            await env.wait_cycles(1)
        assert fifo_count(dut) >= CREDITS - 2, f"{fifo_count(dut)} verdicts in the FIFO"

        beats = []
        for flow in (first, second):
            request, cut = requests[flow]
            beats += segment(flow, request[cut:])
        await env.send_wait(beats)
        env.set_backpressure(0)
        await env.drain()
    await finish(env)

    for flow in requests:
        verdicts = env.verdicts(flow)
        assert [early(verdict) for verdict in verdicts] == [True], f"flow {flow:#x}: {verdicts}"
    assert await env.read_counter(regs.CNT_EARLY_ENDED) == len(requests)
    dut._log.info("three credits in %d cycles, three releases in %d", counts["credits"], counts["releases"])
    assert counts["credits"] >= count and counts["releases"] >= count, f"{counts}"


# Ends after an early verdict

def cut_cases():
    """(name, first segment, options of the second, second segment) of form requests whose first
    segment's check fires with bytes held in both halves of the normalizer."""
    held = b"v=ab&#6%25%3"
    request, cut = sql_form(held, b"35;cd&w=1")
    first, rest = request[:cut], request[cut:]
    head = b"GET /x?q=1%27+union+select+password HTTP/1.1\r\nHost: h\r\nX-Held: " + b"ab&#x4%%3"
    return [
        ("last byte", first, {}, rest + b"A\n\n"),
        ("close", first, dict(close=True), b""),
        ("close in a token", first, dict(close=True), b"35;cd"),
        ("abort", first, dict(abort=True), b""),
        ("abort in a token", first, dict(abort=True), b"35;c"),
        ("line cut", head, {}, b"41;" + b"a" * 9000 + b"\r\n\r\nA\n\n"),
    ]


@cocotb.test()
async def test_ends_after_a_check_with_both_tails(dut):
    """Requests whose check fires while both halves of the normalizer hold bytes, then end by
    their last byte, a close, an abort, a line cut or the release sweep. No end sends a verdict or
    counts a flag or raises an interrupt, and every one counts in EARLY_ENDED."""
    env = TjwEnv(dut, seed=505)
    await start(env)
    await env.reg_write(regs.NORM_CTRL, regs.NORM_ALL)
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_ALL)
    cases = cut_cases()
    flows = pick_flows(env, len(cases) + 3)
    swept = flows[len(cases):]
    for (_, first, _, _), flow in zip(cases, flows):
        env.send(segment(flow, first, open=True))
    for flow in swept:
        env.send(segment(flow, cases[0][1], open=True))
    await env.drain()

    for (_, _, options, second), flow in zip(cases, flows):
        env.send(segment(flow, second, **options))
    await env.drain()

    # The sweep ends the requests still on image 0 once image 1 is active
    await env.load_and_commit(1, image(env, 1))
    await env.release()
    await env.drain()
    env.scoreboard.parking = False
    await finish(env)

    for (name, _, _, _), flow in zip(cases + [("sweep",) * 4] * len(swept), flows):
        verdicts = env.verdicts(flow)
        assert verdicts and early(verdicts[0]), f"{name}: {verdicts[:1]}"
        assert not any(verdict.flags & END_FLAGS for verdict in verdicts), f"{name}: an end's flags in a verdict"
    assert await env.read_counter(regs.CNT_EARLY_ENDED) == len(flows)
    for flag in range(6):
        assert await env.read_counter(regs.CNT_FLAG + flag) == 0, f"flag counter {flag} counted an end"
    status, _ = await env.reg_read(regs.IRQ_STATUS)
    assert not status & regs.IRQ_MALFORMED, f"IRQ_STATUS {status:#x}"


# Checks of one request, and EARLY_CTRL writes among checks

@cocotb.test()
async def test_two_checks_of_one_request_in_one_group(dut):
    """Two back-to-back segments of one flow leave the same request open, the first long enough
    that its check shares a lane group with the second one's. Only class 3 is enabled, so no check
    fires and each request gets its verdict at its end."""
    env = TjwEnv(dut, seed=506)
    await start(env, early_ctrl=1 << 3)
    flows = pick_flows(env, 24)
    bodies = {}
    for index, flow in enumerate(flows):
        pieces = [rest_tokens(8 + index), rest_tokens(index % 4), b"&end"]
        bodies[flow] = pieces
        head = body_head(len(SQL) + len(b"".join(pieces)), True) + SQL
        env.send(segment(flow, head, open=True))
    await env.drain()

    for flow in flows:
        first, second, _ = bodies[flow]
        env.send(segment(flow, first))
        env.send(segment(flow, second))
    await env.drain()
    for flow in flows:
        env.send(segment(flow, bodies[flow][2], close=True))
    await finish(env)
    for flow in flows:
        verdicts = env.verdicts(flow)
        assert [(verdict.cls, early(verdict)) for verdict in verdicts] == [(2, False)], f"flow {flow:#x}: {verdicts}"


@cocotb.test()
async def test_early_ctrl_written_among_checks(dut):
    """EARLY_CTRL is rewritten again and again while one-beat segments, each leaving its request
    open, stream through the framer, so the setting changes while check markers leave it. Both
    settings enable only classes that never win, so the verdicts do not depend on the timing."""
    env = TjwEnv(dut, seed=507)
    await start(env, early_ctrl=1 << 3)
    segments = {}
    for flow in pick_flows(env, 48):
        lines = [b"GET /p?q=%d HTTP/1.1\r\n" % flow] + [b"X-H%d: v%d\r\n" % (number, flow) for number in range(12)]
        lines.append(b"\r\n")
        segments[flow] = [segment(flow, line, open=index == 0, close=index == len(lines) - 1)
                          for index, line in enumerate(lines)]
    env.send(traffic.interleave(segments, env.rng))

    writes = 0
    while not env.source.empty() or env.source.active:
        await env.reg_write(regs.EARLY_CTRL, 1 << 3 | (writes % 2) << 7)
        writes += 1
    await finish(env)
    dut._log.info("%d EARLY_CTRL writes under traffic", writes)
    for flow in segments:
        verdicts = env.verdicts(flow)
        assert [(verdict.cls, early(verdict)) for verdict in verdicts] == [(2, False)], f"flow {flow:#x}: {verdicts}"
