"""Random virtual host traffic over all 4,096 flows, checked verdict by verdict against the model."""

import re

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
import tjw_vhost as vh
from test_tjw_vhost import conclude, finish
from tjw_env import TjwEnv

HOST_LINE = re.compile(rb"Host: [^\r\n]*\r\n")
QUEUE_LOW = 400
BATCH = 24


def host_value(rng):
    roll = rng.random()
    if roll < 0.6:
        site = rng.choice(vh.SITES)[0]
        if rng.random() < 0.3:
            site = bytes(c ^ 0x20 if 0x61 <= c <= 0x7A and rng.random() < 0.4 else c for c in site)
        if rng.random() < 0.2:
            site += b":%d" % rng.choice((80, 443, 8080))
        if rng.random() < 0.05:
            site = site.replace(b".", b"%2E", 1)
        return site
    if roll < 0.8:
        return rng.choice(vh.UNKNOWN_HOSTS)
    if roll < 0.9:
        return None
    return rng.choice([b"", b" ", b"x<script>alert(1)", b"[::1]:80", b"a.b.c", b"%41pi.example.com"])


def random_request(rng):
    """A random request whose Host line is replaced, dropped or doubled."""
    request = http.random_request(rng) if rng.random() < 0.8 else http.nasty_request(rng)
    host = host_value(rng)
    if host is None:
        return HOST_LINE.sub(b"", request, count=1)
    line = b"Host: " + host + b"\r\n"
    if rng.random() < 0.05:
        line += b"Host: " + rng.choice(vh.SITES)[0] + b"\r\n"
    return HOST_LINE.sub(lambda _: line, request, count=1)


class Mix:
    """Connections over all flows, each bound or not, keep-alive or single, and sometimes left
    open so that the flow's next connection opens on it. A flow gets a new connection only when
    all its beats were accepted, and its binding is written before the connection is queued,
    so the binding's order against its segments is never free."""

    def __init__(self, env, bound_share, keep_alive_share):
        self.env = env
        self.bound_share = bound_share
        self.keep_alive_share = keep_alive_share
        self.queued = [0] * env.flows
        self.connections = 0
        self.bound = 0
        self.requests = 0
        env.beat_hooks.append(self.accepted)

    def accepted(self, flow, beat, verdicts):
        self.queued[flow] -= 1

    def connection(self, flow):
        rng = self.env.rng
        count = rng.randint(2, 5) if rng.random() < self.keep_alive_share else 1
        data = b"".join(random_request(rng) for _ in range(count))
        self.requests += count
        left_open = rng.random() < 0.1
        if left_open:
            data += random_request(rng)[:rng.randint(1, 60)]
        return self.env.flow_segments(flow, data, close=not left_open, low=24, high=600,
                                      holes=0.05)

    async def batch(self):
        env = self.env
        rng = env.rng
        flows = set()
        while len(flows) < BATCH:
            flow = rng.randrange(env.flows)
            if not self.queued[flow]:
                flows.add(flow)
        streams = {}
        for flow in sorted(flows):
            if rng.random() < self.bound_share:
                await vh.bind(env, flow, rng.randrange(vh.VHOSTS))
                self.bound += 1
            elif rng.random() < 0.05:
                await vh.cancel(env, flow)
            streams[flow] = self.connection(flow)
            self.queued[flow] += sum(len(segment) for segment in streams[flow])
            self.connections += 1
        env.send(traffic.interleave(streams, rng, repeat=0.2))

    async def run(self, connections):
        while self.connections < connections:
            if self.env.source.count() < QUEUE_LOW:
                await self.batch()
            else:
                await self.env.wait_cycles(16)


async def random_mix(dut, seed, connections, option=0, backpressure=(0.2, 0.0), mask=0xFFFF):
    env = TjwEnv(dut, seed=seed)
    await vh.start_vhosts(env, option=option, mask=mask)
    probability, long_chance = backpressure
    env.set_backpressure(probability, long_chance=long_chance, long_cycles=(100, 800))
    mix = Mix(env, bound_share=0.4, keep_alive_share=0.6)
    await mix.run(connections)
    await finish(env, limit=400000)
    received = [verdict for _, verdict in env.scoreboard.received]
    counts = {name: sum(1 for verdict in received if vh.flags_of(verdict) & flag)
              for name, flag in (("VHOST_MISMATCH", vh.VHOST_MISMATCH), ("HOST_DUPLICATE", vh.HOST_DUPLICATE),
                                 ("VHOST_ABSENT", vh.VHOST_ABSENT))}
    used = sorted({vh.vh_of(verdict).vhost for verdict in received})
    dut._log.info("seed %d: %d connections, %d bound, %d requests sent, %d verdicts, flags %s, vhosts used %s",
                  seed, mix.connections, mix.bound, mix.requests, len(received), counts, used)
    dut._log.info("%s", env.latency_summary())
    wrong = [] if mix.bound and counts["VHOST_MISMATCH"] and len(used) > 8 else ["the mix missed bound flows, "
                                                                                 "mismatches or most vhosts"]
    if mask != 0xFFFF and not counts["VHOST_ABSENT"]:
        wrong.append("no request met a vhost outside the image's mask")
    conclude(env, wrong)


@cocotb.test()
async def test_random_mix(dut):
    await random_mix(dut, 4001, 700)


@cocotb.test()
async def test_random_mix_bigrams_and_stalls(dut):
    """Bigrams in every section, long stalls of the verdict port, and vhosts 9 and 14 missing from
    the image's mask."""
    await random_mix(dut, 4002, 500, option=traffic.option_word(regs.SECTION_ALL, 2),
                     backpressure=(0.3, 0.001), mask=0xBDFF)
