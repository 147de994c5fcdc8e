"""Unit tests of the scoring unit: lane groups with hit records in, judged score records against the model."""

import random
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import tjw_model

MK_W = 82
MK_CHECK = 33
MK_HOST_DUPLICATE = 34
MK_VH = 35
MK_VHOST_ABSENT = 45
MK_VHOST_MISMATCH = 46
MK_H2 = 47
MK_STREAM = 48
MK_H2_FLAGS = 79
VECTORS = 9
LEVELS = 8
CLASSES = 8
SCORE_W = 32
HIT_W = 45
HIT_CORRECTED = 36
HIT_UNCORRECTABLE = 39
HIT_IMAGE = 42
HIT_BIGRAM = 43
HIT_NULL = 44
FLAG_NO_DICT = 8
FLAG_ENCODED = 9
FLAG_EARLY = 10
FLAG_DICT_ERROR = 6
FLAG_SATURATED = 7
FLAG_VHOST_MISMATCH = 11
FLAG_HOST_DUPLICATE = 12
FLAG_VHOST_ABSENT = 13
FLAG_H2 = 14
COUNT_MAX = 0xFFFF

# The model reports a lookup's errors as a list once it knows the dictionary code
ECC_MODEL = hasattr(tjw_model, "tjw_ecc")


def parameter(dut, name, default):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return default


class HitModel(tjw_model.Model):
    """The model's scoring, with every token's lookup result chosen by the test."""

    def __init__(self, flow_width):
        super().__init__(flow_id_width=flow_width)
        self.results = {}
        self.lane = 0

    def lookup(self, image, token, lane=0, vhost=0):
        word, uncorrectable = self.results[token]
        if not ECC_MODEL:
            return word, uncorrectable
        kind = tjw_model.tjw_ecc.UNCORRECTABLE
        return word, [SimpleNamespace(kind=kind)] if uncorrectable else []

    def log_errors(self, errors):
        pass


def winner(scores, thresh):
    """Lowest class with the largest effective score, as the specification's decision rule."""
    effective = [score if score >= limit else 0 for score, limit in zip(scores, thresh)]
    return effective.index(max(effective))


class ScoreBench:
    """Segments of streams, each on a context of its own. A stream is an HTTP/1.1 flow unless
    shared is set: then two streams share a flow, as two requests of an HTTP/2 connection do,
    their markers are HTTP/2 markers, and the connection numbers their verdicts."""

    def __init__(self, dut, seed, shared=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = parameter(dut, "LANES", 8)
        self.flow_width = parameter(dut, "FLOW_ID_WIDTH", 12)
        self.model = HitModel(self.flow_width)
        self.shared = shared
        self.numbers = {}
        self.connected = set()
        self.open = {}
        self.flow = None
        self.next_token = 0
        self.drain_starts()
        self.error_rate = 0.05
        self.no_dict_rate = 0.1
        self.corrected_rate = 0.3
        self.bigram_rate = 0.0
        self.null_rate = 0.0
        self.null_noise = False
        self.vhost_rate = 0.5
        self.nulls = 0
        self.expected = []
        self.seen = []
        self.thresh = [0] * CLASSES
        self.early = 0
        self.check_rate = 0.0
        self.open_rate = 0.1
        self.fired = 0
        self.held = 0

    async def start(self):
        # Reset is driven before the first clock edge, so that edge already resets every register
        self.dut.clk.value = 0
        self.dut.rst_n.value = 0
        self.idle_inputs()
        self.configure(self.thresh, self.early)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset()
        cocotb.start_soon(self.monitor())

    def idle_inputs(self):
        dut = self.dut
        for name in ("valid", "lane_valid", "lane", "mark_valid", "mark", "start", "flow", "ctx",
                     "init", "conn", "switch", "switch_pos", "switch_flow", "switch_ctx",
                     "switch_init", "switch_conn"):
            getattr(dut, "s_hit_" + name).value = 0
        dut.cb_wr_valid.value = 0
        dut.cb_wr_image.value = 0
        dut.cb_wr_vector.value = 0
        dut.cb_wr_data.value = 0

    def configure(self, thresh, early):
        """THRESH and EARLY_CTRL, changed only while no marker is in flight."""
        self.thresh = list(thresh)
        self.early = early & 0xFE
        self.dut.cfg_thresh.value = sum(limit << (SCORE_W * cls) for cls, limit in enumerate(self.thresh))
        self.dut.cfg_early.value = self.early

    async def reset(self, cycles=3):
        """Reset, leaving the inputs for the first cycle after it to the caller."""
        self.dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # Reset closes every flow and clears the codebooks
        self.open = {}
        self.numbers = {}
        self.connected = set()
        self.flow = None
        self.drain_starts()
        for image in self.model.images:
            image.codebook = [[0] * LEVELS for _ in range(VECTORS)]

    async def load_codebooks(self, low=0):
        dut = self.dut
        for image in range(2):
            for vector in range(VECTORS):
                levels = [self.rng.randrange(low, 256) for _ in range(LEVELS)]
                self.model.images[image].codebook[vector] = levels
                dut.cb_wr_valid.value = 1
                dut.cb_wr_image.value = image
                dut.cb_wr_vector.value = vector
                dut.cb_wr_data.value = sum(level << (8 * number) for number, level in enumerate(levels))
                await FallingEdge(dut.clk)
        dut.cb_wr_valid.value = 0

    async def monitor(self):
        dut = self.dut
        width = self.flow_width
        while True:
            await FallingEdge(dut.clk)
            if str(dut.rst_n.value) != "1":
                continue
            valid = int(dut.m_sr_valid.value)
            for number, port in enumerate((dut.m_sr0, dut.m_sr1)):
                if valid >> number & 1:
                    value = int(port.value)
                    scores = value >> (width + 16)
                    self.seen.append((
                        value & ((1 << width) - 1),
                        value >> width & 0xFFFF,
                        tuple(scores >> (SCORE_W * cls) & 0xFFFFFFFF for cls in range(CLASSES)),
                        value >> (width + 272) & 0xFFFF,
                        value >> (width + 288) & 1,
                        value >> (width + 289) & 0x1FFFF,
                        value >> (width + 306) & 7,
                        value >> (width + 309) & 1,
                        value >> (width + 310) & 1,
                        value >> (width + 311) & 0x3FF,
                        value >> (width + 321) & 1,
                        value >> (width + 322) & 0x7FFFFFFF,
                    ))

    # Streams, flows and contexts

    def flow_of(self, key):
        return key >> 1 if self.shared else key

    def context_of(self, key):
        return key | (key >> 1 & 1) << self.flow_width if self.shared else key

    # Item stream, scored by the model as it is made

    def request(self):
        request = self.open.get(self.flow)
        if request is None:
            request = tjw_model.RequestScore(self.rng.getrandbits(1), self.rng.random() < self.no_dict_rate)
            request.reqnum = self.rng.getrandbits(16)
            request.early_sent = False
            request.stream = self.rng.getrandbits(31) if self.shared else 0
            self.open[self.flow] = request
        return request

    def token(self, classes=None):
        """A token of the open request, hitting random vectors or idf and the given classes."""
        rng = self.rng
        request = self.request()
        token = self.next_token
        self.next_token += 1
        word = 0
        hit = 0
        for vector in range(VECTORS):
            if classes is None:
                if rng.random() < 0.3:
                    continue
            elif vector != 0 and vector - 1 not in classes:
                continue
            column = rng.randrange(1, 256)
            word |= column << (LEVELS * vector)
            hit |= (8 | (column.bit_length() - 1)) << (4 * vector)
        uncorrectable = rng.randrange(1, 8) if rng.random() < self.error_rate else 0
        corrected = rng.randrange(1, 8) if rng.random() < self.corrected_rate else 0
        self.model.results[token] = (word, uncorrectable != 0)
        self.model._score(request, token)
        if request.no_dict:
            return ("token", 0)
        return ("token", hit | corrected << HIT_CORRECTED | uncorrectable << HIT_UNCORRECTABLE |
                request.image << HIT_IMAGE)

    def bigram(self, classes=None):
        """A bigram after the open request's last token: scored like a token by the model, but
        left out of the request's token count."""
        request = self.request()
        tokens = request.tokens
        kind, record = self.token(classes)
        request.tokens = tokens
        return (kind, record | 1 << HIT_BIGRAM)

    def null(self):
        """A null lane of the open request: a Host key slot, which adds nothing. With null_noise
        its hit record also carries random hits and error bits, which must be ignored."""
        self.request()
        self.nulls += 1
        record = 1 << HIT_NULL
        if self.null_noise:
            record |= self.rng.getrandbits(HIT_NULL)
        return ("token", record)

    def vhost_fields(self):
        """Random vhost report and flags of a marker, as the hash engine and framer set them:
        marker tag bits and the record's vh and flags they stand for."""
        if self.rng.random() >= self.vhost_rate:
            return 0, 0, 0
        vh = self.rng.getrandbits(10)
        duplicate, absent, mismatch = (int(self.rng.random() < 0.3) for _ in range(3))
        tag = (duplicate << MK_HOST_DUPLICATE | vh << MK_VH | absent << MK_VHOST_ABSENT |
               mismatch << MK_VHOST_MISMATCH) >> 6
        flags = (duplicate << FLAG_HOST_DUPLICATE | absent << FLAG_VHOST_ABSENT |
                 mismatch << FLAG_VHOST_MISMATCH)
        return tag, vh, flags

    def judge(self, request, flags, check, vh=0):
        """Expected record of a marker, by the early verdict rule, and the request's EARLY_SENT after it."""
        flags |= request.flags
        cls = winner(request.scores, self.thresh)
        if check:
            fire = not request.early_sent and bool(self.early >> cls & 1)
            request.early_sent = request.early_sent or fire
            skip = not fire
            flags |= int(fire) << FLAG_EARLY
            if fire:
                self.fired += 1
            else:
                self.held += 1
        else:
            skip = request.early_sent
        reqnum = request.reqnum
        if self.shared:
            # The connection numbers the verdicts it sends, in the order it sends them
            flow = self.flow_of(self.flow)
            reqnum = self.numbers[flow]
            self.numbers[flow] = (reqnum + int(not skip)) & 0xFFFF
        self.expected.append((self.flow_of(self.flow), reqnum, tuple(request.scores),
                              min(request.tokens, COUNT_MAX), request.image, flags, cls,
                              int(skip), int(not check), vh, int(self.shared), request.stream))

    def h2_fields(self, request):
        """HTTP/2 bit, stream ID and random HTTP/2 flags of a marker: tag bits and the flags
        they stand for."""
        if not self.shared:
            return 0, 0
        h2_flags = self.rng.getrandbits(3) if self.rng.random() < 0.3 else 0
        tag = (1 << MK_H2 | request.stream << MK_STREAM | h2_flags << MK_H2_FLAGS) >> 6
        return tag, h2_flags << FLAG_H2

    def marker(self):
        """A request end of the open request, opening one if there is none."""
        request = self.request()
        flags = self.rng.getrandbits(6) if self.rng.random() < 0.3 else 0
        flags |= int(self.rng.random() < 0.2) << FLAG_ENCODED
        flags |= int(request.no_dict) << FLAG_NO_DICT
        tag, vh, vhost_flags = self.vhost_fields()
        h2_tag, h2_flags = self.h2_fields(request)
        self.judge(request, flags | vhost_flags | h2_flags, False, vh)
        self.open[self.flow] = None
        return ("mark", request.reqnum | request.image << 16 | flags << 17 | tag | h2_tag)

    def check(self):
        """A check of the open request, which stays open."""
        request = self.open[self.flow]
        flags = int(self.rng.random() < 0.2) << FLAG_ENCODED
        flags |= int(request.no_dict) << FLAG_NO_DICT
        tag, vh, vhost_flags = self.vhost_fields()
        h2_tag, h2_flags = self.h2_fields(request)
        self.judge(request, flags | vhost_flags | h2_flags, True, vh)
        return ("mark", request.reqnum | request.image << 16 | flags << 17 | 1 << (MK_CHECK - 6) |
                tag | h2_tag)

    def segment(self, flow, init=False):
        if init:
            self.open[flow] = None
            self.numbers[self.flow_of(flow)] = 0
        self.flow = flow
        return ("segment", flow, int(init))

    def segments(self, count, flows, max_items=24, lengths=None):
        items = []
        for _ in range(count):
            flow = self.rng.choice(flows)
            init = flow not in self.open or self.rng.random() < self.open_rate
            # The first stream of a connection starts it, and now and then a later one
            # starts a new connection on the flow
            conn = init and (self.flow_of(flow) not in self.connected or self.rng.random() < 0.1
                             or not self.shared)
            if init:
                self.open[flow] = None
            if conn:
                self.numbers[self.flow_of(flow)] = 0
                self.connected.add(self.flow_of(flow))
            self.flow = flow
            items.append(("segment", flow, int(init), int(conn)))
            for _ in range(self.rng.choice(lengths or [0, 1, 3, 8, max_items])):
                items.append(self.marker() if self.rng.random() < 0.15 else self.token())
                # A NO_DICT request forms no bigrams
                if (self.bigram_rate and items[-1][0] == "token" and not self.open[flow].no_dict and
                        self.rng.random() < self.bigram_rate):
                    items.append(self.bigram())
                # A key-only slot, in any place of the request
                if self.null_rate and self.rng.random() < self.null_rate:
                    items.append(self.null())
            # The framer's check at the segment end, while a request is open
            if self.open.get(flow) is not None and self.rng.random() < self.check_rate:
                items.append(self.check())
        return items

    # Segment start spacing, as the lane scheduler keeps it: a count of the stores the slices
    # may still hold, and no start to the flow that the start in the cycle before left

    def drain_starts(self):
        self.recent = False
        self.history = [False, False]
        self.backlog = 0
        self.left = None
        self.current = None

    def start_allowed(self, key):
        return self.backlog <= 1 and not (self.recent and self.flow_of(key) == self.left)

    def step_starts(self, group):
        taken = group is not None and bool(group["start"] or group["switch"])
        self.backlog += int(self.history[1]) - int(self.backlog != 0 and not taken)
        self.history = [self.recent, self.history[0]]
        self.recent = taken
        if taken:
            self.left = None if self.current is None else self.flow_of(self.current)
            self.current = (group["start"] or group["switch"])[0]

    # Lane groups, cut as the lane scheduler would

    def groups(self, items, idle_rate=0.1, cut_rate=0.1):
        rng = self.rng
        cycles = []
        # Idle cycles until the spacing state of earlier groups has run out, as the gap before
        # these groups is not known here
        while self.recent or any(self.history) or self.backlog:
            cycles.append(None)
            self.step_starts(None)
        index = 0
        while index < len(items):
            if rng.random() < idle_rate:
                cycles.append(None)
                self.step_starts(None)
                continue
            group = {"lanes": [], "marks": [], "start": None, "switch": None}
            while index < len(items):
                item = items[index]
                if item[0] == "segment":
                    if group["start"] or group["switch"] or not self.start_allowed(item[1]):
                        break
                    if group["lanes"] or group["marks"]:
                        group["switch"] = (item[1], item[2], len(group["lanes"])) + item[3:]
                    else:
                        group["start"] = item[1:]
                elif item[0] == "token":
                    if len(group["lanes"]) == self.lanes:
                        break
                    group["lanes"].append(item[1])
                else:
                    if len(group["marks"]) == 2:
                        break
                    group["marks"].append((item[1], len(group["lanes"]), group["switch"] is not None))
                index += 1
                if rng.random() < cut_rate:
                    break
            if not (group["start"] or group["switch"] or group["lanes"] or group["marks"]):
                cycles.append(None)
                self.step_starts(None)
                continue
            cycles.append(group)
            self.step_starts(group)
        return cycles

    async def drive(self, cycles):
        dut = self.dut
        flow = 0
        for group in cycles:
            if group is None:
                dut.s_hit_valid.value = 0
                await FallingEdge(dut.clk)
                continue
            if group["start"]:
                flow = group["start"][0]
            lanes = group["lanes"]
            dut.s_hit_valid.value = 1
            dut.s_hit_lane_valid.value = (1 << len(lanes)) - 1
            dut.s_hit_lane.value = sum(record << (HIT_W * lane) for lane, record in enumerate(lanes))
            dut.s_hit_mark_valid.value = (1 << len(group["marks"])) - 1
            dut.s_hit_mark.value = sum((tag << 6 | after << 5 | position) << (MK_W * number)
                                       for number, (tag, position, after) in enumerate(group["marks"]))
            dut.s_hit_start.value = int(group["start"] is not None)
            dut.s_hit_flow.value = self.flow_of(flow)
            dut.s_hit_ctx.value = self.context_of(flow)
            start = group["start"] or (0, 0)
            dut.s_hit_init.value = start[1]
            dut.s_hit_conn.value = start[2] if len(start) > 2 else start[1]
            switch = group["switch"] or (0, 0, 0)
            dut.s_hit_switch.value = int(group["switch"] is not None)
            dut.s_hit_switch_flow.value = self.flow_of(switch[0])
            dut.s_hit_switch_ctx.value = self.context_of(switch[0])
            dut.s_hit_switch_init.value = switch[1]
            dut.s_hit_switch_conn.value = switch[3] if len(switch) > 3 else switch[1]
            dut.s_hit_switch_pos.value = switch[2]
            if group["switch"]:
                flow = switch[0]
            await FallingEdge(dut.clk)
        dut.s_hit_valid.value = 0

    def patterns(self, cycles):
        """Where the marker after each check of the same request lands, counted by case."""
        markers = []
        for number, group in enumerate(cycles):
            if group is None:
                continue
            flow = group["start"][0] if group["start"] else self.flow_before(cycles, number)
            for tag, _, after in group["marks"]:
                owner = group["switch"][0] if after and group["switch"] else flow
                markers.append((number, owner, tag & 0xFFFF, bool(tag >> (MK_CHECK - 6) & 1)))
        counts = {"same group": 0, "next group": 0, "group after": 0, "other flow between": 0,
                  "two checks": 0}
        for index, (number, flow, reqnum, check) in enumerate(markers):
            if not check:
                continue
            for later in range(index + 1, len(markers)):
                other_number, other_flow, other_reqnum, other_check = markers[later]
                if (other_flow, other_reqnum) != (flow, reqnum):
                    continue
                distance = other_number - number
                if distance <= 2:
                    counts[("same group", "next group", "group after")[distance]] += 1
                if any(markers[between][1] != flow for between in range(index + 1, later)):
                    counts["other flow between"] += 1
                if other_check:
                    counts["two checks"] += 1
                break
        return counts

    @staticmethod
    def flow_before(cycles, number):
        for group in reversed(cycles[:number]):
            if group is None:
                continue
            if group["switch"]:
                return group["switch"][0]
            if group["start"]:
                return group["start"][0]
        return 0

    async def finish(self, drain=12):
        for _ in range(drain):
            await FallingEdge(self.dut.clk)
        for number, (seen, expected) in enumerate(zip(self.seen, self.expected)):
            assert seen == expected, f"record {number}: got {seen}, expected {expected}"
        assert len(self.seen) == len(self.expected), \
            f"{len(self.seen)} score records for {len(self.expected)} markers"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_random_groups(dut):
    """Random segments over six flows, with switches, merges, markers and lookup errors."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    await bench.load_codebooks()
    items = bench.segments(400, [1, 2, 3, 5, 8, 13])
    await bench.drive(bench.groups(items))
    await bench.finish()
    flagged = sum(1 for record in bench.expected if record[5] >> 6 & 1)
    assert 0 < flagged < len(bench.expected), f"{flagged} of {len(bench.expected)} with DICT_ERROR"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_dict_error_only_when_uncorrectable(dut):
    """Corrected bits on every lane change nothing, and a few uncorrectable ones set DICT_ERROR."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 1)
    await bench.start()
    await bench.load_codebooks()
    bench.error_rate = 0.02
    bench.corrected_rate = 1.0
    items = bench.segments(150, [4, 6], max_items=10)
    await bench.drive(bench.groups(items, idle_rate=0.0, cut_rate=0.0))
    await bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_first_cycle_after_reset(dut):
    """Groups in the first cycles after reset, from a random state and after a reset mid-stream,
    score from zero: nothing left in the pipeline reaches a flow."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 2)
    await bench.start()
    items = bench.segments(6, [7, 9])
    await bench.drive(bench.groups(items, idle_rate=0.0))
    await bench.load_codebooks()
    items = bench.segments(40, [7, 9, 11])
    cycles = bench.groups(items, idle_rate=0.0)
    await bench.drive(cycles[:len(cycles) // 2])
    await bench.reset()
    bench.expected = []
    bench.seen = []
    items = bench.segments(6, [7, 9])
    await bench.drive(bench.groups(items, idle_rate=0.0))
    await bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_random_checks(dut):
    """Checks at segment ends over four flows, with random thresholds and EARLY_CTRL, cut into
    groups of every kind: each marker behind a check sees the check's result."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 3)
    await bench.start()
    await bench.load_codebooks()
    bench.configure([bench.rng.choice([0, 0, 1 << 12, 1 << 16]) for _ in range(CLASSES)], 0xB6)
    bench.check_rate = 0.6
    items = bench.segments(600, [1, 2, 4, 7], max_items=10)
    cycles = bench.groups(items, idle_rate=0.15, cut_rate=0.2)
    counts = bench.patterns(cycles)
    dut._log.info(f"checks: {bench.fired} fired, {bench.held} held; after a check: {counts}")
    await bench.drive(cycles)
    await bench.finish()
    assert bench.fired > 0 and bench.held > 0
    assert all(counts.values()), f"case not reached: {counts}"


async def sql_only_bench(dut, seed_offset):
    """A bench without errors or NO_DICT tokens, codebooks without zero weights (a token of one
    class always gives that class a score) and only SQL injection enabled, so a request fires
    exactly when class 2 wins."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + seed_offset)
    bench.error_rate = 0.0
    bench.no_dict_rate = 0.0
    await bench.start()
    await bench.load_codebooks(low=1)
    bench.configure([0] * CLASSES, 1 << 2)
    return bench


def group(start=None, switch=None, lanes=(), marks=()):
    """A lane group: start (flow, init), switch (flow, init, position), markers (item, position, after)."""
    return {"start": start, "switch": switch, "lanes": [item[1] for item in lanes],
            "marks": [(item[1], position, after) for item, position, after in marks]}


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_check_cases(dut):
    """A check and the next marker of its request in one group, in the next and in the one after,
    across a switch to another flow and back, two checks of one request, and checks that fire
    and that do not."""
    bench = await sql_only_bench(dut, 4)
    attack = [2]
    valid = [0]
    flow, other = 5, 9
    cycles = []

    for classes in (attack, valid):
        # Check and end in one group, the end behind a merged switch
        bench.segment(flow, init=True)
        first = bench.token(classes)
        cycles += [group(start=(flow, 1), lanes=[first]), None]
        second = bench.token(classes)
        check = bench.check()
        bench.segment(flow)
        third = bench.token(classes)
        end = bench.marker()
        cycles += [group(switch=(flow, 0, 1), lanes=[second, third],
                         marks=[(check, 1, 0), (end, 2, 1)]), None]

        # End in the next group, then in the group after
        for gap in (0, 1):
            bench.segment(flow, init=True)
            first = bench.token(classes)
            cycles += [group(start=(flow, 1), lanes=[first])]
            second = bench.token(classes)
            check = bench.check()
            cycles += [group(lanes=[second], marks=[(check, 1, 0)])] + [None] * gap
            bench.segment(flow)
            third = bench.token(classes)
            end = bench.marker()
            cycles += [group(start=(flow, 0), lanes=[third], marks=[(end, 1, 0)]), None]

        # Check, switch to another flow, back at the shortest spacing
        bench.segment(flow, init=True)
        first = bench.token(classes)
        cycles += [group(start=(flow, 1), lanes=[first]), None]
        second = bench.token(classes)
        check = bench.check()
        bench.segment(other, init=True)
        third = bench.token(attack)
        cycles += [group(switch=(other, 1, 1), lanes=[second, third], marks=[(check, 1, 0)])]
        fourth = bench.token(attack)
        cycles += [group(lanes=[fourth])]
        end_other = bench.marker()
        bench.segment(flow)
        fifth = bench.token(classes)
        end = bench.marker()
        cycles += [group(switch=(flow, 0, 0), lanes=[fifth], marks=[(end_other, 0, 0), (end, 1, 1)]),
                   None]

        # Two checks of one request in one group, then in two later segments
        bench.segment(flow, init=True)
        first = bench.token(classes)
        cycles += [group(start=(flow, 1), lanes=[first]), None]
        second = bench.token(classes)
        check = bench.check()
        bench.segment(flow)
        again = bench.check()
        cycles += [group(switch=(flow, 0, 1), lanes=[second], marks=[(check, 1, 0), (again, 1, 1)]),
                   None]
        for later in (classes, attack):
            bench.segment(flow)
            token = bench.token(later)
            check = bench.check()
            cycles += [group(start=(flow, 0), lanes=[token], marks=[(check, 1, 0)]), None]
        bench.segment(flow)
        end = bench.marker()
        cycles += [group(start=(flow, 0), marks=[(end, 0, 0)]), None]

    await bench.drive(cycles)
    await bench.finish()
    assert bench.fired >= 5 and bench.held >= 8, f"{bench.fired} fired, {bench.held} held"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_end_then_check_across_a_switch(dut):
    """A request end of one flow and a check that fires for the next flow in one group, across
    the switch: the first flow's next request has sent no early verdict, so its own check fires."""
    # Every token of class 2, so every check fires
    bench = await sql_only_bench(dut, 5)
    attack = [2]
    flow, other = 5, 9
    cycles = []

    for gap in (1, 2, 4):
        bench.segment(flow, init=True)
        first = bench.token(attack)
        cycles += [group(start=(flow, 1), lanes=[first]), None]
        second = bench.token(attack)
        end = bench.marker()
        bench.segment(other, init=True)
        third = bench.token(attack)
        check = bench.check()
        cycles += [group(switch=(other, 1, 1), lanes=[second, third],
                         marks=[(end, 1, 0), (check, 2, 1)])] + [None] * gap

        bench.segment(flow)
        fourth = bench.token(attack)
        again = bench.check()
        cycles += [group(start=(flow, 0), lanes=[fourth], marks=[(again, 1, 0)]), None]

        # Both requests end
        bench.segment(other)
        end_other = bench.marker()
        cycles += [group(start=(other, 0), marks=[(end_other, 0, 0)]), None]
        bench.segment(flow)
        end = bench.marker()
        cycles += [group(start=(flow, 0), marks=[(end, 0, 0)]), None]

    await bench.drive(cycles)
    await bench.finish()
    assert bench.fired == 6 and bench.held == 0, f"{bench.fired} fired, {bench.held} held"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigram_groups(dut):
    """Random segments with bigram lanes behind their tokens, lookup errors and checks: bigrams
    add to the scores and DICT_ERROR like tokens, and leave the token counts alone."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 6)
    await bench.start()
    await bench.load_codebooks()
    bench.configure([bench.rng.choice([0, 0, 1 << 12, 1 << 16]) for _ in range(CLASSES)], 0xB6)
    bench.bigram_rate = 0.6
    bench.check_rate = 0.3
    items = bench.segments(400, [1, 2, 3, 5, 8, 13])
    await bench.drive(bench.groups(items))
    await bench.finish()
    bigrams = sum(1 for item in items if item[0] == "token" and item[1] >> HIT_BIGRAM & 1)
    assert bigrams > 500, f"only {bigrams} bigram lanes"


LANES_USED = 5


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_bigram_dict_error(dut):
    """An uncorrectable word read for a bigram sets DICT_ERROR of its request, and a request of
    bigram lanes alone scores with no tokens counted."""
    bench = await sql_only_bench(dut, 7)
    flow = 3
    cycles = []

    bench.segment(flow, init=True)
    first = bench.token([2])
    second = bench.token([2])
    bench.error_rate = 1.0
    pair = bench.bigram([2])
    bench.error_rate = 0.0
    end = bench.marker()
    cycles += [group(start=(flow, 1), lanes=[first, second, pair], marks=[(end, 3, 0)]), None]

    bench.segment(flow)
    pairs = [bench.bigram([2, 5]) for _ in range(LANES_USED)]
    end = bench.marker()
    cycles += [group(start=(flow, 0), lanes=pairs, marks=[(end, LANES_USED, 0)]), None]

    await bench.drive(cycles)
    await bench.finish()
    first_record, second_record = bench.expected
    assert first_record[5] >> FLAG_DICT_ERROR & 1 and first_record[3] == 2, first_record
    assert second_record[3] == 0 and second_record[2][2] > 0, second_record


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_bigram_saturation(dut):
    """A long request, mostly bigram lanes with heavy weights, saturates its scores and sets
    SATURATED, while its token count stays below the count's limit."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 8)
    bench.error_rate = 0.0
    bench.no_dict_rate = 0.0
    bench.corrected_rate = 0.0
    await bench.start()
    await bench.load_codebooks(low=250)
    flow = 6
    items = [bench.segment(flow, init=True)]
    for number in range(9000 * bench.lanes):
        if number % 8 == 0:
            items.append(bench.token(list(range(CLASSES))))
        else:
            items.append(bench.bigram(list(range(CLASSES))))
    items.append(bench.marker())
    await bench.drive(bench.groups(items, idle_rate=0.0, cut_rate=0.0))
    await bench.finish()
    record = bench.expected[0]
    assert record[5] >> FLAG_SATURATED & 1, f"flags {record[5]:#x}"
    assert record[3] == 9000, f"{record[3]} tokens"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_null_lanes(dut):
    """Null lanes among tokens, bigrams, request ends and checks, with lookup errors, their hit
    records carrying random hits and error bits: they add no score, no token and no DICT_ERROR."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 9)
    await bench.start()
    await bench.load_codebooks(low=1)
    bench.configure([bench.rng.choice([0, 0, 1 << 12, 1 << 16]) for _ in range(CLASSES)], 0xB6)
    bench.bigram_rate = 0.3
    bench.null_rate = 0.3
    bench.null_noise = True
    bench.check_rate = 0.3
    items = bench.segments(400, [1, 2, 3, 5, 8, 13])
    await bench.drive(bench.groups(items))
    await bench.finish()
    assert bench.nulls > 500, f"only {bench.nulls} null lanes"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_null_only_request(dut):
    """A request of null lanes alone, with error bits set in their hit records, ends with zero
    scores, no tokens and no DICT_ERROR, and the next request of the flow counts from zero."""
    bench = await sql_only_bench(dut, 10)
    bench.vhost_rate = 0.0
    flow = 4
    cycles = []

    bench.segment(flow, init=True)
    nulls = [("token", 1 << HIT_NULL | 7 << HIT_UNCORRECTABLE | 0xF) for _ in range(LANES_USED)]
    end = bench.marker()
    cycles += [group(start=(flow, 1), lanes=nulls, marks=[(end, LANES_USED, 0)]), None]

    bench.segment(flow)
    key = ("token", 1 << HIT_NULL)
    first = bench.token([2])
    end = bench.marker()
    cycles += [group(start=(flow, 0), lanes=[key, first], marks=[(end, 2, 0)]), None]

    await bench.drive(cycles)
    await bench.finish()
    first_record, second_record = bench.expected
    assert first_record[2] == (0,) * CLASSES and first_record[3] == 0, first_record
    assert not first_record[5] >> FLAG_DICT_ERROR & 1, first_record
    assert second_record[3] == 1 and second_record[2][2] > 0, second_record


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_vhost_fields(dut):
    """Every end and check record carries its marker's vhost report in its vh field and the
    marker's VHOST_MISMATCH, HOST_DUPLICATE and VHOST_ABSENT as flags 11 to 13, early verdicts
    included."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 11)
    await bench.start()
    await bench.load_codebooks()
    bench.configure([0] * CLASSES, 0xFE)
    bench.vhost_rate = 1.0
    bench.check_rate = 0.5
    bench.null_rate = 0.1
    items = bench.segments(300, [1, 2, 3, 5])
    await bench.drive(bench.groups(items))
    await bench.finish()
    early = [record for record in bench.expected if record[5] >> FLAG_EARLY & 1]
    for flag in (FLAG_VHOST_MISMATCH, FLAG_HOST_DUPLICATE, FLAG_VHOST_ABSENT):
        assert sum(record[5] >> flag & 1 for record in bench.expected) > 20, f"flag {flag}"
        assert any(record[5] >> flag & 1 for record in early), f"flag {flag} in no early verdict"
    assert len({record[9] for record in bench.expected}) > 100, "vh values too few"


def connection_cases(bench, cycles):
    """Groups that meet the per-connection numbering's harder cases: a switch between two
    contexts of one flow with a record on each side, and a start on the flow of the segment
    just before it but on another context."""
    cases = {"switch within a connection": 0, "start on the same connection": 0}
    key = None
    for group in cycles:
        if group is None:
            continue
        if group["start"]:
            if key is not None and group["start"][0] != key and \
                    bench.flow_of(group["start"][0]) == bench.flow_of(key):
                cases["start on the same connection"] += 1
            key = group["start"][0]
        if group["switch"]:
            afters = {after for _, _, after in group["marks"]}
            if group["switch"][0] != key and bench.flow_of(group["switch"][0]) == \
                    bench.flow_of(key) and afters == {0, 1}:
                cases["switch within a connection"] += 1
            key = group["switch"][0]
    return cases


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_h2_numbering(dut):
    """HTTP/2 markers of two contexts per flow, with checks that fire and that do not: each
    connection numbers the verdicts it sends from 0 after its start, across switches between
    its contexts in one group, starts on the flow just left and new connections on a flow."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 12, shared=True)
    await bench.start()
    await bench.load_codebooks()
    bench.configure([bench.rng.choice([0, 0, 1 << 12, 1 << 16]) for _ in range(CLASSES)], 0xB6)
    bench.check_rate = 0.6
    items = bench.segments(800, [2, 3, 4, 5, 9, 0x1FF], max_items=10)
    cycles = bench.groups(items, idle_rate=0.15, cut_rate=0.2)
    cases = connection_cases(bench, cycles)
    dut._log.info(f"checks: {bench.fired} fired, {bench.held} held; cases {cases}")
    await bench.drive(cycles)
    await bench.finish()
    assert bench.fired > 0 and bench.held > 0
    assert all(cases.values()), f"case not reached: {cases}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_h2_numbering_back_to_back(dut):
    """Short segments of the two contexts of one flow at full rate, so that most segment starts
    take the connection's number from the working registers, and every check fires."""
    bench = await sql_only_bench(dut, 13)
    bench.shared = True
    bench.configure([0] * CLASSES, 0xFE)
    bench.check_rate = 0.8
    items = bench.segments(300, [6, 7], max_items=3)
    cycles = bench.groups(items, idle_rate=0.0, cut_rate=0.3)
    cases = connection_cases(bench, cycles)
    await bench.drive(cycles)
    await bench.finish()
    assert cases["start on the same connection"] > 20, f"cases {cases}"


def spacing_cases(cycles):
    """Segment starts that only the backlog count lets through: in consecutive groups, five in a
    row, a switch in the group after a start, two opens in a row, and a start back to the
    context that the start two groups before left."""
    cases = {"consecutive": 0, "five in a row": 0, "switch after a start": 0, "opens in a row": 0,
             "back to the context left two groups before": 0}
    taken = []
    inits = []
    entered = []
    left = []
    current = None
    for group in cycles:
        segment = group and (group["start"] or group["switch"])
        taken.append(bool(segment))
        inits.append(bool(segment) and bool(segment[1]))
        entered.append(segment[0] if segment else None)
        left.append(current if segment else None)
        if segment:
            current = segment[0]
    for time, group in enumerate(cycles):
        if time < 1 or not (taken[time] and taken[time - 1]):
            continue
        cases["consecutive"] += 1
        if time >= 4 and all(taken[time - 4:time + 1]):
            cases["five in a row"] += 1
        if group["switch"] and cycles[time - 1]["start"]:
            cases["switch after a start"] += 1
        if inits[time] and inits[time - 1]:
            cases["opens in a row"] += 1
        if time >= 2 and taken[time - 2] and entered[time] == left[time - 2] and not inits[time]:
            cases["back to the context left two groups before"] += 1
    return cases


def check_spacing(bench, cycles):
    """Directed groups must keep the lane scheduler's spacing rule."""
    bench.drain_starts()
    for time, group in enumerate(cycles):
        segment = group and (group["start"] or group["switch"])
        if segment:
            assert bench.start_allowed(segment[0]), f"group {time}: segment start to {segment[0]} held"
        bench.step_starts(group)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_dense_segment_starts(dut):
    """Short segments at full rate over six flows whose contexts all sit in one bank of each
    slice, with checks: segment starts as dense as the spacing rule allows."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 14)
    await bench.start()
    await bench.load_codebooks()
    bench.configure([bench.rng.choice([0, 0, 1 << 12, 1 << 16]) for _ in range(CLASSES)], 0xB6)
    bench.check_rate = 0.5
    bench.open_rate = 0.3
    items = bench.segments(800, [2, 4, 6, 8, 10, 12], lengths=[0, 0, 0, 1, 2, 12])
    cycles = bench.groups(items, idle_rate=0.0, cut_rate=0.5)
    cases = spacing_cases(cycles)
    dut._log.info(f"checks: {bench.fired} fired, {bench.held} held; spacing cases {cases}")
    await bench.drive(cycles)
    await bench.finish()
    assert all(cases.values()), f"case not reached: {cases}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_dense_segment_starts_h2(dut):
    """The same for HTTP/2 connections of two contexts each, on four flows whose request
    numbers all sit in one bank of the number slice."""
    bench = ScoreBench(dut, cocotb.RANDOM_SEED + 15, shared=True)
    await bench.start()
    await bench.load_codebooks()
    bench.configure([bench.rng.choice([0, 0, 1 << 12, 1 << 16]) for _ in range(CLASSES)], 0xB6)
    bench.check_rate = 0.5
    bench.open_rate = 0.3
    items = bench.segments(1200, [4, 5, 8, 9, 12, 13, 16, 17], lengths=[0, 0, 0, 1, 2, 12])
    cycles = bench.groups(items, idle_rate=0.0, cut_rate=0.5)
    cases = spacing_cases(cycles)
    connections = connection_cases(bench, cycles)
    dut._log.info(f"checks: {bench.fired} fired, {bench.held} held; spacing cases {cases}, "
                  f"connection cases {connections}")
    await bench.drive(cycles)
    await bench.finish()
    assert all(cases.values()), f"case not reached: {cases}"
    assert connections["start on the same connection"] > 0, f"cases {connections}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_start_bursts(dut):
    """Five segment starts in a row with every lookup on one bank, back to the flow that the
    start two groups before left, then starts and switches in turn, then opens back to back.
    Requests stay open across segments, so every start must find its flow's newest state."""
    bench = await sql_only_bench(dut, 16)
    attack = [2]
    valid = [0]
    a, b, c, d, e = 2, 4, 6, 8, 10
    cycles = []

    # Every flow opened, one request each left open
    for flow in (a, b, c, d, e):
        bench.segment(flow, init=True)
        cycles += [group(start=(flow, 1), lanes=[bench.token(valid)]), None, None]
    cycles += [None] * 6

    # A, B, C, A, D: the second start on A reads the store that B's start made of it
    bench.segment(a)
    cycles += [group(start=(a, 0), lanes=[bench.token(attack)])]
    bench.segment(b)
    cycles += [group(start=(b, 0), lanes=[bench.token(valid)])]
    bench.segment(c)
    cycles += [group(start=(c, 0), lanes=[bench.token(attack), bench.token(attack)])]
    bench.segment(a)
    token = bench.token(valid)
    check = bench.check()
    cycles += [group(start=(a, 0), lanes=[token], marks=[(check, 1, 0)])]
    bench.segment(d)
    token = bench.token(attack)
    end = bench.marker()
    cycles += [group(start=(d, 0), lanes=[token], marks=[(end, 1, 0)])]
    cycles += [None] * 6

    # Start, switch, start, switch, start
    bench.segment(b)
    cycles += [group(start=(b, 0), lanes=[bench.token(attack)])]
    first = bench.token(attack)
    check = bench.check()
    bench.segment(c)
    second = bench.token(valid)
    cycles += [group(switch=(c, 0, 1), lanes=[first, second], marks=[(check, 1, 0)])]
    bench.segment(a)
    token = bench.token(attack)
    end = bench.marker()
    cycles += [group(start=(a, 0), lanes=[token], marks=[(end, 1, 0)])]
    first = bench.token(valid)
    bench.segment(b)
    second = bench.token(attack)
    end = bench.marker()
    cycles += [group(switch=(b, 0, 1), lanes=[first, second], marks=[(end, 2, 1)])]
    bench.segment(c)
    token = bench.token(attack)
    check = bench.check()
    cycles += [group(start=(c, 0), lanes=[token], marks=[(check, 1, 0)])]
    cycles += [None] * 6

    # Opens back to back, and a start back to a flow left two groups before
    bench.segment(e, init=True)
    cycles += [group(start=(e, 1), lanes=[bench.token(attack)])]
    bench.segment(a)
    cycles += [group(start=(a, 0), lanes=[bench.token(attack)])]
    bench.segment(c, init=True)
    token = bench.token(attack)
    end = bench.marker()
    cycles += [group(start=(c, 1), lanes=[token], marks=[(end, 1, 0)])]
    bench.segment(b, init=True)
    cycles += [group(start=(b, 1), lanes=[bench.token(valid)])]
    bench.segment(e)
    token = bench.token(attack)
    check = bench.check()
    cycles += [group(start=(e, 0), lanes=[token], marks=[(check, 1, 0)])]
    cycles += [None] * 6

    # Every open request ends
    for flow in (a, b, d, e):
        bench.segment(flow)
        end = bench.marker()
        cycles += [group(start=(flow, 0), marks=[(end, 0, 0)]), None, None]

    check_spacing(bench, cycles)
    cases = spacing_cases(cycles)
    await bench.drive(cycles)
    await bench.finish()
    assert all(cases.values()), f"case not reached: {cases}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_h2_start_burst(dut):
    """Five segment starts in a row over two contexts each of two HTTP/2 connections whose
    numbers sit in one bank: each connection's number comes from the working registers or
    from the number slice, stored in the cycle of the lookup or the cycle after it."""
    bench = await sql_only_bench(dut, 17)
    bench.shared = True
    bench.configure([0] * CLASSES, 0xFE)
    attack = [2]
    cycles = []

    # Contexts 4 and 5 on flow 2, 8 and 9 on flow 4
    for key in (4, 5, 8, 9):
        bench.segment(key, init=True)
        token = bench.token(attack)
        check = bench.check()
        cycles += [group(start=(key, 1), lanes=[token], marks=[(check, 1, 0)]), None, None]
    cycles += [None] * 6

    for key, closes in ((4, False), (5, True), (9, True), (8, False), (4, True)):
        bench.segment(key)
        token = bench.token(attack)
        mark = bench.marker() if closes else bench.check()
        cycles += [group(start=(key, 0), lanes=[token], marks=[(mark, 1, 0)])]
    cycles += [None] * 6

    for key in (5, 9, 8, 4):
        bench.segment(key)
        token = bench.token(attack)
        end = bench.marker()
        cycles += [group(start=(key, 0), lanes=[token], marks=[(end, 1, 0)]), None, None]

    check_spacing(bench, cycles)
    cases = spacing_cases(cycles)
    await bench.drive(cycles)
    await bench.finish()
    assert cases["five in a row"] == 1, f"cases {cases}"
