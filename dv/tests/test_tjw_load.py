"""Commits and release sweeps under load, counter high words, and resets in the middle of them."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv
from test_tjw_targets import ACCEPT_TARGET, FlowStreams, bounded_request

# Beats taken between the window's opening and the commit write. At most this many beats wait
# between s_axis_seg and the framer's state step, where a request samples the active image, so
# a request that started before them was framed before the write.
WINDOW_BEATS = 11
WARM_UP_BEATS = 2000
SEGMENT_BYTES = (64, 1460)

# Cycles a counter may lag the testbench's own count of its events
COUNTER_LAG = 16


class Feeder:
    """Keeps s_axis_seg offered on every cycle with the first target's load, on a set of flows."""

    def __init__(self, env, flows, depth=1200):
        self.env = env
        self.streams = FlowStreams(env, lambda: bounded_request(env))
        self.flows = list(flows)
        self.depth = depth
        self.running = False
        self.task = None

    def beats(self, count):
        beats = []
        while len(beats) < count:
            flow = self.env.rng.choice(self.flows)
            beats += self.streams.segment(flow, self.env.rng.randint(*SEGMENT_BYTES))
        return beats

    def start(self):
        self.running = True
        self.env.send(self.beats(self.depth))
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while self.running:
            await self.env.wait_cycles(32)
            if self.running and self.env.source.count() < self.depth // 2:
                self.env.send(self.beats(self.depth // 2))

    async def stop(self):
        self.running = False
        await self.env.source.wait()

    async def warm_up(self, beats=WARM_UP_BEATS):
        target = self.env.accepted_beats + beats
        while self.env.accepted_beats < target:
            await self.env.wait_cycles(50)


class Span:
    """Beats taken over a stretch of cycles."""

    def __init__(self, env):
        self.env = env
        self.cycle = env.cycle
        self.beats = env.accepted_beats
        self.offered = env.offered_cycles

    def figures(self):
        cycles = self.env.cycle - self.cycle
        beats = self.env.accepted_beats - self.beats
        return cycles, beats, self.env.offered_cycles - self.offered


def holding_requests(env, flows, first=True):
    """One segment per flow: optionally a whole request, then the head of another.
    Returns the segments and the rest of each cut request."""
    segments, tails = {}, {}
    for flow in flows:
        whole = bounded_request(env) if first else b""
        cut_request = bounded_request(env)
        cut = env.rng.randint(8, len(cut_request) - 8)
        segments[flow] = [traffic.segment_beats(flow, whole + cut_request[:cut], open=True)]
        tails[flow] = cut_request[cut:]
    return segments, tails


def switch_order(choices, new_image):
    """Requests that hold the old image after one that holds the new image, in start order."""
    seen_new = False
    late = 0
    for _, image in choices:
        if image == new_image:
            seen_new = True
        elif image == 1 - new_image and seen_new:
            late += 1
    return late


@cocotb.test()
async def test_release_sweep_under_load(dut):
    """A sweep that expires requests on the inactive image while other flows run at full load."""
    env = TjwEnv(dut, seed=82)
    await env.setup()
    await env.load_image(1, traffic.random_image(13, env.dict_addr_width))
    flows = env.rng.sample(range(env.flows), env.flows)
    old_flows, new_flows, load_flows = flows[:96], flows[96:128], flows[128:]

    segments, tails = holding_requests(env, old_flows)
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()
    await env.commit(1)
    segments, new_tails = holding_requests(env, new_flows)
    tails.update(new_tails)
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()

    feeder = Feeder(env, load_flows)
    feeder.start()
    await feeder.warm_up()
    span = Span(env)
    env.scoreboard.parking = True
    await env.reg_write(regs.DICT_RELEASE, 1)
    expired = env.model_release()
    await env.poll(regs.STATUS, regs.STATUS_RELEASE_BUSY, 0, limit=5000)
    cycles, beats, offered = span.figures()
    await feeder.stop()

    # The rest of each cut request and one request more
    after = {}
    for flow in old_flows:
        after[flow] = env.flow_segments(flow, tails[flow] + bounded_request(env), open=False, close=True)
    for flow in new_flows:
        after[flow] = env.flow_segments(flow, tails[flow], open=False, close=True)
    env.send(traffic.interleave(after, env.rng))
    await env.drain(limit=100000)
    env.scoreboard.parking = False

    slow_ingress = await env.read_counter(regs.CNT_SLOW_INGRESS, check=False)
    rate = beats / cycles
    dut._log.info("sweep under load took %d cycles, beats accepted on %.4f of them (offered on %d), "
                  "SLOW_INGRESS %d", cycles, rate, offered, slow_ingress)
    await env.reg_read(regs.STATUS)
    await env.reg_read(regs.IRQ_STATUS)
    await env.reg_read(regs.DICT_REFCOUNT0)
    await env.reg_read(regs.DICT_REFCOUNT1)
    await env.check_counters()
    env.check()

    seen = [verdict for _, verdict in env.scoreboard.received if verdict.flags & regs.EXPIRED]
    dut._log.info("%d expired verdicts checked against the model, %d expected", len(seen), len(expired))
    assert len(expired) == len(old_flows), f"the model expired {len(expired)} requests"
    assert len(seen) == len(expired), f"{len(seen)} expired verdicts left"
    for flow in old_flows:
        flags = [verdict.flags for verdict in env.verdicts(flow)]
        images = [verdict.image for verdict in env.verdicts(flow)]
        assert flags == [0, regs.TRUNCATED | regs.EXPIRED, 0] and images == [0, 0, 1], \
            f"flow {flow:#x}: flags {flags} images {images}"
    for flow in new_flows:
        flags = [verdict.flags for verdict in env.verdicts(flow)]
        assert flags == [0, 0], f"flow {flow:#x} on the active image: flags {flags}"
    lost = cycles - beats
    assert slow_ingress <= env.flows, f"SLOW_INGRESS {slow_ingress} over {env.flows} flows"
    assert lost <= slow_ingress + (1 - ACCEPT_TARGET) * cycles, f"{lost} input cycles lost during the sweep"


class CounterTrace:
    """The model's value of one counter at every cycle."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.values = {}
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while self.running:
            self.values[self.env.cycle] = self.env.model.counters[self.index]
            await self.env.wait_cycles(1)

    def at(self, cycle):
        known = [c for c in self.values if c <= cycle]
        return self.values[max(known)] if known else 0

    def stop(self):
        self.running = False


async def read_pairs_during(env, index, busy, trace):
    """Low-then-high reads while busy() holds. Each pair must be one value the counter held
    between a little before the low read and its end."""
    pairs = []
    while busy():
        start = env.cycle
        low, _ = await env.reg_read(regs.counter(index), check=False)
        end = env.cycle
        high, _ = await env.reg_read(regs.counter(index) + 4, check=False)
        value = low | high << 32
        earliest, latest = trace.at(start - COUNTER_LAG), trace.at(end)
        if not earliest <= value <= latest:
            env.scoreboard.error(f"counter {index} read {high:#x}:{low:#010x} in cycles {start} to {end}, "
                                 f"the count went from {earliest:#x} to {latest:#x}")
        if pairs and value < pairs[-1][2]:
            env.scoreboard.error(f"counter {index} went back from {pairs[-1][2]:#x} to {value:#x}")
        pairs.append((start, end, value))
    return pairs


@cocotb.test()
async def test_counter_high_words(dut):
    """Carries into the high word, the high word latched by the low read, and reads across a carry."""
    env = TjwEnv(dut, seed=83)
    await env.start()
    near = 1 << 32
    env.send(env.flow_beats(0x101, http.get(b"/warm?up=1"), close=True))
    await env.drain()

    # Carry at a quiet point, on counters of bytes, verdicts and tokens
    request = http.get(b"/carry/into/the/high/word?first=one&second=two")
    for index, below in ((regs.CNT_BYTES, 100), (regs.CNT_REQUESTS, 2), (regs.CNT_VERDICTS, 1),
                         (regs.CNT_FLAG + 8, 3), (regs.CNT_TOKENS, 5)):
        before = await env.read_counter(index)
        env.deposit_counter(index, near - below)
        await env.wait_cycles(2)
        await env.read_counter(index)
        env.send(env.flow_beats(0x102, request * 4, close=True))
        await env.drain()
        after = await env.read_counter(index)
        dut._log.info("counter %d: %#x before, %#x after the carry", index, before, after)
        assert after >> 32 == (before >> 32) + 1, f"counter {index}: no carry into the high word ({after:#x})"

    # Reading the low word latches the high word
    env.deposit_counter(regs.CNT_BYTES, near - 64)
    await env.wait_cycles(2)
    low, _ = await env.reg_read(regs.counter(regs.CNT_BYTES))
    high_before = env.model.counter_high
    env.send(env.flow_beats(0x103, request, close=True))
    await env.drain()
    high, _ = await env.reg_read(regs.counter(regs.CNT_BYTES) + 4)
    assert env.model.counters[regs.CNT_BYTES] >> 32 == high_before + 1, "the request made no carry"
    assert high == high_before, f"high word {high:#x} changed after the low read {low:#x}"
    await env.read_counter(regs.CNT_BYTES)

    # Pairs read while the low word wraps, the wrap falling at a different point of each read
    stream = http.post(b"/stream", b"k=" + b"v" * 3000)
    tiny = b"A\n\n" * 300
    straddled = 0
    checked = 0
    for index, data, step in ((regs.CNT_BYTES, stream, 32), (regs.CNT_REQUESTS, tiny, 1)):
        trace = CounterTrace(env, index)
        for repeat in range(12):
            env.deposit_counter(index, near - step * (20 + repeat) - repeat % 3)
            await env.wait_cycles(2)
            env.send(env.flow_beats(0x110 + repeat, data, cuts=[], close=True))
            pairs = await read_pairs_during(env, index, lambda: env.scoreboard.pending or not env.source.idle(),
                                            trace)
            await env.drain()
            checked += len(pairs)
            base = (env.model.counters[index] >> 32) << 32
            straddled += sum(1 for start, end, _ in pairs
                             if trace.at(start - COUNTER_LAG) < base <= trace.at(end))
            await env.read_counter(index)
        trace.stop()
    dut._log.info("%d counter pairs read during traffic, %d of them while the low word wrapped",
                  checked, straddled)
    await env.check_counters()
    env.check()
    assert straddled >= 4, f"only {straddled} reads fell on a wrap"


@cocotb.test()
async def test_reset_mid_release(dut):
    """Reset while a sweep expires requests, a beat in the first cycle after it, then normal work."""
    env = TjwEnv(dut, seed=84)
    await env.setup()
    image = traffic.random_image(14, env.dict_addr_width)
    await env.load_image(1, image)
    flows = env.rng.sample(range(env.flows), 600)
    segments, tails = holding_requests(env, flows, first=False)
    env.send(traffic.interleave(segments, env.rng))
    await env.drain(limit=60000)
    await env.commit(1)

    # Reset once a quarter of the held requests expired
    env.scoreboard.parking = True
    await env.reg_write(regs.DICT_RELEASE, 1)
    env.model_release()
    expired = 0
    for _ in range(5000):
        expired = sum(1 for _, verdict in env.scoreboard.received if verdict.flags & regs.EXPIRED)
        if expired >= len(flows) // 4:
            break
        await env.wait_cycles(4)
    status, _ = await env.reg_read(regs.STATUS, check=False)
    dut._log.info("reset with the sweep running (STATUS %#x), %d of %d requests expired before it",
                  status, expired, len(flows))
    assert status & regs.STATUS_RELEASE_BUSY, "the sweep ended before the reset"

    # A request on a flow that was open, without open, in the first cycle after reset
    first = traffic.Beat(flows[0], b"GET /reset?q=1 HTTP/1.1\r\n\r\n", first=True, last=True)
    taken = await env.reset(first_beat=first)
    mark = len(env.scoreboard.received)
    env.scoreboard.parking = False
    assert taken == 1, f"the first beat after reset was taken in cycle {taken}"
    await after_reset(env, dut)

    # The sweep does not come back, and a new one runs to its end
    await env.wait_cycles(3000)
    await env.reg_read(regs.IRQ_STATUS)
    await env.reg_read(regs.STATUS)
    await env.load_and_commit(1, image)
    later = {}
    for index, flow in enumerate(flows[:64]):
        data = tails[flow] + http.random_request(env.rng) if index % 2 else http.random_request(env.rng)
        later[flow] = env.flow_segments(flow, data, open=bool(index % 4 == 0), close=bool(index % 3))
    env.send(traffic.interleave(later, env.rng))
    await env.drain()
    await env.release()
    await env.drain()
    env.scoreboard.parking = False
    await env.reg_read(regs.IRQ_STATUS)
    await env.reg_read(regs.DICT_REFCOUNT1)
    await env.check_counters()
    env.check()
    after = [verdict for _, verdict in env.scoreboard.received[mark:] if verdict.flow == flows[0]]
    assert after and after[0].request == 0 and after[0].flags == regs.NO_DICT, f"after reset: {after[:2]}"


async def after_reset(env, dut):
    """State after reset against the model: the first beat's verdict, registers and counters."""
    await env.drain()
    for address in (regs.STATUS, regs.DICT_ACTIVE, regs.DICT_VALID, regs.DICT_REFCOUNT0, regs.DICT_REFCOUNT1,
                    regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.CONTROL, regs.SECTION_MASK, regs.MIN_TOKEN_LEN,
                    regs.thresh(0), regs.delim_class(ord("/"))):
        await env.reg_read(address)
    await env.check_counters()
    verdicts = [verdict for _, verdict in env.scoreboard.received[-1:]]
    dut._log.info("first verdict after reset: %s", verdicts)


@cocotb.test()
async def test_reset_mid_commit(dut):
    """Reset while a commit waits for the loader with bursts in flight, then the first cycle after it."""
    env = TjwEnv(dut, seed=85)
    await env.setup()
    segments, tails = holding_requests(env, env.rng.sample(range(env.flows), 64))
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()

    image = traffic.random_image(15, env.dict_addr_width)
    channel = env.dict_master.w_channel
    channel.queue_occupancy_limit = -1
    writes = [cocotb.start_soon(env.dict_write(address, chunk))
              for address, chunk in traffic.bursts(regs.image_base(1), image, beats=16)[:48]]
    while sum(1 for write in writes if write.done()) < 4:
        await env.wait_cycles(4)
    await env.reg_write(regs.DICT_COMMIT, 1, expect_resp=regs.OKAY, model=False)
    status, _ = await env.reg_read(regs.STATUS, check=False)
    answered = sum(1 for write in writes if write.done())
    dut._log.info("reset with STATUS %#x, %d of %d bursts answered", status, answered, len(writes))
    pending = regs.STATUS_COMMIT_PENDING | regs.STATUS_LOADER_BUSY
    assert status & pending == pending, "the commit was not waiting for the loader at the reset"

    flow = next(iter(tails))
    first = traffic.Beat(flow, b"GET /x HTTP/1.1\r\n\r\n", first=True, last=True, open=True)
    taken = await env.reset(first_beat=first)
    mark = len(env.scoreboard.received)
    channel.queue_occupancy_limit = 2
    for write in writes:
        if not write.done():
            write.cancel()
    assert taken == 1, f"the first beat after reset was taken in cycle {taken}"
    await after_reset(env, dut)

    # The commit is gone for good, and a new load and commit work
    await env.wait_cycles(2000)
    await env.reg_read(regs.DICT_ACTIVE)
    await env.reg_read(regs.IRQ_STATUS)
    await env.reg_read(regs.STATUS)
    await env.load_and_commit(1, image)
    later = {flow: env.flow_segments(flow, tails[flow] + http.random_request(env.rng), open=False, close=True)
             for flow in tails}
    env.send(traffic.interleave(later, env.rng))
    await env.drain()
    await env.reg_read(regs.DICT_VALID)
    await env.check_counters()
    env.check()
    after = [verdict for _, verdict in env.scoreboard.received[mark:] if verdict.flow == flow]
    assert len(after) >= 2 and after[0].flags == regs.NO_DICT, f"flow {flow:#x} after reset: {after}"
    assert all(verdict.image == 1 and not verdict.flags & regs.NO_DICT for verdict in after[1:]), \
        f"flow {flow:#x} after reset: {after}"


@cocotb.test()
async def test_commit_under_load(dut):
    """Load the inactive image and commit it while every cycle offers a beat of 4,096 flows."""
    env = TjwEnv(dut, seed=81)
    await env.setup()
    feeder = Feeder(env, range(env.flows))
    feeder.start()
    await feeder.warm_up()

    span = Span(env)
    await env.load_image(1, traffic.random_image(12, env.dict_addr_width))
    load_cycles = env.cycle - span.cycle
    commit_start = env.cycle
    window = env.open_window(1)
    window_start = env.accepted_beats
    while env.accepted_beats < window_start + WINDOW_BEATS:
        await env.wait_cycles(1)
    await env.reg_write(regs.DICT_COMMIT, 1, expect_resp=regs.OKAY, model=False)
    write_cycle = env.cycle
    for _ in range(200):
        active, _ = await env.reg_read(regs.DICT_ACTIVE, check=False)
        if active == 1:
            break
    env.close_window()
    cycles, beats, offered = span.figures()
    window_cycles = env.cycle - commit_start
    await env.poll(regs.STATUS, regs.STATUS_COMMIT_PENDING, 0)
    busy_latencies = list(env.scoreboard.latencies)

    # Finish the flows whose requests started in the window
    await feeder.stop()
    for flow in sorted(window.waiting):
        env.send(feeder.streams.finish(flow))
    await env.drain(limit=100000)

    choices = window.choices()
    old = sum(1 for _, image in choices if image == 0)
    new = sum(1 for _, image in choices if image == 1)
    same = sum(1 for _, image in choices if image is None)
    missing = sum(1 for _, image in choices if image == "missing")
    late = switch_order(choices, 1)
    rate = beats / cycles
    dut._log.info("image load %d cycles, commit write %d cycles after the window opened, window %d cycles",
                  load_cycles, write_cycle - commit_start, window_cycles)
    dut._log.info("beats accepted on %.4f of %d cycles of load and commit (offered on %d), target %.2f",
                  rate, cycles, offered, ACCEPT_TARGET)
    dut._log.info("%d requests started in the window: %d old image, %d new image, %d the same on both, "
                  "%d never left, %d old after new", len(choices), old, new, same, missing, late)
    dut._log.info("worst verdict latency during load and commit %s cycles",
                  max(busy_latencies) if busy_latencies else None)
    await env.reg_read(regs.DICT_ACTIVE)
    await env.reg_read(regs.DICT_VALID)
    await env.reg_read(regs.DICT_REFCOUNT0)
    await env.reg_read(regs.DICT_REFCOUNT1)
    await env.check_counters()
    env.check()
    assert offered == cycles, f"the source offered beats on {offered} of {cycles} cycles"
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles during load and commit"
    assert choices, "no request started in the window"
    assert not missing, f"{missing} requests of the window never left"
    assert not late, f"{late} requests held the old image after one held the new image"
