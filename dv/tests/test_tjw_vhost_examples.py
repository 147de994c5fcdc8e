"""Virtual host examples of the specification, SECTION_MASK under traffic and pending bindings."""

import copy

import cocotb
from cocotb.triggers import RisingEdge

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
import tjw_vhost as vh
from test_tjw_vhost import (API, SHOP, STATIC, WIKI, conclude, expect_counter, finish, model_verdicts, quiet,
                            segment)
from tjw_env import TjwEnv
from tjw_model import Verdict

BEAT = traffic.BEAT_BYTES
NO_HDR = regs.SECTION_ALL & ~regs.SECTION_HDR
MISMATCH = vh.VHOST_MISMATCH
REPORT_FLAGS = (regs.TRUNCATED | regs.ABORTED | regs.EXPIRED | regs.NO_DICT | vh.VHOST_MISMATCH | vh.HOST_DUPLICATE
                | vh.VHOST_ABSENT)

# Example settings
EXAMPLE_MASK = 0x000E
SHOP_KEY = 0xC6040A0E
API_KEY = 0xBD2F2613
ATTACK_HOST = b"x<script>alert(1)"


async def start_examples(env, seed=61, second=None):
    """Reset, the examples' image (vhosts 1 to 3) committed as image 0, the two aliases at the
    keys the specification gives, and ENABLE. With second, image 1 is loaded from that seed."""
    env.scoreboard.expected_log = []
    await env.start()
    await env.load_and_commit(0, vh.vhost_image(seed, env.dict_addr_width, EXAMPLE_MASK))
    if second is not None:
        await env.load_image(1, vh.vhost_image(second, env.dict_addr_width, EXAMPLE_MASK))
    await env.reg_write(vh.alias_key(0), SHOP_KEY)
    await env.reg_write(vh.alias_vhost(0), vh.ALIAS_VALID | 1)
    await env.reg_write(vh.alias_key(1), API_KEY)
    await env.reg_write(vh.alias_vhost(1), vh.ALIAS_VALID | 2)
    await vh.enable(env)
    wrong = []
    for name, key in ((SHOP, SHOP_KEY), (API, API_KEY)):
        if vh.key_of(name) != key:
            wrong.append(f"testbench key of {name!r} is {vh.key_of(name):#010x}, the specification gives {key:#010x}")
    return wrong


def report(verdict):
    return tuple(vh.vh_of(verdict)) + (vh.flags_of(verdict) & REPORT_FLAGS,)


def expect_reports(env, flow, wanted, what):
    """Per request: vhost, host_seen, host_match, host_vhost and the flags of REPORT_FLAGS, held
    for the model and the block alike."""
    wrong = []
    for side, verdicts in (("model", model_verdicts(env, flow)), ("block", env.verdicts(flow))):
        seen = [report(verdict) for verdict in verdicts]
        if seen != list(wanted):
            wrong.append(f"{what} (flow {flow:#x}), {side}: {[describe(item) for item in seen]}, "
                         f"expected {[describe(item) for item in wanted]}")
    return wrong


def describe(item):
    vhost, seen, match, named, flags = item
    return f"({vhost} {seen}{match} {named} {flags:#06x})"


def expect_tokens(env, flow, wanted, what):
    seen = [verdict.tokens for verdict in env.verdicts(flow)]
    return [] if seen == list(wanted) else [f"{what} (flow {flow:#x}): tokens {seen}, expected {list(wanted)}"]


def same_scores(first, second, what):
    if first is None or second is None:
        return [f"{what}: verdict missing"]
    if (first.scores, first.tokens) != (second.scores, second.tokens):
        return [f"{what}: tokens {first.tokens} scores {first.scores} against tokens {second.tokens} "
                f"scores {second.scores}"]
    return []


def nth(env, flow, number):
    verdicts = env.verdicts(flow)
    return verdicts[number] if number < len(verdicts) else None


def chunks(count):
    """Beat sizes that carry count bytes in full beats and one short beat."""
    return [BEAT] * (count // BEAT) + ([count % BEAT] if count % BEAT else [])


# Key, end and next request in one beat

@cocotb.test()
async def test_same_beat_example(dut):
    """The request that ends in the beat ple.com\\r\\n\\r\\nGET /v1 HTTP/1.1 started at vhost 1 and
    names vhost 2, so it uses 1 with VHOST_MISMATCH and the next request uses 2. The beat is sent
    as those 27 bytes, as a full beat from ple.com on and as a full beat ending at HTTP/1.1."""
    env = TjwEnv(dut, seed=6101)
    wrong = await start_examples(env)
    env.set_backpressure(0.2)
    ending = b"GET /cart HTTP/1.1\r\nHost: api.example.com\r\n\r\n"
    following = b"GET /v1 HTTP/1.1\r\n\r\n"
    stream = vh.site_get(SHOP, b"/") + ending + following + vh.site_get(SHOP, b"/s")
    example = b"ple.com\r\n\r\nGET /v1 HTTP/1.1"
    at = stream.index(example)
    layouts = {0x2B0: chunks(at) + [len(example)], 0x2B1: chunks(at) + [BEAT],
               0x2B2: chunks(at + len(example) - BEAT) + [BEAT]}
    for flow, sizes in layouts.items():
        beats = segment(flow, stream, open=True, close=True, beat_sizes=sizes + [BEAT] * 8)
        if not any(example in beat.data for beat in beats):
            wrong.append(f"flow {flow:#x}: no beat holds the example")
        if flow == 0x2B0 and example not in [beat.data for beat in beats]:
            wrong.append("flow 0x2b0: no beat is exactly the example")
        env.send(beats)

    # The same requests on flows bound to the vhost each should use
    await vh.bind(env, 0x2B8, 1)
    await vh.bind(env, 0x2B9, 2)
    await vh.bind(env, 0x2BA, 1)
    env.send(segment(0x2B8, ending, open=True, close=True))
    env.send(segment(0x2B9, following, open=True, close=True))
    env.send(segment(0x2BA, following, open=True, close=True))
    await finish(env)

    wanted = [(0, 1, 1, 1, MISMATCH), (1, 1, 1, 2, MISMATCH), (2, 0, 0, 0, 0), (2, 1, 1, 1, MISMATCH)]
    for flow in layouts:
        wrong += expect_reports(env, flow, wanted, "key, end and next request in one beat")
        wrong += same_scores(nth(env, flow, 1), nth(env, 0x2B8, 0), f"flow {flow:#x} request 1 against vhost 1")
        wrong += same_scores(nth(env, flow, 2), nth(env, 0x2B9, 0), f"flow {flow:#x} request 2 against vhost 2")
    under_one, under_two = nth(env, 0x2BA, 0), nth(env, 0x2B9, 0)
    if under_one is not None and under_two is not None and under_one.scores == under_two.scores:
        dut._log.warning("GET /v1 scores the same under vhosts 1 and 2, so the score check tells them apart by "
                         "its vhost field only")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 3, "BINDINGS")
    conclude(env, wrong)


# The other examples, under one set-up

@cocotb.test()
async def test_other_examples(dut):
    """Bound flow, HDR masked, attack string and expiry before the Host line, as the
    specification's examples give them."""
    env = TjwEnv(dut, seed=6102)
    wrong = await start_examples(env, second=62)
    plain = lambda target: http.get(target, headers=())

    # Bound flow
    await vh.bind(env, 0x010, 3)
    data = b"".join(vh.site_get(SHOP, b"/%d" % number) for number in range(3)) + plain(b"/none")
    env.send(segment(0x010, data, open=True, close=True))

    # Attack string, on a fresh flow and on one that learned vhost 1
    env.send(segment(0x013, vh.site_get(ATTACK_HOST) + plain(b"/n"), open=True, close=True))
    env.send(segment(0x014, vh.site_get(SHOP, b"/s") + vh.site_get(ATTACK_HOST) + plain(b"/n"), open=True, close=True))

    # Expiry: requests 0 to 3 name shop, request 4 sends its request line only
    data = b"".join(vh.site_get(SHOP, b"/r%d" % number) for number in range(4))
    env.send(segment(0x016, data, open=True))
    env.send(segment(0x016, b"GET /slow HTTP/1.1\r\n"))
    await quiet(env)

    # HDR masked
    await env.reg_write(regs.SECTION_MASK, NO_HDR)
    env.send(segment(0x011, b"GET /a HTTP/1.1\r\nHost: shop.example.com\r\n\r\nGET /b HTTP/1.1\r\n\r\n",
                     open=True, close=True))
    env.send(segment(0x012, b"GET /a HTTP/1.1\r\n\r\n", open=True, close=True))
    env.send(segment(0x015, vh.site_get(ATTACK_HOST) + plain(b"/n"), open=True, close=True))
    await quiet(env)
    await env.reg_write(regs.SECTION_MASK, regs.SECTION_ALL)

    # The sweep expires request 4, whose Host line is then muted
    await env.commit(1)
    await env.release()
    await quiet(env)
    env.send(segment(0x016, b"Host: api.example.com\r\n\r\n" + vh.site_get(API, b"/r5") + plain(b"/r6"), close=True))
    await finish(env)

    wrong += expect_reports(env, 0x010, [(3, 1, 1, 1, MISMATCH)] * 3 + [(3, 0, 0, 0, 0)], "bound flow")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 1, "BINDINGS")

    wrong += expect_reports(env, 0x011, [(0, 1, 1, 1, MISMATCH), (1, 0, 0, 0, 0)], "HDR masked")
    wrong += expect_tokens(env, 0x011, [4, 4], "HDR masked, the key not counted")
    wrong += same_scores(nth(env, 0x011, 0), nth(env, 0x012, 0), "HDR masked, the key looked up in no dictionary")

    # get, http, 1.1, host, then x, script, alert and 1 in HOST
    wrong += expect_reports(env, 0x013, [(0, 1, 0, 0, 0), (0, 0, 0, 0, 0)], "attack string")
    wrong += expect_tokens(env, 0x013, [8, 4], "attack string")
    wrong += expect_reports(env, 0x014, [(0, 1, 1, 1, MISMATCH), (1, 1, 0, 0, MISMATCH), (0, 0, 0, 0, 0)],
                            "attack string after vhost 1")
    wrong += expect_reports(env, 0x015, [(0, 1, 0, 0, 0), (0, 0, 0, 0, 0)], "attack string, HDR masked")
    wrong += expect_tokens(env, 0x015, [3, 4], "attack string, HDR masked")

    expired = regs.TRUNCATED | regs.EXPIRED
    wrong += expect_reports(env, 0x016, [(0, 1, 1, 1, MISMATCH)] + [(1, 1, 1, 1, 0)] * 3 +
                            [(1, 0, 0, 0, expired), (1, 1, 1, 2, MISMATCH), (2, 0, 0, 0, 0)], "expiry before Host")
    images = [verdict.image for verdict in env.verdicts(0x016)]
    if images != [0] * 5 + [1, 1]:
        wrong.append(f"expiry before Host: images {images}, expected five on 0 then two on 1")
    conclude(env, wrong)


# NO_DICT keeps the flow's vhost

@cocotb.test()
async def test_no_dict_keeps_vhost(dut):
    """Image 0 (vhosts 1 to 3) is loaded but not committed, so no image is valid. A flow bound to
    vhost 5 and one that learns vhost 4 send NO_DICT requests, which report those vhosts and are
    never VHOST_ABSENT. Once image 0 is committed their next requests use vhost 0 with
    VHOST_ABSENT."""
    env = TjwEnv(dut, seed=6103)
    env.scoreboard.expected_log = []
    await env.start()
    await env.load_image(0, vh.vhost_image(63, env.dict_addr_width, EXAMPLE_MASK))
    await vh.write_aliases(env)
    await vh.enable(env)
    await env.reg_read(regs.DICT_ACTIVE, expect=regs.NO_IMAGE)
    await env.reg_read(regs.DICT_VALID, expect=0)
    bound, learner = 0x3D0, 0x3D1
    plain = lambda target: http.get(target, headers=())
    await vh.bind(env, bound, 5)
    env.send(segment(bound, vh.site_get(SHOP, b"/b0") + plain(b"/b1"), open=True))
    env.send(segment(learner, vh.site_get(STATIC, b"/l0") + plain(b"/l1"), open=True))
    await quiet(env)

    await env.commit(0)
    env.send(segment(bound, plain(b"/b2") + vh.site_get(SHOP, b"/b3"), close=True))
    env.send(segment(learner, plain(b"/l2") + vh.site_get(API, b"/l3") + plain(b"/l4"), close=True))
    await finish(env)

    no_dict, absent = regs.NO_DICT, vh.VHOST_ABSENT
    wrong = expect_reports(env, bound, [(5, 1, 1, 1, no_dict | MISMATCH), (5, 0, 0, 0, no_dict),
                                        (0, 0, 0, 0, absent), (0, 1, 1, 1, absent | MISMATCH)], "bound to 5")
    wrong += expect_reports(env, learner, [(0, 1, 1, 4, no_dict | MISMATCH), (4, 0, 0, 0, no_dict),
                                           (0, 0, 0, 0, absent), (0, 1, 1, 2, absent | MISMATCH),
                                           (2, 0, 0, 0, 0)], "learned 4")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 1, "BINDINGS")
    conclude(env, wrong)


# SECTION_MASK under traffic

MASK_SITES = vh.SITES + [(b"k", 8), (b"z", 11)]
NAMED = {site: vhost for site, vhost in MASK_SITES}
MASK_HOSTS = [site for site, _ in MASK_SITES] + [b"unknown.example.com", b"localhost", b"admin panel", b"k", b"z"]
REQUEST_LINES = [b"GET /%s?id=%s HTTP/1.1", b"POST /%s/%s HTTP/1.1", b"G / H", b"a"]
EXTRA_HEADERS = [b"X: y", b"Accept: */*", b"If-Match: ab"]
SATURATED_FLAG = regs.CNT_FLAG + 7
# Counters that depend on which setting a request took, checked against the verdicts seen
MASK_DEPENDENT = set(range(regs.CNT_VERDICTS, regs.CNT_VERDICTS + 8)) | {SATURATED_FLAG, regs.CNT_TOKENS,
                                                                          regs.CNT_ATTACKS, regs.CNT_BIGRAMS}


def mask_request(rng):
    """A request whose header block, from its first header line to its blank line, is at most a
    beat long, and the (match, vhost) its key names, or None without a key."""
    words = (http.random_word(rng, 2, 6), http.random_word(rng, 2, 6))
    line = rng.choice(REQUEST_LINES)
    line = line % words if b"%s" in line else line
    end = rng.choice((b"\r\n", b"\n"))
    lines = []
    named = None
    roll = rng.random()
    if roll < 0.85:
        host = rng.choice(MASK_HOSTS)
        key = host.split(b" ")[0]
        named = (1, NAMED[key]) if key in NAMED else (0, 0)
        if rng.random() < 0.3:
            host = host.upper()
        if rng.random() < 0.2 and len(host) < 14:
            host += b":%d" % rng.choice((80, 8080))
        lines.append(rng.choice((b"Host: ", b"host:", b"HOST: ")) + host)
    if rng.random() < 0.4:
        lines.insert(rng.randrange(len(lines) + 1), rng.choice(EXTRA_HEADERS))
    block = b"".join(item + end for item in lines) + end
    if len(block) > BEAT:
        block = b"".join(item + end for item in lines if item not in EXTRA_HEADERS) + end
    assert len(block) <= BEAT
    return line + end, block, named


def mask_beat_sizes(rng, length, blocks):
    """Beat sizes for a flow's bytes that never cut a header block."""
    sizes = []
    position = 0
    while position < length:
        size = BEAT if rng.random() < 0.5 else rng.randint(1, BEAT)
        size = min(size, length - position)
        for start, end in blocks:
            if start < position + size < end:
                size = start - position if start > position else end - position
                break
        sizes.append(size)
        position += size
    return sizes


class MaskWindow:
    """SECTION_MASK written under traffic, checked as SettingWindow checks VHOST_CTRL. Two copies
    of the model see every beat, one with HDR kept and one without. A request whose verdict had
    not left when a write was issued, or which ended in a beat accepted up to margin cycles after
    the write was answered, must equal one of the two; every other request follows the model.
    The copies must agree on everything SECTION_MASK leaves alone."""

    def __init__(self, env, margin=64):
        self.env = env
        self.margin = margin
        self.copies = []
        for mask in (regs.SECTION_ALL, NO_HDR):
            model = copy.deepcopy(env.model)
            model.reg_write(regs.SECTION_MASK, mask)
            self.copies.append(model)
        self.outcomes = {}
        self.loose = set()
        self.active = False
        self.differing = 0
        self.wrong = []
        env.beat_hooks.append(self.hook)

    def hook(self, flow, beat, verdicts):
        outcomes = [model.beat(flow, *beat[:3], **beat[3]) for model in self.copies]
        if not len(verdicts) == len(outcomes[0]) == len(outcomes[1]):
            self.wrong.append(f"model copies give {[len(item) for item in outcomes]} verdicts for a beat of flow "
                              f"{flow:#x}, the model {len(verdicts)}")
            return
        for verdict, kept, masked in zip(verdicts, *outcomes):
            fixed = [(item.flow, item.request, item.image, vh.vh_of(item), item.flags & ~regs.SATURATED)
                     for item in (verdict, kept, masked)]
            if fixed[0] != fixed[1] or fixed[0] != fixed[2]:
                self.wrong.append(f"SECTION_MASK changed more than tokens and scores in the model: {fixed}")
            if verdict.pack() not in (kept.pack(), masked.pack()):
                self.wrong.append(f"flow {flow:#x} request {verdict.request}: the model's verdict is neither copy's")
            self.outcomes[id(verdict)] = (verdict, kept.pack(), masked.pack())
            if self.active:
                self.loosen(verdict)

    def loosen(self, verdict):
        if id(verdict) in self.loose:
            return
        self.loose.add(id(verdict))
        self.env.scoreboard.loose[(verdict.flow, verdict.request)] = self.predicate
        _, kept, masked = self.outcomes[id(verdict)]
        self.differing += kept != masked

    def predicate(self, expected, seen):
        if id(expected) not in self.loose:
            return False
        _, kept, masked = self.outcomes[id(expected)]
        return seen.pack() in (kept, masked)

    async def write(self, mask):
        env = self.env
        for queue in env.scoreboard.pending.values():
            for entry in queue:
                self.loosen(entry.verdict)
        self.active = True
        await env.reg_write(regs.SECTION_MASK, mask)
        await env.wait_cycles(self.margin)
        self.active = False


async def watch_reserved(env, wrong):
    """Reserved verdict bits, which the predicate's comparison of unpacked fields cannot see."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        if dut.rst_n.value and dut.m_axis_verdict_tvalid.value and dut.m_axis_verdict_tready.value:
            value = dut.m_axis_verdict_tdata.value
            if value.is_resolvable and Verdict.reserved(int(value)):
                wrong.append(f"cycle {env.cycle}: verdict with reserved bits set, {int(value):#x}")


def learning_errors(verdicts, plan, bound, what):
    """Each request against the vhost that its connection's start or its flow's last key gave,
    and its own key as the test built it."""
    if len(verdicts) != len(plan):
        return [f"{what}: {len(verdicts)} verdicts for {len(plan)} requests"]
    wrong = []
    current = number = 0
    for verdict, (fresh, named) in zip(verdicts, plan):
        if fresh:
            current, number = (0 if bound is None else bound), 0
        want = (current, 0, 0, 0) if named is None else (current, 1) + named
        if tuple(vh.vh_of(verdict)) != want or verdict.request != number:
            wrong.append(f"{what}: {vh.describe(verdict)}, expected request {number} with {want}")
        if named is not None and bound is None:
            current = named[1]
        number += 1
    return wrong


@cocotb.test()
async def test_section_mask_under_traffic(dut):
    """SECTION_MASK toggled between 0x1F and 0x17 while bound and unbound keep-alive flows send
    requests with Host keys, many of them several to a beat, with HDR bigrams in the image. Each
    request in flight at a write takes one setting or the other, every request gets one verdict
    in order, and every key teaches its flow whichever setting its request took."""
    env = TjwEnv(dut, seed=6104)
    option = traffic.option_word(regs.SECTION_HDR | regs.SECTION_QUERY, 2)
    await vh.start_vhosts(env, option=option, sites=MASK_SITES)
    rng = env.rng
    flows = rng.sample(range(env.flows), 40)
    bound = {flow: rng.randrange(vh.VHOSTS) for flow in flows[:8]}
    for flow, vhost in bound.items():
        await vh.bind(env, flow, vhost)
    wrong = []
    cocotb.start_soon(watch_reserved(env, wrong))
    window = MaskWindow(env)
    env.set_backpressure(0.3)
    env.set_input_gaps(0.05)

    plans = {flow: [] for flow in flows}
    opened = set()
    mask = regs.SECTION_ALL
    for _ in range(12):
        streams = {}
        for flow in flows:
            data = b""
            blocks = []
            for _ in range(rng.randint(1, 4)):
                line, block, named = mask_request(rng)
                data += line
                blocks.append((len(data), len(data) + len(block)))
                data += block
                plans[flow].append((flow not in opened and not blocks[1:], named))
            sizes = mask_beat_sizes(rng, len(data), blocks)
            segments = []
            position = 0
            while sizes:
                count = rng.randint(1, 6)
                group, sizes = sizes[:count], sizes[count:]
                piece = data[position:position + sum(group)]
                position += len(piece)
                segments.append(segment(flow, piece, open=flow not in opened and not segments, beat_sizes=group))
            streams[flow] = segments
            opened.add(flow)
            # Some unbound flows close between rounds, so their next request starts a connection
            if flow not in bound and rng.random() < 0.25:
                streams[flow].append(segment(flow, b"", close=True))
                opened.discard(flow)
        env.send(traffic.interleave(streams, rng))
        await env.wait_cycles(rng.randint(20, 400))
        mask = NO_HDR if mask == regs.SECTION_ALL else regs.SECTION_ALL
        await window.write(mask)
    env.send([beat for flow in flows if flow in opened for beat in segment(flow, b"", close=True)])

    exact = [index for index in vh.CHECKED_COUNTERS if index not in MASK_DEPENDENT]
    await finish(env, counters=exact)
    received = [verdict for _, verdict in env.scoreboard.received]
    for index, value in [(regs.CNT_VERDICTS + cls, sum(verdict.cls == cls for verdict in received))
                         for cls in range(8)] + [
            (SATURATED_FLAG, sum(bool(verdict.flags & regs.SATURATED) for verdict in received)),
            (regs.CNT_TOKENS, sum(verdict.tokens for verdict in received)),
            (regs.CNT_ATTACKS, sum(verdict.attack for verdict in received))]:
        seen = await env.read_counter(index, check=False)
        if seen != value:
            wrong.append(f"counter {index} reads {seen}, the verdicts seen give {value}")

    for flow in flows:
        for side, verdicts in (("model", model_verdicts(env, flow)), ("block", env.verdicts(flow))):
            wrong += learning_errors(verdicts, plans[flow], bound.get(flow), f"flow {flow:#x}, {side}")
    dut._log.info("%d verdicts, %d in flight at a write, %d of those with two outcomes, %d took the other setting",
                  env.scoreboard.matched, len(window.loose), window.differing, env.scoreboard.loosened)
    wrong += window.wrong
    if not window.differing:
        wrong.append("no write met a request in flight whose two outcomes differ")
    conclude(env, wrong)


# A binding pending across a close, an abort and framing repairs

@cocotb.test()
async def test_binding_pending_across_close_abort_repair(dut):
    """Five open flows are bound while request 1 is open on each. One is closed, one aborted, and
    the others go through a repair by another flow's first beat, by a first beat inside their own
    segment and by a beat without first, none of which starts the flow. The binding stays pending
    through each and BINDINGS reads 0, until the next segment that starts the flow takes it: an
    implicit open, an open, or an open on the open flow. The connection after that is unbound."""
    env = TjwEnv(dut, seed=6105)
    await vh.start_vhosts(env)
    closed, aborted, other_cut, first_cut, no_first = 0x0A0, 0x0A1, 0x0A2, 0x0A3, 0x0A4
    bindings = {closed: 6, aborted: 7, other_cut: 9, first_cut: 10, no_first: 11}
    head = vh.site_get(SHOP, b"/a") + b"GET /b HTTP/1.1\r\n"
    middle = b"Host: api.example.com\r\n\r\n" + vh.site_get(WIKI, b"/c")
    split = 9
    cut = b"GET /d HTTP/1.1\r\n"
    after = vh.site_get(SHOP, b"/e") + vh.site_get(API, b"/f")
    again = vh.site_get(SHOP, b"/g") * 2
    wrong = []

    for flow in bindings:
        env.send(segment(flow, head, open=True))
    await quiet(env)
    for flow, vhost in bindings.items():
        await vh.bind(env, flow, vhost)

    # Close and abort with request 3 open
    env.send(segment(closed, middle))
    env.send(segment(closed, cut, close=True))
    env.send(segment(aborted, middle))
    env.send(segment(aborted, cut, abort=True))

    # Another flow's first beat ends the open segment
    env.send([traffic.Beat(other_cut, middle[:split], first=True)])
    env.send(segment(0x0AF, b"GET /o HTTP/1.1\r\n\r\n", open=True, close=True))
    env.send(segment(other_cut, middle[split:]))
    env.send(segment(other_cut, cut))

    # A first beat inside the flow's own segment
    env.send([traffic.Beat(first_cut, middle[:split], first=True)])
    env.send(segment(first_cut, middle[split:]))
    env.send(segment(first_cut, cut, close=True))

    # A beat without first while no segment is open
    env.send(segment(no_first, middle[:split]))
    rest = segment(no_first, middle[split:])
    rest[0].first = False
    env.send(rest)
    env.send(segment(no_first, cut, close=True))
    await quiet(env)
    wrong += await expect_counter(env, regs.CNT_FRAMING_REPAIRS, 3, "FRAMING_REPAIRS")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 0, "BINDINGS before any start")

    # Starts: implicit open, open, open on the open flow, implicit open, open
    env.send(segment(closed, after, close=True))
    env.send(segment(aborted, after, open=True, close=True))
    env.send(segment(other_cut, after, open=True, close=True))
    env.send(segment(first_cut, after, close=True))
    env.send(segment(no_first, after, open=True, close=True))
    await quiet(env)
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 5, "BINDINGS after the starts")

    env.set_backpressure(0.2)
    for flow in bindings:
        env.send(segment(flow, again, open=True, close=True))
    await finish(env)
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 5, "BINDINGS after the next connections")

    truncated = {closed: regs.TRUNCATED, aborted: regs.TRUNCATED | regs.ABORTED}
    for flow, vhost in bindings.items():
        wanted = [(0, 1, 1, 1, MISMATCH), (1, 1, 1, 2, MISMATCH), (2, 1, 1, 3, MISMATCH),
                  (3, 0, 0, 0, truncated.get(flow, regs.TRUNCATED)), (vhost, 1, 1, 1, MISMATCH),
                  (vhost, 1, 1, 2, MISMATCH), (0, 1, 1, 1, MISMATCH), (1, 1, 1, 1, 0)]
        wrong += expect_reports(env, flow, wanted, f"bound to {vhost} while open")
    conclude(env, wrong)
