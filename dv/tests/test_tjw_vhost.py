"""Virtual hosts at the top level: bindings, the Host key, learning and the HOST column."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
import tjw_vhost as vh
from tjw_env import TjwEnv

BEAT = traffic.BEAT_BYTES
NO_HDR = regs.SECTION_ALL & ~regs.SECTION_HDR
SHOP, API, WIKI, STATIC, BLOG, MAIL = (b"shop.example.com", b"api.example.com", b"wiki.example.org",
                                       b"static.example.net", b"blog.test", b"mail.test")

# One-character host names for beats packed with one-character tokens
SHORT_SITES = [(b"k", 8), (b"z", 11)]

ATTACKS = [(1, b"x<script>alert(1)</script>"),
           (2, b"x' or 1=1 union select password from users--"),
           (3, b"*)(uid=*))(|(uid=*"),
           (4, b"' or count(/child::node())=1 or '"),
           (5, b"../../../etc/passwd"),
           (6, b";cat /etc/passwd|id"),
           (7, b"<!--#exec cmd=\"ls -la\"-->")]


def segment(flow, data, **options):
    return traffic.segment_beats(flow, data, **options)


async def quiet(env):
    await env.drain()
    await env.wait_cycles(64)


async def finish(env, counters=vh.CHECKED_COUNTERS, limit=200000):
    await env.drain(limit=limit)
    env.set_backpressure(0)
    env.set_input_gaps(0)
    env.scoreboard.parking = False
    await env.check_counters(counters)
    for address in (regs.DICT_REFCOUNT0, regs.DICT_REFCOUNT1, regs.IRQ_STATUS, vh.VHOST_CTRL):
        await env.reg_read(address)


def conclude(env, wrong=()):
    """The scoreboard's errors and the test's own, in one failure. The test's own are always
    logged, however many errors came before them."""
    for line in wrong:
        env.log.error("case: %s", line)
        env.scoreboard.errors.append(line)
    env.check()


async def expect_counter(env, index, value, what):
    seen = await env.read_counter(index)
    return [] if seen == value else [f"{what}: counter {index} reads {seen}, expected {value}"]


def model_verdicts(env, flow):
    log = env.scoreboard.expected_log or []
    return [verdict for verdict in log if verdict.flow == flow]


def expect_vhosts(env, flow, wanted, what):
    """The case the test builds, as the specification gives it: the vhost each request used. The
    model's verdicts are held to it too, so that a wrong case shows which side left it."""
    wrong = []
    for side, verdicts in (("model", model_verdicts(env, flow)), ("block", env.verdicts(flow))):
        seen = [vh.vh_of(verdict).vhost for verdict in verdicts]
        if seen != list(wanted):
            details = "; ".join(vh.describe(verdict) for verdict in verdicts)
            wrong.append(f"{what} (flow {flow:#x}), {side}: vhosts {seen}, expected {list(wanted)}: {details}")
    return wrong


def expect_flags(env, flow, mask, wanted, what):
    seen = [vh.flags_of(verdict) & mask for verdict in env.verdicts(flow)]
    if seen != list(wanted):
        return [f"{what} (flow {flow:#x}): flags {[hex(f) for f in seen]} under {mask:#x}, "
                f"expected {[hex(f) for f in wanted]}"]
    return []


# Review row 26: bindings are consumed in acceptance order

@cocotb.test()
async def test_binding_behind_held_verdicts(dut):
    """Connection A on flow 0x2A1 is accepted while the verdict port is held and 80 verdicts of
    another flow wait ahead of it. The binding for the next connection B is then written and
    answered, and B's open is handed over. A started before the binding, so it is unbound, and B
    uses vhost 7 for both its requests whatever their Host names."""
    env = TjwEnv(dut, seed=2601)
    await vh.start_vhosts(env)
    flow, filler = 0x2A1, 0x155
    env.sink.pause = True
    base = env.accepted_beats
    ahead = segment(filler, b"x\n\n" * 80, open=True, close=True)
    first = segment(flow, vh.site_get(SHOP, b"/a"), open=True, close=True)
    env.send(ahead + first)
    for _ in range(4000):
        if env.accepted_beats - base >= len(ahead) + len(first):
            break
        await env.wait_cycles(1)
    assert env.accepted_beats - base >= len(ahead) + len(first), "connection A was never accepted"
    await env.wait_cycles(32)
    assert not env.scoreboard.received, "a verdict left while the port was held"

    await vh.bind(env, flow, 7)
    env.send(segment(flow, vh.site_get(SHOP, b"/b1") + vh.site_get(API, b"/b2"), open=True, close=True))
    await env.wait_cycles(300)
    env.sink.pause = False
    await finish(env)
    wrong = expect_vhosts(env, flow, [0, 7, 7], "A unbound, then B bound to 7")
    wrong += expect_flags(env, flow, vh.VHOST_MISMATCH, [vh.VHOST_MISMATCH] * 3, "A and B named other vhosts")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 1, "BINDINGS")
    conclude(env, wrong)


@cocotb.test()
async def test_binding_writes(dut):
    """A binding written while its flow is open waits for the flow's next open. A cancel removes a
    binding, a second bind replaces the first, an open on an open flow and an implicit open after
    a close each consume the binding, and a close or an abort leave it pending."""
    env = TjwEnv(dut, seed=2602)
    await vh.start_vhosts(env)
    env.set_backpressure(0.2)
    wrong = []

    # Written while the flow is open
    flow = 0x031
    env.send(segment(flow, vh.site_get(API, b"/one") + b"GET /two HTTP/1.1\r\n", open=True))
    await quiet(env)
    await vh.bind(env, flow, 4)
    env.send(segment(flow, b"Host: blog.test\r\n\r\n" + vh.site_get(WIKI, b"/three"), close=True))
    await quiet(env)
    env.send(segment(flow, vh.site_get(MAIL, b"/again") * 2, open=True, close=True))
    await quiet(env)
    wrong += expect_vhosts(env, flow, [0, 2, 5, 4, 4], "bound while open")

    # Cancelled
    flow = 0x032
    await vh.bind(env, flow, 5)
    await vh.cancel(env, flow)
    env.send(segment(flow, vh.site_get(WIKI, b"/c") * 2, open=True, close=True))
    await quiet(env)
    wrong += expect_vhosts(env, flow, [0, 3], "cancelled")

    # Replaced
    flow = 0x033
    await vh.bind(env, flow, 5)
    await vh.bind(env, flow, 9)
    env.send(segment(flow, vh.site_get(WIKI, b"/r") * 2, open=True, close=True))
    await quiet(env)
    wrong += expect_vhosts(env, flow, [9, 9], "replaced")

    # Open on an open flow with a request in progress
    flow = 0x034
    env.send(segment(flow, b"GET /held HTTP/1.1\r\nHost: shop.example.com\r\n", open=True))
    await quiet(env)
    await vh.bind(env, flow, 6)
    env.send(segment(flow, vh.site_get(API, b"/new") * 2, open=True, close=True))
    await quiet(env)
    wrong += expect_vhosts(env, flow, [0, 6, 6], "open on open")
    wrong += expect_flags(env, flow, regs.TRUNCATED, [regs.TRUNCATED, 0, 0], "open on open")

    # Close and abort leave it pending, an implicit open takes it
    flow = 0x035
    env.send(segment(flow, vh.site_get(SHOP, b"/x") + b"GET /cut", open=True))
    await quiet(env)
    await vh.bind(env, flow, 12)
    env.send(segment(flow, b"", close=True))
    await quiet(env)
    env.send(segment(flow, vh.site_get(SHOP, b"/y"), open=True, abort=True))
    await quiet(env)
    env.send(segment(flow, vh.site_get(SHOP, b"/z") + b"GET /cut2"))
    await quiet(env)
    await vh.bind(env, flow, 13)
    env.send(segment(flow, b"", abort=True))
    await quiet(env)
    env.send(segment(flow, vh.site_get(SHOP, b"/w"), close=True))
    await finish(env)
    wrong += expect_vhosts(env, flow, [0, 1, 12, 0, 1, 13], "close, abort and implicit opens")
    wrong += expect_flags(env, flow, regs.TRUNCATED | regs.ABORTED,
                          [0, regs.TRUNCATED, 0, 0, regs.TRUNCATED | regs.ABORTED, 0], "close, abort and implicit opens")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, 5, "BINDINGS")
    conclude(env, wrong)


@cocotb.test()
async def test_bound_flows(dut):
    """Flows bound to every vhost send requests whose Host names other sites, unknown names or
    nothing: each request uses its binding, and the flag marks the requests whose key named
    another vhost. A flow bound to vhost 0 is bound too and learns nothing."""
    env = TjwEnv(dut, seed=2603)
    await vh.start_vhosts(env)
    env.set_backpressure(0.3)
    hosts = [SHOP, API, b"unknown.example.com", None, WIKI, b"Shop.Example.COM:443"]
    streams = {}
    for vhost in range(vh.VHOSTS):
        flow = 0x700 + vhost
        await vh.bind(env, flow, vhost)
        data = b""
        for number, host in enumerate(hosts):
            if host is None:
                data += http.request_head(b"GET", b"/none/%d" % number)
            else:
                data += vh.site_get(host, b"/p/%d" % number)
        streams[flow] = env.flow_segments(flow, data, close=True, low=30, high=200)
    env.send(traffic.interleave(streams, env.rng))
    await finish(env)
    wrong = []
    for vhost in range(vh.VHOSTS):
        wrong += expect_vhosts(env, 0x700 + vhost, [vhost] * len(hosts), f"bound to {vhost}")
    wrong += await expect_counter(env, vh.CNT_BINDINGS, vh.VHOSTS, "BINDINGS")
    conclude(env, wrong)


@cocotb.test()
async def test_absent_vhost(dut):
    """With a vhost mask of 0x000E, a flow bound to 5 is scored as vhost 0 with VHOST_ABSENT, one
    bound to 2 uses 2, and an unbound flow that learns vhost 4 uses 0 with VHOST_ABSENT."""
    env = TjwEnv(dut, seed=2604)
    await vh.start_vhosts(env, mask=0x000E)
    await vh.bind(env, 0x050, 5)
    await vh.bind(env, 0x051, 2)
    env.send(segment(0x050, vh.site_get(BLOG) * 2, open=True, close=True))
    env.send(segment(0x051, vh.site_get(API) * 2, open=True, close=True))
    env.send(segment(0x052, vh.site_get(STATIC) * 2 + vh.site_get(WIKI) * 2, open=True, close=True))
    await finish(env)
    wrong = expect_vhosts(env, 0x050, [0, 0], "bound to an absent vhost")
    wrong += expect_flags(env, 0x050, vh.VHOST_ABSENT, [vh.VHOST_ABSENT] * 2, "bound to an absent vhost")
    wrong += expect_vhosts(env, 0x051, [2, 2], "bound to a present vhost")
    wrong += expect_vhosts(env, 0x052, [0, 0, 0, 3], "learned an absent vhost")
    wrong += expect_flags(env, 0x052, vh.VHOST_ABSENT, [0, vh.VHOST_ABSENT, vh.VHOST_ABSENT, 0],
                          "learned an absent vhost")
    conclude(env, wrong)


# Review row 27: key-only slots among markers and full beats

def short_sites():
    return vh.SITES + SHORT_SITES


@cocotb.test()
async def test_key_only_slot_pipelined(dut):
    """With HDR out of SECTION_MASK every key is key-only. Four pipelined requests are sent at
    every alignment to the beat, so one of them puts the specification's example in one beat:
    the key, the request's end and the next request's first tokens. Each request after the first
    uses the vhost the one before it named."""
    env = TjwEnv(dut, seed=2701)
    await vh.start_vhosts(env, sites=short_sites())
    await env.reg_write(regs.SECTION_MASK, NO_HDR)
    stream = (b"GET /start HTTP/1.1\r\nHost: shop.example.com\r\n\r\n"
              b"GET /cart HTTP/1.1\r\nHost: api.example.com\r\n\r\n"
              b"GET /v1 HTTP/1.1\r\nHost: wiki.example.org\r\n\r\n"
              b"GET /last HTTP/1.1\r\n\r\n")
    example = stream.index(b"Host: api")
    assert stream[example:example + BEAT] == b"Host: api.example.com\r\n\r\nGET /v1"
    env.set_backpressure(0.2)
    flows = []
    for shift in range(BEAT):
        flow = 0x900 + shift
        sizes = [shift] if shift else []
        env.send(segment(flow, stream, open=True, close=True, beat_sizes=sizes + [BEAT] * 8))
        flows.append(flow)
    await finish(env)
    wrong = []
    for flow in flows:
        wrong += expect_vhosts(env, flow, [0, 1, 2, 3], "pipelined with key-only slots")
        tokens = [verdict.tokens for verdict in env.verdicts(flow)]
        if tokens != [4, 4, 4, 4]:
            wrong.append(f"flow {flow:#x}: tokens {tokens}, keys counted as tokens")
    conclude(env, wrong)


@cocotb.test()
async def test_key_only_slot_in_full_beats(dut):
    """Form requests end their headers with a one-character Host and bare LF line endings, and
    their bodies are one-character tokens. Where the beat starts at the Host line's LF it holds
    the key-only slot and 15 token ends, and the other alignments put the key at other places
    among 16 or more slots. HDR is out of SECTION_MASK, so the key is key-only."""
    env = TjwEnv(dut, seed=2702)
    await vh.start_vhosts(env, sites=short_sites())
    await env.reg_write(regs.SECTION_MASK, NO_HDR)

    def request(key, letters):
        body = b"&".join(bytes([letter]) for letter in letters)
        return (b"POST /f HTTP/1.1\r\nContent-Length: %d\r\n"
                b"Content-Type: application/x-www-form-urlencoded\r\nHost: %s\n\n" % (len(body), key)) + body

    rng = env.rng
    letters = lambda: [rng.choice(b"abcdefghij") for _ in range(40)]
    stream = request(b"k", letters()) + request(b"z", letters()) + request(b"q", letters()) + request(b"k", letters())
    start = stream.index(b"Host: k\n\n") + len(b"Host: k")
    assert stream[start:start + 2] == b"\n\n"
    env.set_backpressure(0.1)
    flows = []
    for shift in range(BEAT):
        flow = 0xA00 + shift
        first = (start - shift) % BEAT or BEAT
        env.send(segment(flow, stream, open=True, close=True, beat_sizes=[first] + [BEAT] * 40))
        flows.append(flow)
    await finish(env)
    slow = await env.read_counter(regs.CNT_SLOW_TOKENIZER, check=False)
    dut._log.info("SLOW_TOKENIZER %d over %d flows", slow, len(flows))
    wrong = []
    for flow in flows:
        wrong += expect_vhosts(env, flow, [0, 8, 11, 0], "one-character keys in full beats")
    conclude(env, wrong)


# Review row 28: attack strings in the Host value, the HOST column, no pair across the colon

@cocotb.test()
async def test_attack_strings_in_host(dut):
    """Each class's attack string as a Host value, with bigrams in every section, with the feature
    on and then off. The verdicts, token counts and BIGRAMS follow the model either way, and with
    the feature off every vhost field and flag is zero."""
    env = TjwEnv(dut, seed=2801)
    option = traffic.option_word(regs.SECTION_ALL, 2)
    await vh.start_vhosts(env, option=option)
    env.set_backpressure(0.2)
    wrong = []
    for on in (True, False):
        await vh.enable(env, on)
        for cls, text in ATTACKS:
            flow = (0x200 if on else 0x280) + cls
            data = vh.site_get(text, b"/a/%d" % cls) + vh.site_get(SHOP, b"/b")
            env.send(env.flow_beats(flow, data, close=True, low=12, high=80))
        await quiet(env)
        if not on:
            for cls, _ in ATTACKS:
                for verdict in env.verdicts(0x280 + cls):
                    if tuple(vh.vh_of(verdict)) != (0, 0, 0, 0) or vh.flags_of(verdict) >> 11:
                        wrong.append("feature off: " + vh.describe(verdict))
    await finish(env)
    conclude(env, wrong)


@cocotb.test()
async def test_host_column_reset_and_width(dut):
    """DELIM_CLASS after reset, byte by byte, against the specification's table and the model,
    then six-bit writes read back."""
    env = TjwEnv(dut, seed=2802)
    await env.start()
    wrong = []
    for byte in range(256):
        value, _ = await env.reg_read(regs.delim_class(byte))
        if value != vh.reset_delim_class(byte):
            wrong.append(f"DELIM_CLASS[{byte:#04x}] {value:#04x}, the table gives {vh.reset_delim_class(byte):#04x}")
    for byte, value in ((0x3A, 0x1F), (0x41, 0x20), (0x5B, 0x3F), (0xFF, 0xFF), (0x00, 0x40)):
        await env.reg_write(regs.delim_class(byte), value)
        seen, _ = await env.reg_read(regs.delim_class(byte))
        if seen != value & 0x3F:
            wrong.append(f"DELIM_CLASS[{byte:#04x}] written {value:#04x}, read {seen:#04x}")
    conclude(env, wrong)


@cocotb.test()
async def test_no_pair_across_field_name(dut):
    """With bigrams in every section, the HDR token before a Host value and the value's first
    token are in different sections and form no pair, also with the colon cleared from the HDR
    column so that the two touch. Tokens inside the value pair under the HDR bit."""
    env = TjwEnv(dut, seed=2803)
    option = traffic.option_word(regs.SECTION_ALL, 2)
    await vh.start_vhosts(env, option=option)
    cases = [b"Host: admin panel\r\n", b"Host:admin\r\n", b"host:union select\r\n", b"X-Host: admin panel\r\n"]
    counts = []
    for number, line in enumerate(cases * 2):
        if number == len(cases):
            await env.reg_write(regs.delim_class(0x3A), 0x37)
        before = await env.read_counter(regs.CNT_BIGRAMS)
        env.send(segment(0x600 + number, b"GET / HTTP/1.1\r\n" + line + b"\r\n", open=True, close=True))
        await quiet(env)
        counts.append(await env.read_counter(regs.CNT_BIGRAMS) - before)
    dut._log.info("bigrams per case: %s", counts)
    await finish(env)

    # The request line gives (http, 1.1), the two-word values one pair each; X-Host is HDR throughout
    conclude(env, [] if counts[:3] == [2, 1, 2] else [f"bigrams {counts[:3]}, expected [2, 1, 2]"])


# Review row 29: expiry before the Host line

@cocotb.test()
async def test_expiry_before_host(dut):
    """Request 1 of an unbound flow that learned vhost 1, and of a flow bound to vhost 4, has sent
    only its request line when a commit and a release sweep expire it. Its Host line is muted, so
    it teaches nothing: request 2 uses vhost 1 (unbound) or 4 (bound) and is flagged
    VHOST_MISMATCH because its own Host names vhost 2."""
    env = TjwEnv(dut, seed=2901)
    await vh.start_vhosts(env)
    await env.load_image(1, vh.vhost_image(8, env.dict_addr_width))
    unbound, bound = 0x3C0, 0x3C1
    await vh.bind(env, bound, 4)
    for flow in (unbound, bound):
        env.send(segment(flow, vh.site_get(SHOP, b"/r0"), open=True))
        env.send(segment(flow, b"GET /slow?id=1 HTTP/1.1\r\n"))
    await quiet(env)
    await env.commit(1)
    await env.release()
    await quiet(env)
    for flow in (unbound, bound):
        env.send(segment(flow, b"Host: api.example.com\r\nAccept: */*\r\n\r\n"))
        env.send(segment(flow, vh.site_get(API, b"/r2"), close=True))
    await finish(env)
    wrong = expect_vhosts(env, unbound, [0, 1, 1], "unbound")
    wrong += expect_vhosts(env, bound, [4, 4, 4], "bound")
    mask = vh.VHOST_MISMATCH | regs.EXPIRED
    wrong += expect_flags(env, unbound, mask, [vh.VHOST_MISMATCH, regs.EXPIRED, vh.VHOST_MISMATCH], "unbound")
    wrong += expect_flags(env, bound, mask, [vh.VHOST_MISMATCH, regs.EXPIRED, vh.VHOST_MISMATCH], "bound")
    conclude(env, wrong)


# Learning

@cocotb.test()
async def test_keep_alive_learning(dut):
    """The specification's example: three requests with Host: Shop.Example.com:8080 on an unbound
    flow use vhosts 0, 1 and 1, the first with VHOST_MISMATCH. Other flows walk through several
    sites, unknown names, requests without a Host and escaped host names."""
    env = TjwEnv(dut, seed=2902)
    await vh.start_vhosts(env)
    env.set_backpressure(0.2)
    env.send(segment(0x2A1, vh.site_get(b"Shop.Example.com", b"/", port=8080) * 3, open=True, close=True))
    walk = [SHOP, API, b"unknown.example.com", None, b"Wiki.Example.ORG", b"wiki%2Eexample.org", STATIC, None,
            b"%42log.test", b"localhost"]
    data = b""
    for number, host in enumerate(walk):
        data += vh.site_get(host, b"/w/%d" % number) if host else http.get(b"/w/%d" % number, headers=())
    env.send(env.flow_beats(0x2A2, data, close=True, low=40, high=300))
    await finish(env)
    wrong = expect_vhosts(env, 0x2A1, [0, 1, 1], "specification example")
    wrong += expect_flags(env, 0x2A1, vh.VHOST_MISMATCH, [vh.VHOST_MISMATCH, 0, 0], "specification example")
    wrong += expect_vhosts(env, 0x2A2, [0, 1, 2, 0, 0, 3, 3, 4, 4, 5], "walk")
    first = env.verdicts(0x2A1)[0] if env.verdicts(0x2A1) else None
    if first is not None and tuple(vh.vh_of(first)) != (0, 1, 1, 1):
        wrong.append("example request 0: " + vh.describe(first))
    conclude(env, wrong)


@cocotb.test()
async def test_host_split(dut):
    """A Host value cut at every byte, once across two segments with other flows in between and
    once across two beats of one segment. The key is whole either way, so the second request
    uses vhost 4."""
    env = TjwEnv(dut, seed=2903)
    await vh.start_vhosts(env)
    env.set_backpressure(0.1)
    data = vh.site_get(b"Static.Example.NET", b"/s", port=81) + vh.site_get(SHOP, b"/t")
    start = data.index(b"Host:")
    end = data.index(b"\r\n", start) + 2
    flows = []
    for number, cut in enumerate(range(start, end + 1)):
        flow = 0x400 + number
        env.send(segment(flow, data[:cut], open=True))
        for beats in env.other_flows(1, exclude=range(0x400, 0x500)):
            env.send(beats)
        env.send(segment(flow, data[cut:], close=True))
        flows.append(flow)
        flow = 0x480 + number
        first = cut % BEAT or BEAT
        env.send(segment(flow, data, open=True, close=True, beat_sizes=[first] + [BEAT] * 8))
        flows.append(flow)
    await finish(env)
    wrong = []
    for flow in flows:
        wrong += expect_vhosts(env, flow, [0, 4], "split Host")
    conclude(env, wrong)


@cocotb.test()
async def test_host_lines(dut):
    """Host first, between and after other headers; a Host line in the trailers, which is HDR; an
    empty value followed by a second Host line, whose first token is the key; two Host lines,
    where the first key stands; names that are not exactly Host. Every request is followed by one
    without a Host, which shows what the flow learned."""
    env = TjwEnv(dut, seed=2904)
    await vh.start_vhosts(env)
    env.set_backpressure(0.2)
    plain = http.get(b"/next", headers=())
    cases = [
        ("first", http.request_head(b"GET", b"/", [(b"Host", API), (b"Accept", b"*/*"), (b"X-A", b"b")]), 2, 0),
        ("middle", http.request_head(b"GET", b"/", [(b"Accept", b"*/*"), (b"host", API), (b"X-A", b"b")]), 2, 0),
        ("last", http.request_head(b"GET", b"/", [(b"Accept", b"*/*"), (b"X-A", b"b"), (b"HOST", API)]), 2, 0),
        ("trailer", http.chunked(b"/c", [b"a=1", b"b=2"], trailers=[(b"Host", API)], headers=[(b"Host", WIKI)]),
         3, 0),
        ("trailer only", http.chunked(b"/c", [b"a=1"], trailers=[(b"Host", API)], headers=()), 0, 0),
        ("empty then second", b"GET / HTTP/1.1\r\nHost:\r\nHost: api.example.com\r\n\r\n", 2, vh.HOST_DUPLICATE),
        ("blank value", b"GET / HTTP/1.1\r\nHost:   \t\r\n\r\n", 0, 0),
        ("two lines", b"GET / HTTP/1.1\r\nHost: wiki.example.org\r\nHost: api.example.com\r\n\r\n", 3,
         vh.HOST_DUPLICATE),
        ("three lines", b"GET / HTTP/1.1\r\nHost: mail.test\r\nX: y\r\nHost: a\r\nHost: api.example.com\r\n\r\n", 6,
         vh.HOST_DUPLICATE),
        ("space before colon", b"GET / HTTP/1.1\r\nHost : api.example.com\r\n\r\n", 0, 0),
        ("longer name", b"GET / HTTP/1.1\r\nHostname: api.example.com\r\nX-Host: api.example.com\r\n\r\n", 0, 0),
        ("bare LF", b"GET / HTTP/1.1\nHost: api.example.com\n\n", 2, 0),
        ("no space", b"GET / HTTP/1.1\r\nHost:api.example.com\r\n\r\n", 2, 0),
        ("port only", b"GET / HTTP/1.1\r\nHost: :8080\r\n\r\n", 0, 0),
    ]
    for number, (_, request, _, _) in enumerate(cases):
        env.send(env.flow_beats(0x500 + number, request + plain, close=True, low=10, high=90))
    await finish(env)
    wrong = []
    for number, (what, _, learned, flags) in enumerate(cases):
        flow = 0x500 + number
        wrong += expect_vhosts(env, flow, [0, learned], what)
        wrong += expect_flags(env, flow, vh.HOST_DUPLICATE, [flags, 0], what)
    conclude(env, wrong)


@cocotb.test()
async def test_ipv6_literal(dut):
    """Host: [2001:db8::1]:8080 gives the key [2001 with the reset column, which names nothing.
    With the colon cleared from the HOST column the whole value is one token and the key, port
    included, and its alias names vhost 9."""
    env = TjwEnv(dut, seed=2905)
    literal = b"[2001:db8::1]:8080"
    await vh.start_vhosts(env, sites=vh.SITES + [(literal, 9)])
    data = vh.site_get(literal, b"/six") * 2
    env.send(segment(0x610, data, open=True, close=True))
    await quiet(env)
    await env.reg_write(regs.delim_class(0x3A), 0x1F)
    env.send(segment(0x611, data, open=True, close=True))
    await finish(env)
    wrong = expect_vhosts(env, 0x610, [0, 0], "reset column")
    wrong += expect_vhosts(env, 0x611, [0, 9], "colon cleared")
    conclude(env, wrong)
