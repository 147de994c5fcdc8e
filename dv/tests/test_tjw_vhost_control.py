"""Virtual host registers, settings changed under traffic, commits, reloads, resets and errors."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
import tjw_vhost as vh
from test_tjw_bigram import case_requests
from test_tjw_vhost import (API, BLOG, SHOP, WIKI, conclude, expect_counter, expect_flags, expect_vhosts, finish, quiet,
                            segment)
from tjw_dict_ram import DictRam
from tjw_env import TjwEnv
from tjw_model import token_indices

LANES = 8

# Counters that a verdict checked by a predicate can move
VERDICT_COUNTERS = set(range(0, 17)) | {regs.CNT_TOKENS, regs.CNT_ATTACKS, regs.CNT_ECC_CORRECTED, regs.CNT_ECC_UNCORR,
                                        regs.CNT_BIGRAMS, regs.CNT_FLAG_ENCODED} | set(vh.VHOST_COUNTERS)
EXACT_COUNTERS = [index for index in vh.CHECKED_COUNTERS if index not in VERDICT_COUNTERS or index == vh.CNT_BINDINGS]


def site_stream(rng, count, hosts=None):
    hosts = hosts or [site for site, _ in vh.SITES] + vh.UNKNOWN_HOSTS + [None]
    data = b""
    for number in range(count):
        host = rng.choice(hosts)
        target = b"/%s/%d?q=%s" % (http.random_word(rng), number, http.random_word(rng))
        data += vh.site_get(host, target) if host else http.get(target, headers=())
    return data


# Registers

@cocotb.test()
async def test_registers(dut):
    """ID, VHOST_CTRL, FLOW_BIND, the alias table, the new counters and the end of each image
    range, against the specification and the model."""
    env = TjwEnv(dut, seed=3001)
    await env.start()
    wrong = []

    async def expect_read(address, value, what):
        seen, resp = await env.reg_read(address)
        if (seen, resp) != (value, regs.OKAY):
            wrong.append(f"{what} at {address:#05x}: {seen:#x} resp {resp}, expected {value:#x} OKAY")

    await expect_read(regs.ID, vh.ID_VHOSTS, "ID")
    await expect_read(vh.VHOST_CTRL, 0, "VHOST_CTRL after reset")
    await env.reg_write(vh.VHOST_CTRL, 0xFFFFFFFF)
    await expect_read(vh.VHOST_CTRL, 1, "VHOST_CTRL written with ones")
    await env.reg_write(vh.VHOST_CTRL, 0xFFFFFFFE)
    await expect_read(vh.VHOST_CTRL, 0, "VHOST_CTRL bit 0 clear")
    await env.reg_write(vh.FLOW_BIND, vh.flow_bind(0x123, 9))
    await expect_read(vh.FLOW_BIND, 0, "FLOW_BIND, write-only")
    await vh.cancel(env, 0x123)

    for entry in range(vh.ALIASES):
        await expect_read(vh.alias_key(entry), 0, f"ALIAS_KEY[{entry}] after reset")
        await expect_read(vh.alias_vhost(entry), 0, f"ALIAS_VHOST[{entry}] after reset")
    for entry in range(vh.ALIASES):
        await env.reg_write(vh.alias_key(entry), 0xA5A50000 | entry * 0x0101)
        await env.reg_write(vh.alias_vhost(entry), 0x7FFFFFF0 | entry)
    for entry in range(vh.ALIASES):
        await expect_read(vh.alias_key(entry), 0xA5A50000 | entry * 0x0101, f"ALIAS_KEY[{entry}]")
        await expect_read(vh.alias_vhost(entry), entry & 0xF, f"ALIAS_VHOST[{entry}] without VALID")
    await env.reg_write(vh.alias_vhost(31), 0xFFFFFFFF)
    await expect_read(vh.alias_vhost(31), 0x8000000F, "ALIAS_VHOST[31] written with ones")

    for address in (0x068, 0x06C, 0x0FC, 0x200, regs.counter(vh.COUNTERS), regs.counter(vh.COUNTERS) + 4):
        _, resp = await env.reg_read(address)
        if resp != regs.SLVERR:
            wrong.append(f"read of unmapped {address:#05x} answered {resp}")
    for index in vh.VHOST_COUNTERS:
        await expect_read(regs.counter(index), 0, f"counter {index}")

    # The second option word is the last beat of each range
    for image in (0, 1):
        base = regs.image_base(image)
        for offset, beats, resp in ((vh.VHOST_OPTION_OFFSET, 1, regs.OKAY), (regs.OPTION_OFFSET, 2, regs.OKAY),
                                    (0x18040, 3, regs.OKAY), (vh.VHOST_IMAGE_BYTES, 1, regs.SLVERR),
                                    (vh.VHOST_OPTION_OFFSET, 2, regs.SLVERR)):
            seen = await env.dict_write(base + offset, bytes(8 * beats), expect_resp=resp)
            if seen != resp:
                wrong.append(f"burst of {beats} at {base + offset:#07x}: {seen}, expected {resp}")
    await env.check_counters(vh.CHECKED_COUNTERS)
    conclude(env, wrong)


# ENABLE and the alias table

@cocotb.test()
async def test_enable_between_requests(dut):
    """ENABLE written while no request is open. With it clear every verdict's vhost fields and
    flags are zero and Host values teach nothing, a binding is still stored and consumed, and the
    flow uses the bound vhost from the first request that starts once it is set. An unbound flow
    keeps what it learned across a period with the feature off."""
    env = TjwEnv(dut, seed=3002)
    await vh.start_vhosts(env, on=False)
    bound, unbound = 0x0B0, 0x0B1
    await vh.bind(env, bound, 5)
    wrong = []
    steps = [(False, SHOP), (True, API), (True, WIKI), (False, BLOG), (False, SHOP), (True, None), (True, SHOP)]
    for number, (on, host) in enumerate(steps):
        await vh.enable(env, on)
        for flow in (bound, unbound):
            data = vh.site_get(host, b"/s/%d" % number) if host else http.get(b"/s/%d" % number, headers=())
            env.send(segment(flow, data, open=number == 0))
        await quiet(env)
    for flow in (bound, unbound):
        env.send(segment(flow, b"", close=True))
    await finish(env)
    wrong += expect_vhosts(env, bound, [0, 5, 5, 0, 0, 5, 5], "bound while off")
    wrong += expect_vhosts(env, unbound, [0, 0, 2, 0, 0, 3, 3], "unbound across off periods")
    for flow in (bound, unbound):
        for verdict, (on, _) in zip(env.verdicts(flow), steps):
            if not on and (tuple(vh.vh_of(verdict)) != (0, 0, 0, 0) or vh.flags_of(verdict) >> 11):
                wrong.append("feature off: " + vh.describe(verdict))
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 1, "BINDINGS")
    conclude(env, wrong)


class Traffic:
    """Bound keep-alive flows and unbound single-request connections, fed in rounds."""

    def __init__(self, env, bound_flows, unbound_flows):
        self.env = env
        self.bound = {}
        for flow in bound_flows:
            self.bound[flow] = env.rng.randrange(vh.VHOSTS)
        self.unbound = list(unbound_flows)
        self.opened = set()

    async def bind_all(self):
        for flow, vhost in self.bound.items():
            await vh.bind(self.env, flow, vhost)

    def allowed(self, expected):
        return {0, self.bound.get(expected.flow, 0)}

    def round(self, requests=2):
        env = self.env
        streams = {}
        for flow in self.bound:
            data = site_stream(env.rng, requests)
            streams[flow] = env.flow_segments(flow, data, open=flow not in self.opened, low=24, high=160)
            self.opened.add(flow)
        for flow in self.unbound:
            streams[flow] = env.flow_segments(flow, site_stream(env.rng, 1), close=True, low=24, high=160)
        return traffic.interleave(streams, env.rng)

    def close(self):
        return [beat for flow in self.bound for beat in segment(flow, b"", close=True)]


@cocotb.test()
async def test_enable_mid_request(dut):
    """ENABLE toggled while bound keep-alive flows and unbound single-request connections are
    streaming, with the verdict port stalling. Every request still gets one verdict, in order;
    one in flight at a toggle uses vhost 0 or its binding, and the rest follow the model."""
    env = TjwEnv(dut, seed=3003)
    await vh.start_vhosts(env)
    flows = env.rng.sample(range(env.flows), 48)
    load = Traffic(env, flows[:32], flows[32:])
    await load.bind_all()
    window = vh.SettingWindow(env, load.allowed)
    env.set_backpressure(0.3)
    on = True
    for _ in range(12):
        env.send(load.round())
        await env.wait_cycles(env.rng.randint(20, 400))
        on = not on
        await window.write(vh.VHOST_CTRL, int(on))
    env.send(load.close())
    await finish(env, counters=EXACT_COUNTERS)
    dut._log.info("%d verdicts, %d checked by the predicate, %d of them differed from the model",
                  env.scoreboard.matched, window.loosened, env.scoreboard.loosened)
    conclude(env, [] if window.loosened else ["no toggle met a request in flight"])


@cocotb.test()
async def test_alias_writes_mid_traffic(dut):
    """Alias entries rewritten while unbound keep-alive flows stream requests for their sites: an
    entry moved to another vhost, invalidated, made valid again, and a lower entry that takes
    over the same key. A request in flight names the old or the new vhost, the next request of
    its flow uses either, and every later one follows the model."""
    env = TjwEnv(dut, seed=3004)
    await vh.start_vhosts(env)
    rng = env.rng
    flows = rng.sample(range(env.flows), 40)
    moves = [(vh.alias_vhost(1), vh.ALIAS_VALID | 9), (vh.alias_vhost(1), 0), (vh.alias_vhost(1), vh.ALIAS_VALID | 2),
             (vh.alias_key(0), vh.key_of(API)), (vh.alias_vhost(0), vh.ALIAS_VALID | 14), (vh.alias_vhost(0), 0),
             (vh.alias_key(0), vh.key_of(SHOP)), (vh.alias_vhost(0), vh.ALIAS_VALID | 1)]
    hosts = [SHOP, API, WIKI, None]
    every = set(range(vh.VHOSTS))
    window = vh.SettingWindow(env, lambda expected: every, lambda expected: every, followers=True)
    env.set_backpressure(0.2)
    opened = set()
    for address, value in moves:
        streams = {}
        for flow in flows:
            streams[flow] = env.flow_segments(flow, site_stream(rng, 3, hosts), open=flow not in opened,
                                              low=24, high=200)
            opened.add(flow)
        env.send(traffic.interleave(streams, rng))
        await env.wait_cycles(rng.randint(50, 600))
        await window.write(address, value)
    for flow in flows:
        env.send(segment(flow, site_stream(rng, 2, hosts), close=True))
    await finish(env, counters=EXACT_COUNTERS)
    dut._log.info("%d verdicts, %d checked by the predicate, %d of them differed from the model",
                  env.scoreboard.matched, window.loosened, env.scoreboard.loosened)
    conclude(env)


# Images with different masks

@cocotb.test()
async def test_commit_between_masks_with_all_flows_open(dut):
    """Every flow has request 1 open, holding image 0 (vhosts 1 to 7), when image 1 (vhosts 8 to
    15) is committed. Half the flows are bound to vhosts 0 to 15, the others learned a vhost from
    request 0. Request 1 uses image 0's mask and request 2 image 1's, so each is either its vhost
    or vhost 0 with VHOST_ABSENT, as the model says."""
    env = TjwEnv(dut, seed=3005)
    await env.start()
    masks = (0x00FF, 0xFF01)
    await env.load_image(1, vh.vhost_image(31, env.dict_addr_width, masks[1]))
    await env.load_and_commit(0, vh.vhost_image(30, env.dict_addr_width, masks[0]))
    await vh.write_aliases(env)
    await vh.enable(env)
    rng = env.rng
    sites = [site for site, _ in vh.SITES]
    for flow in range(1, env.flows, 2):
        await vh.bind(env, flow, flow >> 1 & 0xF)

    streams = {}
    for flow in range(env.flows):
        data = vh.site_get(sites[flow % len(sites)], b"/r0") + b"GET /r1?f=%x HTTP/1.1\r\nHost: %s" % (
            flow, rng.choice(sites))
        streams[flow] = [segment(flow, data, open=True)]
    env.send(traffic.interleave(streams, rng))
    await quiet(env)
    refcount, _ = await env.reg_read(regs.DICT_REFCOUNT0)
    assert refcount == env.flows, f"image 0 held by {refcount} requests"
    await env.commit(1)

    streams = {}
    for flow in range(env.flows):
        data = b"\r\nAccept: */*\r\n\r\n" + vh.site_get(rng.choice(sites), b"/r2")
        streams[flow] = [segment(flow, data, close=True)]
    env.set_backpressure(0.1)
    env.send(traffic.interleave(streams, rng))
    await finish(env, limit=400000)
    absent = await env.read_counter(vh.CNT_FLAG_VHOST_ABSENT)
    images = {(verdict.request, verdict.image) for _, verdict in env.scoreboard.received}
    dut._log.info("%d verdicts, %d with VHOST_ABSENT", len(env.scoreboard.received), absent)
    wrong = [] if images == {(0, 0), (1, 0), (2, 1)} else [f"requests and images {sorted(images)}"]
    wrong += [] if absent else ["no request met a vhost outside its image's mask"]
    conclude(env, wrong)


@cocotb.test()
async def test_release_14_reload(dut):
    """Image 0 holds vhosts 1 to 15 and is committed; image 1 becomes active; image 0 is reloaded
    from a file that ends at 0x1804F and committed again. Its first burst cleared the second
    option word, so a flow bound to vhost 6 is scored as vhost 0 with VHOST_ABSENT, and so is a
    flow that learned vhost 1. A second option word written before the next commit sets it."""
    env = TjwEnv(dut, seed=3006)
    await vh.start_vhosts(env)
    await env.load_image(1, vh.vhost_image(41, env.dict_addr_width, 0xFFFF))
    wrong = []

    async def run(flow, what, vhosts, absent):
        await vh.bind(env, flow, 6)
        env.send(segment(flow, vh.site_get(SHOP) * 2, open=True, close=True))
        env.send(segment(flow + 1, vh.site_get(SHOP) * 2, open=True, close=True))
        await quiet(env)
        wrong.extend(expect_vhosts(env, flow, vhosts[0], what + ", bound"))
        wrong.extend(expect_vhosts(env, flow + 1, vhosts[1], what + ", learned"))
        wrong.extend(expect_flags(env, flow, vh.VHOST_ABSENT, absent[0], what + ", bound"))
        wrong.extend(expect_flags(env, flow + 1, vh.VHOST_ABSENT, absent[1], what + ", learned"))

    await run(0x100, "vhost image", ([6, 6], [0, 1]), ([0, 0], [0, 0]))
    await env.commit(1)
    await env.load_image(0, vh.release_14_image(42, env.dict_addr_width))
    await env.commit(0)
    await run(0x110, "release 1.4 reload", ([0, 0], [0, 0]), ([vh.VHOST_ABSENT] * 2, [0, vh.VHOST_ABSENT]))
    await env.commit(1)
    await env.dict_write(regs.image_base(0) + vh.VHOST_OPTION_OFFSET, vh.vhost_word(0x0040))
    await env.commit(0)
    await run(0x120, "vhost 6 alone", ([6, 6], [0, 0]), ([0, 0], [0, vh.VHOST_ABSENT]))
    await finish(env)
    conclude(env, wrong)


# Bindings against repairs and reset

def without_first(beats):
    beats[0].first = False
    return beats


@cocotb.test()
async def test_bindings_against_repair_and_reset(dut):
    """A framing repair that closes a segment leaves a pending binding alone; one that starts a
    closed flow without first, or opens a flow on a beat without first, consumes it. Then a reset
    in the middle of traffic removes every pending binding, and a beat offered in the first cycle
    after reset opens a flow whose binding was removed: it is unbound and learns."""
    env = TjwEnv(dut, seed=3007)
    await vh.start_vhosts(env)
    wrong = []
    kept, started, reopened, other = 0x0C0, 0x0C1, 0x0C2, 0x0C3

    env.send(segment(kept, b"GET /a HTTP/1.1\r\nHost: shop.example.com\r\n\r\nGET /b", open=True))
    env.send(segment(reopened, b"GET /c HTTP/1.1\r\nHost: api.example.com\r\n\r\nGET /d", open=True))
    await quiet(env)
    for flow, vhost in ((kept, 3), (started, 4), (reopened, 5)):
        await vh.bind(env, flow, vhost)

    # kept: another flow's first beat cuts its segment, which is repaired and ends no connection
    env.send([traffic.Beat(kept, b" HTTP/1.1\r\n", first=True)])
    env.send(segment(other, b"GET /o HTTP/1.1\r\n\r\n", open=True, close=True))
    # started: a segment without first on a closed flow starts it
    env.send(without_first(segment(started, vh.site_get(WIKI, b"/e"))))
    # reopened: open on a beat without first, inside another flow's segment
    env.send([traffic.Beat(other, b"GET /p HTTP/1.1\r\n", first=True, open=True)])
    env.send(without_first(segment(reopened, vh.site_get(WIKI, b"/f"), open=True)))
    env.send([traffic.Beat(other, b"\r\n", first=True, last=True, close=True)])
    await quiet(env)
    env.send(segment(kept, b"\r\n", close=True))
    env.send(segment(kept, vh.site_get(WIKI, b"/g"), open=True, close=True))
    env.send(segment(started, b"", close=True))
    env.send(segment(reopened, b"", close=True))
    await finish(env)
    wrong += expect_vhosts(env, kept, [0, 1, 3], "repair without a start")
    wrong += expect_vhosts(env, started, [4], "repair that starts a closed flow")
    wrong += expect_vhosts(env, reopened, [0, 2, 5], "open on a beat without first")
    repairs = await env.read_counter(regs.CNT_FRAMING_REPAIRS)
    dut._log.info("FRAMING_REPAIRS %d", repairs)

    # Reset in the middle of traffic, with bindings pending
    victim = 0x0D0
    for flow in range(victim, victim + 8):
        await vh.bind(env, flow, 7)
    env.send(env.flow_beats(0x0E0, site_stream(env.rng, 40), close=True))
    await env.wait_cycles(150)
    first = traffic.Beat(victim, b"GET /first HTTP/1.1\r\nAccept: x", first=True, open=True)
    env.source.clear()
    taken = await env.reset(first_beat=first)
    assert taken == 1, f"the first beat after reset was taken after {taken} cycles"
    await env.load_and_commit(0, vh.vhost_image(7, env.dict_addr_width))
    await vh.write_aliases(env)
    await vh.enable(env)
    env.send(segment(victim, b"\r\n\r\n" + vh.site_get(SHOP, b"/second")))
    env.send(segment(victim, vh.site_get(SHOP, b"/third"), close=True))
    env.send(segment(victim + 1, vh.site_get(SHOP) * 2, open=True, close=True))
    await finish(env)
    wrong += expect_vhosts(env, victim, [0, 0, 1], "bound before reset, opened in the first cycle after")
    wrong += expect_vhosts(env, victim + 1, [0, 1], "bound before reset")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 0, "BINDINGS")
    conclude(env, wrong)


# Early verdicts

def uniform_vhost_image(env):
    """Every word hits every vector, and class 2 outweighs the others, so a check with any token
    fires when class 2 is enabled."""
    weights = [1, 2, 255, 3, 1, 2, 1, 3]
    codebook = [[255] * 8] + [[weight] * 8 for weight in weights]
    return traffic.uniform_image((1 << 72) - 1, codebook, env.dict_addr_width) + bytes(8) + vh.vhost_word(0xFFFF)


@cocotb.test()
async def test_early_verdicts_and_host(dut):
    """Checks before the Host line, inside its value, after one Host line and after two. The early
    verdict reports the Host result as far as seen, the end sends nothing, and the key still
    teaches the flow, whose next request uses it."""
    env = TjwEnv(dut, seed=3008)
    env.scoreboard.expected_log = []
    await env.start()
    await env.load_and_commit(0, uniform_vhost_image(env))
    await vh.write_aliases(env)
    await vh.enable(env)
    await env.reg_write(regs.EARLY_CTRL, regs.early_class(2))
    request = b"GET /a?x=1 HTTP/1.1\r\nHost: api.example.com\r\nHost: wiki.example.org\r\nAccept: */*\r\n\r\n"
    cuts = [request.index(b"Host"), request.index(b"api") + 3, request.index(b"Host: wiki"),
            request.index(b"Accept")]
    bound = 0x0F8
    await vh.bind(env, bound, 11)
    flows = []
    for number, cut in enumerate(cuts):
        flow = 0x0F0 + number
        for target in (flow, bound) if number == 0 else (flow,):
            env.send(segment(target, request[:cut], open=True))
            env.send(segment(target, request[cut:] + vh.site_get(SHOP, b"/next"), close=True))
            flows.append(target)
    await finish(env)
    wrong = []
    for flow in flows:
        flags = [vh.flags_of(verdict) & regs.EARLY for verdict in env.verdicts(flow)]
        if flags != [regs.EARLY, 0]:
            wrong.append(f"flow {flow:#x}: EARLY flags {flags}, expected an early verdict and a plain one")
        for verdict in env.verdicts(flow):
            dut._log.info("early case: %s", vh.describe(verdict))
    for flow in flows[:1] + flows[2:]:
        wrong += expect_vhosts(env, flow, [0, 2], "learned from a key after the check")
    wrong += expect_vhosts(env, bound, [11, 11], "bound")
    wrong += await expect_counter(env, regs.CNT_EARLY_ENDED, len(flows), "EARLY_ENDED")
    conclude(env, wrong)


# Bigrams, ECC and the verdict port

@cocotb.test()
async def test_bigrams_with_vhosts(dut):
    """The bigram test texts as Host-carrying requests on bound and unbound flows, with bigrams in
    every section. Pairs form inside a Host value under the HDR bit and never across HDR and
    HOST, and BIGRAMS and every verdict follow the model."""
    env = TjwEnv(dut, seed=3009)
    option = traffic.option_word(regs.SECTION_ALL, 2)
    await vh.start_vhosts(env, option=option)
    rng = env.rng
    flows = rng.sample(range(env.flows), 24)
    for flow in flows[:12]:
        await vh.bind(env, flow, rng.randrange(1, vh.VHOSTS))
    texts = case_requests()
    hosts = [site for site, _ in vh.SITES] + [b"union select", b"etc passwd", b"x<script>alert(1)"]
    streams = {}
    for flow in flows:
        data = b""
        for _ in range(4):
            text = rng.choice(texts)
            data += text.replace(b"Host: example.com", b"Host: " + rng.choice(hosts), 1)
        streams[flow] = env.flow_segments(flow, data, close=True, low=16, high=400)
    env.set_backpressure(0.2)
    env.send(traffic.interleave(streams, rng))
    await finish(env)
    bigrams = await env.read_counter(regs.CNT_BIGRAMS)
    dut._log.info("BIGRAMS %d over %d verdicts", bigrams, env.scoreboard.matched)
    conclude(env, [] if bigrams else ["no bigram formed"])


@cocotb.test()
async def test_ecc_on_salted_words(dut):
    """A flow bound to vhost 6 looks up one URI token, whose words sit at the salted indices. A
    single flipped bit at a salted index is corrected and counted, two make DICT_ERROR, and a
    flip at the token's vhost 0 index is never read by the vhost 6 request."""
    env = TjwEnv(dut, seed=3010)
    await env.start()
    await env.reg_write(regs.SCRUB_CTRL, regs.scrub_ctrl(False, 1))
    await env.load_and_commit(0, vh.vhost_image(51, env.dict_addr_width))
    await vh.enable(env)
    await env.reg_write(regs.SECTION_MASK, regs.SECTION_URI)
    ram = DictRam(dut, env.model)
    vhost = 6
    cases = [("clean", []), ("one bit, partition 0", [(0, [5])]), ("one bit, partition 2", [(2, [71])]),
             ("two bits", [(1, [3, 40])]), ("unsalted index", [])]
    flow = 0x1C0
    for number, (what, flips) in enumerate(cases):
        token = b"salted%02d" % number
        salted = token_indices(token, env.dict_addr_width)
        salted = [index ^ vh.salt(vhost, part, env.dict_addr_width) for part, index in enumerate(salted)]
        if what == "unsalted index":
            for part, index in enumerate(token_indices(token, env.dict_addr_width)):
                for lane in range(LANES):
                    ram.flip(lane, 0, part, index, 7, 9)
        for part, positions in flips:
            for lane in range(LANES):
                ram.flip(lane, 0, part, salted[part], *positions)
        await vh.bind(env, flow, vhost)
        env.send(segment(flow, b"GET /" + token + b" HTTP/1.1\r\n\r\n", open=True, close=True))
        await quiet(env)
        dut._log.info("%s: %s", what, "; ".join(vh.describe(verdict) for verdict in env.verdicts(flow)))
        flow += 1
    corrected = await env.read_counter(regs.CNT_ECC_CORRECTED)
    uncorrectable = await env.read_counter(regs.CNT_ECC_UNCORR)
    await finish(env)
    conclude(env, [] if (corrected, uncorrectable) == (2, 1) else
             [f"ECC_CORRECTED {corrected}, ECC_UNCORR {uncorrectable}, expected 2 and 1"])


@cocotb.test()
async def test_stalled_verdict_port(dut):
    """Bound and unbound flows, keep-alive and single-request connections, with the verdict port
    stalling for hundreds of cycles at a time, so the stall reaches the input while keys, ends
    and bindings are in flight."""
    env = TjwEnv(dut, seed=3011)
    await vh.start_vhosts(env)
    rng = env.rng
    flows = rng.sample(range(env.flows), 64)
    for flow in flows[::2]:
        await vh.bind(env, flow, rng.randrange(vh.VHOSTS))
    streams = {}
    for number, flow in enumerate(flows):
        count = 1 if number % 3 == 0 else rng.randint(2, 6)
        streams[flow] = env.flow_segments(flow, site_stream(rng, count), close=True, low=16, high=300)
    env.set_backpressure(0.3, long_chance=0.002, long_cycles=(200, 1500))
    env.send(traffic.interleave(streams, rng))
    await finish(env, limit=400000)
    stalls = await env.read_counter(regs.CNT_INPUT_STALLS, check=False)
    dut._log.info("%d verdicts, INPUT_STALLS %d", env.scoreboard.matched, stalls)
    conclude(env, [] if stalls else ["the stalls never reached the input"])
