"""Unit tests of the lane scheduler: conservation, order, flows, spacing, credits and null lanes."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

TOKEN_ENDS = 16
MARKERS = 4
MK_W = 82
CREDITS = 64
CHECK = 1 << 33
MOST_RETURNED = 3


def parameter(dut, name, default):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return default


def record_bits(tr_w):
    """Bigram and null bits of a token record: bigram at 3 * DAW + 2, null at the top."""
    address_width = (tr_w - 8) // 3
    return 1 << (3 * address_width + 2), 1 << (tr_w - 1)


def make_traffic(rng, flow_width, segments, tr_w, full_rate=0.2, empty_rate=0.15, max_beats=3,
                 bigram_rate=0.0, null_rate=0.0):
    """Record beats and the item stream they stand for: segment starts (with their flow, init,
    context and conn), tokens, markers. Every segment has a context of its own draw, which
    the lane scheduler only carries.
    A record is a bigram with bigram_rate when the record before it in the stream is a token
    record, so bigrams follow their second token as the hash unit sends them. A record that is
    not a bigram is a null key slot with null_rate, and a null slot forms no bigram."""
    beats = []
    items = []
    open_flows = set()
    bigram_bit, null_bit = record_bits(tr_w)
    for _ in range(segments):
        flow = rng.randrange(1 << flow_width)
        init = flow not in open_flows or rng.random() < 0.1
        conn = init and rng.random() < 0.7
        ctx = rng.randrange(1 << (flow_width + 1))
        open_flows.add(flow)
        count = 1 if rng.random() < 0.4 else rng.randint(1, max_beats)
        items.append(("segment", flow, int(init), ctx, int(conn)))
        after_token = False
        for number in range(count):
            roll = rng.random()
            if roll < empty_rate:
                slot_valid = 0
            elif roll < empty_rate + full_rate:
                slot_valid = (1 << TOKEN_ENDS) - 1
            else:
                slot_valid = rng.getrandbits(TOKEN_ENDS) & rng.getrandbits(TOKEN_ENDS)
            mark_count = rng.choice([0, 0, 0, 1, 1, 2, MARKERS]) if roll >= empty_rate else 0
            positions = sorted(rng.randint(0, TOKEN_ENDS) for _ in range(mark_count))
            slots = 0
            marks = 0
            flat = []
            for slot in range(TOKEN_ENDS + 1):
                for marker, position in enumerate(positions):
                    if position == slot:
                        value = (rng.getrandbits(MK_W) & ~0x3F) | position
                        marks |= value << (marker * MK_W)
                        flat.append(("mark", value >> 6, flow))
                        after_token = False
                if slot < TOKEN_ENDS and slot_valid >> slot & 1:
                    record = rng.getrandbits(tr_w) & ~(bigram_bit | null_bit)
                    if after_token and rng.random() < bigram_rate:
                        record |= bigram_bit
                    elif rng.random() < null_rate:
                        record |= null_bit
                    after_token = not record & (bigram_bit | null_bit)
                    slots |= record << (slot * tr_w)
                    flat.append(("token", record, flow))
            items.extend(flat)
            beats.append({
                "slot_valid": slot_valid, "slot": slots,
                "mark_valid": (1 << mark_count) - 1, "mark": marks,
                "flow": flow, "ctx": ctx, "first": int(number == 0),
                "last": int(number == count - 1), "init": int(init and number == 0),
                "conn": int(conn and number == 0), "close": 0,
            })
    return beats, items


class StartRule:
    """The segment start rule at the lane group port, written from the scoring unit's needs.

    Each start reads the scoring unit's context slices, and the store of the segment it leaves
    joins their write buffers three cycles after that read; a buffer retires one store in every
    cycle without a read. Counting as if every start read and stored, a start may go only while
    at most one store waits. A slice forwards a store to a lookup only up to the cycle after the
    lookup, so a start in the cycle after another is never of the flow that the other left. The
    first start after reset leaves no segment."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.waiting = 0
        self.starts = [False, False, False]  # starts one, two and three cycles ago
        self.left = None  # the flow that last cycle's start left

    def allows(self, flow):
        """Whether a start of flow may go in this cycle, and why not."""
        if self.waiting > 1:
            return False, f"start with {self.waiting} stores waiting"
        if self.starts[0] and self.left is not None and flow == self.left:
            return False, f"start of flow {flow:#x} in the cycle after a start that left it"
        return True, ""

    def step(self, start, flow=None, left=None):
        """One cycle: start is whether a segment starts, of flow, leaving the segment of flow
        left (None when it leaves none)."""
        self.waiting += int(self.starts[2]) - int(self.waiting > 0 and not start)
        self.starts = [start] + self.starts[:2]
        self.left = left if start else None


def reference_groups(items, lanes, credits=CREDITS, holds=None):
    """The groups of an item stream that is queued in full before the first cut, from the rules:
    a group is the longest head of the queue with up to lanes tokens, two markers paid for with
    credits (none come back here) and one segment, which the start rule may hold. Returns per
    cycle the group's item count and the flow of its segment start, or None, and adds the
    reason of every start that the rule holds to holds."""
    rule = StartRule()
    flow = None
    head = 0
    groups = []
    while head < len(items):
        tokens = marks = 0
        segment = None
        end = head
        while end < len(items):
            kind = items[end][0]
            if kind == "token":
                if tokens == lanes:
                    break
                tokens += 1
            elif kind == "mark":
                if marks == 2 or marks == credits:
                    break
                marks += 1
            else:
                if segment is not None:
                    break
                allowed, why = rule.allows(items[end][1])
                if not allowed:
                    if holds is not None:
                        holds.append(why)
                    break
                segment = items[end][1]
            end += 1
        credits -= marks
        rule.step(segment is not None, segment, flow)
        if segment is not None:
            flow = segment
        groups.append((end - head, segment))
        head = end
    return groups


class LaneBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = parameter(dut, "LANES", 8)
        self.address_width = parameter(dut, "DICT_ADDR_WIDTH", 11)
        self.flow_width = parameter(dut, "FLOW_ID_WIDTH", 12)
        self.tr_w = 3 * self.address_width + 8
        self.bigram_bit, self.null_bit = record_bits(self.tr_w)
        self.counted = [0, 0]
        self.nulls = 0
        self.items = []
        self.issued = []
        self.errors = []
        self.cycle = 0
        self.rule = StartRule()
        self.trace = []
        self.outstanding = 0
        self.decision_fifo = 0
        self.return_rate = 0.5
        self.returned = [0] * (MOST_RETURNED + 1)
        self.checks = 0
        self.flow = None
        self.ctx = None
        self.groups = 0
        self.slow_cycles = 0
        self.hold_rate = 0.0
        self.hold = 0
        self.holds = 0

    async def start(self):
        # Reset is driven before the first clock edge, so that edge already resets every register
        self.dut.clk.value = 0
        self.dut.rst_n.value = 0
        self.idle_inputs()
        self.dut.credit_return.value = 0
        self.dut.scrub_hold.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset()
        cocotb.start_soon(self.monitor())

    def idle_inputs(self):
        self.dut.s_rec_valid.value = 0
        for name in ("slot_valid", "slot", "mark_valid", "mark", "flow", "ctx", "first", "last",
                     "init", "conn", "close"):
            getattr(self.dut, "s_rec_" + name).value = 0

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            assert str(self.dut.s_rec_ready.value) == "0", "ready not low during reset"
            assert str(self.dut.m_grp_valid.value) in ("0", "x", "X"), "group during reset"
        self.dut.rst_n.value = 1
        self.outstanding = 0
        self.decision_fifo = 0
        self.rule.reset()
        self.flow = None
        await Timer(1, "ps")

    async def drive(self, beats, valid_rate=0.9):
        dut = self.dut
        for beat in beats:
            while True:
                if self.rng.random() < valid_rate:
                    for name, value in beat.items():
                        getattr(dut, "s_rec_" + name).value = value
                    dut.s_rec_valid.value = 1
                    taken = int(dut.s_rec_ready.value) == 1
                else:
                    dut.s_rec_valid.value = 0
                    taken = False
                await FallingEdge(dut.clk)
                if taken:
                    break
        dut.s_rec_valid.value = 0

    async def monitor(self):
        """Reads one group per cycle and returns credits from a model of the decision FIFO."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            pops = sum(self.rng.random() < self.return_rate for _ in range(MOST_RETURNED))
            pops = min(pops, self.decision_fifo)
            self.decision_fifo -= pops
            self.outstanding -= pops
            self.returned[pops] += 1
            dut.credit_return.value = pops
            held, self.hold = self.hold, int(self.rng.random() < self.hold_rate)
            dut.scrub_hold.value = self.hold
            if str(dut.rst_n.value) != "1":
                continue
            if int(dut.ev_slow.value):
                self.slow_cycles += 1
            if held:
                self.holds += 1
            if int(dut.m_grp_valid.value):
                if held:
                    self.errors.append(f"cycle {self.cycle}: group in the cycle after a scrub hold")
                self.group(dut)
            else:
                self.rule.step(False)
                self.trace.append((self.cycle, 0, None))
                if int(dut.ev_tokens.value) != 0 or int(dut.ev_bigrams.value) != 0:
                    self.errors.append(f"cycle {self.cycle}: ev_tokens or ev_bigrams without a group")

    def group(self, dut):
        self.groups += 1
        lane_valid = int(dut.m_grp_lane_valid.value)
        lanes = int(dut.m_grp_lane.value)
        mark_valid = int(dut.m_grp_mark_valid.value)
        marks = int(dut.m_grp_mark.value)
        start = int(dut.m_grp_start.value)
        switch = int(dut.m_grp_switch.value)
        count = bin(lane_valid).count("1")
        where = f"cycle {self.cycle}"
        if lane_valid != (1 << count) - 1:
            self.errors.append(f"{where}: lane_valid {lane_valid:#x} not dense")
        if mark_valid not in (0, 1, 3):
            self.errors.append(f"{where}: mark_valid {mark_valid:#x} not dense")
        records = [lanes >> (lane * self.tr_w) for lane in range(count)]
        nulls = sum(1 for record in records if record & self.null_bit)
        bigrams = sum(1 for record in records
                      if record & self.bigram_bit and not record & self.null_bit)
        self.nulls += nulls
        events = (int(dut.ev_tokens.value), int(dut.ev_bigrams.value))
        if events != (count - bigrams - nulls, bigrams):
            self.errors.append(f"{where}: ev_tokens, ev_bigrams {events} for {count} lanes, "
                               f"{bigrams} of them bigrams and {nulls} null")
        self.counted[0] += events[0]
        self.counted[1] += events[1]
        if start and switch:
            self.errors.append(f"{where}: start and switch in one group")
        mark_count = bin(mark_valid).count("1")
        segment_flow = None
        if start or switch:
            segment_flow = int(dut.m_grp_flow.value if start else dut.m_grp_switch_flow.value)
            allowed, why = self.rule.allows(segment_flow)
            if not allowed:
                self.errors.append(f"{where}: {why}")
        self.rule.step(bool(start or switch), segment_flow, self.flow)
        self.trace.append((self.cycle, count + mark_count + start + switch, segment_flow))
        self.outstanding += mark_count
        self.decision_fifo += mark_count
        if self.outstanding > CREDITS:
            self.errors.append(f"{where}: {self.outstanding} score records outstanding")

        flow = int(dut.m_grp_flow.value)
        ctx = int(dut.m_grp_ctx.value)
        if start:
            self.flow = flow
            self.ctx = ctx
            self.issued.append(("segment", flow, int(dut.m_grp_init.value),
                                int(dut.m_grp_ctx.value), int(dut.m_grp_conn.value)))
        elif (flow, ctx) != (self.flow, self.ctx):
            self.errors.append(f"{where}: group flow {flow:#x} context {ctx:#x} while segment of "
                               f"{self.flow} context {self.ctx}")
        markers = []
        for number in range(mark_count):
            value = marks >> (number * MK_W) & ((1 << MK_W) - 1)
            markers.append((value & 0xF, value >> 5 & 1, value >> 6))
            self.checks += int(bool(value & CHECK))
            if value >> 4 & 1:
                self.errors.append(f"{where}: marker bit 4 set")
            if value >> 5 & 1 and not switch:
                self.errors.append(f"{where}: marker after a switch that is not there")
        switch_pos = int(dut.m_grp_switch_pos.value)
        for position in range(self.lanes + 1):
            for lane_pos, after, tag in markers:
                if lane_pos == position and not after:
                    self.issued.append(("mark", tag, self.flow))
            if switch and switch_pos == position:
                self.flow = int(dut.m_grp_switch_flow.value)
                self.ctx = int(dut.m_grp_switch_ctx.value)
                self.issued.append(("segment", self.flow, int(dut.m_grp_switch_init.value),
                                    int(dut.m_grp_switch_ctx.value),
                                    int(dut.m_grp_switch_conn.value)))
            for lane_pos, after, tag in markers:
                if lane_pos == position and after:
                    self.issued.append(("mark", tag, self.flow))
            if position < count:
                record = lanes >> (position * self.tr_w) & ((1 << self.tr_w) - 1)
                self.issued.append(("token", record, self.flow))
        for lane_pos, _, _ in markers:
            if lane_pos > count:
                self.errors.append(f"{where}: marker after lane {lane_pos} of {count}")
        if switch and switch_pos > count:
            self.errors.append(f"{where}: switch after lane {switch_pos} of {count}")

    def compare(self):
        for number, (seen, expected) in enumerate(zip(self.issued, self.items)):
            if seen != expected:
                self.errors.append(f"item {number}: issued {seen} expected {expected}")
                break
        if len(self.issued) != len(self.items):
            self.errors.append(f"{len(self.issued)} items issued for {len(self.items)} entered")

    async def run(self, beats, items, valid_rate=0.9, drain=400):
        self.items.extend(items)
        await self.drive(beats, valid_rate)
        for _ in range(drain):
            await FallingEdge(self.dut.clk)
            if len(self.issued) >= len(self.items):
                break
        self.return_rate = 1.0
        for _ in range(2 * CREDITS + 10):
            await FallingEdge(self.dut.clk)
        self.compare()
        assert not self.errors, "\n".join(self.errors[:20])
        assert self.outstanding == 0, f"{self.outstanding} records still outstanding"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_first_cycle_after_reset(dut):
    """A beat offered in the first cycle after reset is taken and issued."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    assert int(dut.s_rec_ready.value) == 1, "ready low in the first cycle after reset"
    beats, items = make_traffic(bench.rng, bench.flow_width, 1, bench.tr_w, empty_rate=0.0)
    await bench.run(beats, items, valid_rate=1.0)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_random_streams(dut):
    """Random tokens, markers and segments with sparse credit returns."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 1)
    await bench.start()
    beats, items = make_traffic(bench.rng, bench.flow_width, 400, bench.tr_w)
    await bench.run(beats, items)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_full_beats(dut):
    """Sixteen tokens per beat at full input rate, the lanes are the limit."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 2)
    await bench.start()
    bench.return_rate = 1.0
    beats, items = make_traffic(bench.rng, bench.flow_width, 100, bench.tr_w, full_rate=0.9,
                                empty_rate=0.0, max_beats=6)
    await bench.run(beats, items, valid_rate=1.0)
    assert bench.slow_cycles > 0, "no held cycle counted with sixteen tokens per beat"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_empty_segments(dut):
    """Back-to-back one-beat segments, most of them empty, keep the segment start rule."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 3)
    await bench.start()
    beats, items = make_traffic(bench.rng, bench.flow_width, 300, bench.tr_w, empty_rate=0.7,
                                max_beats=1)
    await bench.run(beats, items, valid_rate=1.0)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_credit_starvation(dut):
    """No credits return for long stretches, nothing past the credits is issued."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 4)
    await bench.start()
    bench.return_rate = 0.0
    beats, items = make_traffic(bench.rng, bench.flow_width, 200, bench.tr_w, full_rate=0.05)
    bench.items.extend(items)
    driver = cocotb.start_soon(bench.drive(beats, 1.0))
    for _ in range(600):
        await FallingEdge(dut.clk)
    marks = sum(1 for item in items if item[0] == "mark")
    assert marks > CREDITS, "stream too short to run out of credits"
    assert bench.outstanding == CREDITS, f"{bench.outstanding} records issued without returns"
    bench.return_rate = 0.3
    await driver
    bench.items = bench.items[:0]
    await bench.run([], items, drain=4000)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_scrub_holds(dut):
    """Random scrub holds, some back to back, cost cycles but lose or reorder nothing."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 6)
    await bench.start()
    bench.hold_rate = 0.3
    beats, items = make_traffic(bench.rng, bench.flow_width, 300, bench.tr_w, full_rate=0.4)
    await bench.run(beats, items, valid_rate=1.0)
    assert bench.holds > 100, f"only {bench.holds} hold cycles"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with items queued, then a new stream passes from an empty queue and full credits."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 5)
    await bench.start()
    beats, _ = make_traffic(bench.rng, bench.flow_width, 60, bench.tr_w)
    bench.return_rate = 0.0
    driver = cocotb.start_soon(bench.drive(beats, 1.0))
    for _ in range(40):
        await FallingEdge(dut.clk)
    driver.cancel()
    bench.idle_inputs()
    await bench.reset()
    bench.issued = []
    bench.return_rate = 0.5
    beats, items = make_traffic(bench.rng, bench.flow_width, 200, bench.tr_w)
    await bench.run(beats, items)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_credit_returns_of_two_and_three(dut):
    """Credits come back two and three in one cycle, after starving and near a full counter,
    and every check marker takes one credit like a request end."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 7)
    await bench.start()
    beats, items = make_traffic(bench.rng, bench.flow_width, 300, bench.tr_w, full_rate=0.1)
    bench.items.extend(items)
    driver = cocotb.start_soon(bench.drive(beats, 1.0))
    for rate, cycles in ((0.0, 300), (0.9, 40), (0.0, 200), (1.0, 30), (0.7, 400)):
        bench.return_rate = rate
        for _ in range(cycles):
            await FallingEdge(dut.clk)
    await driver
    bench.items = bench.items[:0]
    await bench.run([], items, drain=4000)
    assert bench.returned[2] > 10 and bench.returned[3] > 10, \
        f"cycles with 2 and 3 credits returned: {bench.returned[2]}, {bench.returned[3]}"
    assert bench.checks > 20, f"only {bench.checks} check markers issued"


def record_counts(items, bigram_bit, null_bit=0):
    """Token and bigram records of an item stream, null records left out."""
    records = [item[1] for item in items if item[0] == "token" and not item[1] & null_bit]
    bigrams = sum(1 for record in records if record & bigram_bit)
    return len(records) - bigrams, bigrams


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigram_streams(dut):
    """Bigram records after their tokens, with input stalls, sparse credits and scrub holds: every
    record leaves in stream order with its bigram bit, and the events count tokens and bigrams
    apart."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 8)
    await bench.start()
    bench.hold_rate = 0.1
    beats, items = make_traffic(bench.rng, bench.flow_width, 400, bench.tr_w, full_rate=0.3,
                                bigram_rate=0.6)
    bench.items.extend(items)
    driver = cocotb.start_soon(bench.drive(beats, 0.8))
    for rate, cycles in ((0.0, 200), (0.3, 200), (1.0, 50), (0.5, 300)):
        bench.return_rate = rate
        for _ in range(cycles):
            await FallingEdge(dut.clk)
    await driver
    bench.items = bench.items[:0]
    await bench.run([], items, drain=4000)
    expected = record_counts(items, bench.bigram_bit)
    assert tuple(bench.counted) == expected, f"events {bench.counted}, records {expected}"
    assert expected[1] > 500, f"only {expected[1]} bigram records"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigram_full_beats(dut):
    """Beats of sixteen records, most tokens followed by their bigram, at full input rate."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 9)
    await bench.start()
    bench.return_rate = 1.0
    beats, items = make_traffic(bench.rng, bench.flow_width, 100, bench.tr_w, full_rate=0.9,
                                empty_rate=0.0, max_beats=6, bigram_rate=0.9)
    await bench.run(beats, items, valid_rate=1.0)
    expected = record_counts(items, bench.bigram_bit)
    assert tuple(bench.counted) == expected, f"events {bench.counted}, records {expected}"
    most = max(bin(beat["slot"] & sum(bench.bigram_bit << (slot * bench.tr_w)
                                      for slot in range(TOKEN_ENDS))).count("1")
               for beat in beats)
    assert most >= 7, f"at most {most} bigrams in a beat"
    assert bench.slow_cycles > 0, "no held cycle counted with sixteen records per beat"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigram_pair_first_lanes(dut):
    """One token and its bigram on an idle block go to lanes 0 and 1, in one group with the
    request end behind them."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 10)
    await bench.start()
    token = bench.rng.getrandbits(bench.tr_w) & ~(bench.bigram_bit | bench.null_bit)
    bigram = token ^ bench.rng.getrandbits(bench.tr_w - 8) | bench.bigram_bit
    tag = bench.rng.getrandbits(MK_W - 6)
    flow = bench.rng.randrange(1 << bench.flow_width)
    beat = {"slot_valid": 3, "slot": token | bigram << bench.tr_w, "mark_valid": 1,
            "mark": tag << 6 | 2, "flow": flow, "ctx": flow, "first": 1, "last": 1, "init": 1,
            "conn": 1, "close": 0}
    items = [("segment", flow, 1, flow, 1), ("token", token, flow), ("token", bigram, flow),
             ("mark", tag, flow)]
    await bench.run([beat], items, valid_rate=1.0)
    assert bench.groups == 1, f"{bench.groups} groups for one token pair"
    assert bench.counted == [1, 1], f"events {bench.counted}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_null_slots(dut):
    """Null key slots mixed with tokens, bigrams and markers, with input stalls, sparse credits
    and scrub holds: every slot leaves once in stream order with its null bit, and the events
    leave the null lanes out."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 11)
    await bench.start()
    bench.hold_rate = 0.1
    beats, items = make_traffic(bench.rng, bench.flow_width, 400, bench.tr_w, full_rate=0.3,
                                bigram_rate=0.4, null_rate=0.15)
    bench.items.extend(items)
    driver = cocotb.start_soon(bench.drive(beats, 0.8))
    for rate, cycles in ((0.0, 200), (0.3, 200), (1.0, 50), (0.5, 300)):
        bench.return_rate = rate
        for _ in range(cycles):
            await FallingEdge(dut.clk)
    await driver
    bench.items = bench.items[:0]
    await bench.run([], items, drain=4000)
    expected = record_counts(items, bench.bigram_bit, bench.null_bit)
    nulls = sum(1 for item in items if item[0] == "token" and item[1] & bench.null_bit)
    assert tuple(bench.counted) == expected, f"events {bench.counted}, records {expected}"
    assert bench.nulls == nulls, f"{bench.nulls} null lanes issued for {nulls} null slots"
    assert nulls > 300 and expected[1] > 300, f"{nulls} null and {expected[1]} bigram records"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_null_slot_at_request_end(dut):
    """Pipelined requests in one beat of sixteen slots, as with HDR masked: the key-only slot of
    request N, N's end marker at the same slot count and request N + 1's first token, then N + 1's
    own key-only slot and end. The null lane leaves ahead of the marker and neither is counted."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 12)
    await bench.start()
    bench.return_rate = 1.0
    rng = bench.rng
    flow = rng.randrange(1 << bench.flow_width)
    plain = ~(bench.bigram_bit | bench.null_bit)
    beats = []
    items = []
    for number, key_slot in enumerate((5, 7, 0, 15, 8, 9, 14)):
        slot = 0
        marks = 0
        mark_count = 0
        flat = [("segment", flow, 1, flow, 1)] if number == 0 else []
        for place in range(TOKEN_ENDS):
            record = rng.getrandbits(bench.tr_w) & plain
            if place == key_slot:
                record |= bench.null_bit
            elif place == key_slot + 1 and place % 2:
                record |= bench.bigram_bit
            slot |= record << (place * bench.tr_w)
            flat.append(("token", record, flow))
            if place == key_slot and mark_count < MARKERS:
                tag = rng.getrandbits(MK_W - 6)
                marks |= (tag << 6 | place + 1) << (mark_count * MK_W)
                mark_count += 1
                flat.append(("mark", tag, flow))
        beats.append({"slot_valid": (1 << TOKEN_ENDS) - 1, "slot": slot,
                      "mark_valid": (1 << mark_count) - 1, "mark": marks, "flow": flow,
                      "ctx": flow, "first": int(number == 0), "last": int(number == 6),
                      "init": int(number == 0), "conn": int(number == 0), "close": 0})
        items.extend(flat)
    await bench.run(beats, items, valid_rate=1.0)
    expected = record_counts(items, bench.bigram_bit, bench.null_bit)
    assert tuple(bench.counted) == expected, f"events {bench.counted}, records {expected}"
    assert bench.nulls == 7, f"{bench.nulls} null lanes for 7 key-only slots"


def segment_beat(bench, flow, tokens=0, marker=False):
    """One beat that is a whole segment of flow: a start, tokens and a request-end marker behind
    them. Returns the beat and its items."""
    ctx = bench.rng.randrange(1 << (bench.flow_width + 1))
    plain = ~(bench.bigram_bit | bench.null_bit)
    records = [bench.rng.getrandbits(bench.tr_w) & plain for _ in range(tokens)]
    tag = bench.rng.getrandbits(MK_W - 6)
    beat = {"slot_valid": (1 << tokens) - 1,
            "slot": sum(record << (slot * bench.tr_w) for slot, record in enumerate(records)),
            "mark_valid": int(marker), "mark": (tag << 6 | tokens) if marker else 0,
            "flow": flow, "ctx": ctx, "first": 1, "last": 1, "init": 1, "conn": 1, "close": 0}
    items = [("segment", flow, 1, ctx, 1)] + [("token", record, flow) for record in records]
    if marker:
        items.append(("mark", tag, flow))
    return beat, items


def check_schedule(bench, since, items):
    """The groups after cycle since, from the first, against the rules' groups of the stream.
    The stream arrives one segment a beat, at one beat a cycle, and a group takes one segment at
    most, so the queue never runs dry ahead of the rules. Returns the start offsets."""
    trace = [(count, flow) for cycle, count, flow in bench.trace if cycle > since]
    first = next(index for index, (count, _) in enumerate(trace) if count)
    expected = reference_groups(items, bench.lanes)
    seen = trace[first:first + len(expected)]
    for offset, (got, want) in enumerate(zip(seen, expected)):
        assert got == want, (f"group {offset} after the first: {got[0]} items, start "
                             f"{got[1]}, expected {want[0]} items, start {want[1]}")
    assert len(seen) == len(expected), f"{len(seen)} cycles seen, {len(expected)} expected"
    assert not any(count for count, _ in trace[first + len(expected):]), "groups after the last"
    return [offset for offset, (_, flow) in enumerate(expected) if flow is not None]


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_back_to_back_starts(dut):
    """Empty segments of different flows from idle: five starts in consecutive groups, then four
    cycles while two stores wait, then four starts and four held cycles in turn."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 13)
    await bench.start()
    bench.return_rate = 1.0
    flows = bench.rng.sample(range(1, 1 << bench.flow_width), 21)
    beats, items = zip(*(segment_beat(bench, flow) for flow in flows))
    items = [item for segment in items for item in segment]
    since = bench.cycle
    await bench.run(list(beats), items, valid_rate=1.0)
    starts = check_schedule(bench, since, items)
    assert starts == [0, 1, 2, 3, 4, 9, 10, 11, 12, 17, 18, 19, 20, 25, 26, 27, 28, 33, 34, 35, 36], \
        f"starts at {starts}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_start_after_left_flow(dut):
    """A start in the cycle after a start that left its flow waits one cycle. A start of the flow
    that the start before it began, or of a flow left two starts before, does not wait."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 14)
    await bench.start()
    bench.return_rate = 1.0
    a, b, c, d = bench.rng.sample(range(1, 1 << bench.flow_width), 4)
    # d, then a leaving d, b leaving a, and a again: b's start left a, so a waits
    # a cycle. Idle, then b leaving a, c leaving b, a leaving c, a again leaving a.
    for flows, want in (((d, a, b, a), [0, 1, 2, 4]), ((b, c, a, a), [0, 1, 2, 3])):
        beats, items = zip(*(segment_beat(bench, flow, tokens=1) for flow in flows))
        items = [item for segment in items for item in segment]
        since = bench.cycle
        bench.issued = []
        bench.items = []
        await bench.run(list(beats), items, valid_rate=1.0)
        starts = check_schedule(bench, since, items)
        assert starts == want, f"flows {flows}: starts at {starts}, expected {want}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_short_segment_burst(dut):
    """A burst of short segments of three flows, each a few tokens and one request-end marker:
    one segment and its marker to a group, paced by the stores waiting and the flow left."""
    bench = LaneBench(dut, cocotb.RANDOM_SEED + 15)
    await bench.start()
    bench.return_rate = 1.0
    flows = bench.rng.sample(range(1, 1 << bench.flow_width), 3)
    segments = [segment_beat(bench, bench.rng.choice(flows), tokens=bench.rng.randint(0, 4),
                             marker=True) for _ in range(40)]
    beats = [beat for beat, _ in segments]
    items = [item for _, segment in segments for item in segment]
    since = bench.cycle
    await bench.run(beats, items, valid_rate=1.0)
    starts = check_schedule(bench, since, items)
    groups = [(count, flow) for _, count, flow in bench.trace if count]
    assert len(groups) == 40 and all(flow is not None for _, flow in groups), \
        f"{len(groups)} groups for 40 segments"
    assert len(starts) == 40
    holds = []
    reference_groups(items, bench.lanes, holds=holds)
    assert any("left" in why for why in holds) and any("waiting" in why for why in holds), \
        f"holds {holds}"
