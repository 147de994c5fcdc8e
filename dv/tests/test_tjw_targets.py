"""Throughput, latency and accuracy targets."""

import os
import subprocess
import sys
import tempfile

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv

WINDOW = 20000
ACCEPT_TARGET = 0.99
ONE_CHAR_WINDOW = 8000
ONE_CHAR_TARGET = 0.5
LATENCY_TARGET = 48
ACCURACY_TARGET = 0.95
MAX_TOKEN_ENDS = 8

# Every target is measured with all of NORM_CTRL on, an image built under that setting and the
# corpus with its encoded variants
NORM = regs.NORM_ALL


class FlowStreams:
    """An endless request stream per flow, handed out in segments."""

    def __init__(self, env, make_request):
        self.env = env
        self.make_request = make_request
        self.pending = {}
        self.opened = set()

    def segment(self, flow, size):
        data = self.pending.get(flow, b"")
        while len(data) < size:
            data += self.make_request()
        piece, self.pending[flow] = data[:size], data[size:]
        beats = traffic.segment_beats(flow, piece, open=flow not in self.opened)
        self.opened.add(flow)
        return beats

    def finish(self, flow):
        """The rest of the flow's current request, with a close."""
        data = self.pending.pop(flow, b"")
        return traffic.segment_beats(flow, data, close=True) if flow in self.opened else []


def loaded_traffic(env, streams, beats_wanted, low=64, high=1460):
    beats = []
    while len(beats) < beats_wanted:
        flow = env.rng.randrange(env.flows)
        beats += streams.segment(flow, env.rng.randint(low, high))
    return beats


async def measure_window(env, cycles):
    """Accepted beats and bytes over a window that starts at the first accepted beat."""
    while env.accepted_beats == 0:
        await env.wait_cycles(1)
    beats, data = env.accepted_beats, env.accepted_bytes
    await env.wait_cycles(cycles)
    return env.accepted_beats - beats, env.accepted_bytes - data


def bounded_request(env, minimum=32):
    while True:
        request = http.random_request(env.rng, body_chance=0.3, chunk_chance=0.1)
        if len(request) >= minimum and http.token_ends_per_window(request) <= MAX_TOKEN_ENDS - 1:
            return request


def corpus_requests(env, minimum=32):
    """Corpus requests of the first target's load: at least minimum bytes, at most
    MAX_TOKEN_ENDS - 1 token ends in any 32 bytes."""
    train, heldout, _, _ = encoded_corpus(env.dict_addr_width)
    return [data for _, data in train + heldout
            if len(data) >= minimum and http.token_ends_per_window(data) <= MAX_TOKEN_ENDS - 1]


async def start_encoded(env, image=0):
    """Reset, the corpus image loaded and committed, NORM_CTRL set."""
    _, _, data, _ = encoded_corpus(env.dict_addr_width)
    await env.start()
    await env.load_and_commit(image, data)
    await env.reg_write(regs.NORM_CTRL, NORM)


@cocotb.test()
async def test_accept_rate_and_latency(dut):
    env = TjwEnv(dut, seed=71)
    await start_encoded(env)
    pool = corpus_requests(env)
    streams = FlowStreams(env, lambda: env.rng.choice(pool))
    env.send(loaded_traffic(env, streams, WINDOW + 1000))
    accepted, _ = await measure_window(env, WINDOW)
    rate = accepted / WINDOW
    window_latencies = list(env.scoreboard.latencies)
    for flow in list(streams.opened):
        env.send(streams.finish(flow))
    await env.drain(limit=200000)
    worst = max(window_latencies) if window_latencies else None
    encoded = sum(1 for _, verdict in env.scoreboard.received if verdict.flags & regs.ENCODED)
    dut._log.info("beats accepted on %.4f of %d cycles (target %.2f)", rate, WINDOW, ACCEPT_TARGET)
    dut._log.info("under load: %d verdicts, worst latency %s cycles (target %d)", len(window_latencies), worst,
                  LATENCY_TARGET)
    dut._log.info("whole run: %s, %d of them ENCODED", env.latency_summary(), encoded)
    await env.check_counters(regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED])
    env.check()
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles"
    assert worst is not None and worst <= LATENCY_TARGET, f"worst verdict latency {worst} cycles"


@cocotb.test()
async def test_release_under_load(dut):
    """A release sweep with nothing to expire finishes under full load, one input cycle per open flow at most."""
    env = TjwEnv(dut, seed=74)
    await env.setup()
    streams = FlowStreams(env, lambda: bounded_request(env))
    env.send(loaded_traffic(env, streams, 12000))
    while env.accepted_beats < 2000:
        await env.wait_cycles(10)
    beats, start = env.accepted_beats, env.cycle
    await env.reg_write(regs.DICT_RELEASE, 1)
    await env.poll(regs.STATUS, regs.STATUS_RELEASE_BUSY, 0, limit=5000)
    cycles = env.cycle - start
    rate = (env.accepted_beats - beats) / cycles
    for flow in list(streams.opened):
        env.send(streams.finish(flow))
    await env.drain(limit=200000)
    assert env.model_release() == []
    await env.reg_read(regs.IRQ_STATUS)
    slow_ingress = await env.read_counter(regs.CNT_SLOW_INGRESS, check=False)
    dut._log.info("release sweep under load took %d cycles, beats accepted on %.4f of them, "
                  "SLOW_INGRESS %d", cycles, rate, slow_ingress)
    await env.check_counters()
    env.check()
    lost = cycles - (env.accepted_beats - beats)
    assert slow_ingress <= env.flows, f"SLOW_INGRESS {slow_ingress} over {env.flows} flows"
    assert lost <= slow_ingress + (1 - ACCEPT_TARGET) * cycles, f"{lost} input cycles lost during the sweep"


def one_char_request(env):
    body = b"&".join(bytes([env.rng.choice(b"abcdefghijklmnopqrstuvwxyz0123456789")])
                     for _ in range(env.rng.randint(100, 700)))
    return http.post(b"/t", body)


async def one_character_tokens(dut, configure=None):
    env = TjwEnv(dut, seed=72)
    await start_encoded(env)
    if configure:
        await configure(env)
    streams = FlowStreams(env, lambda: one_char_request(env))
    env.send(loaded_traffic(env, streams, 2 * ONE_CHAR_WINDOW))
    _, data = await measure_window(env, ONE_CHAR_WINDOW)
    rate = data / (32 * ONE_CHAR_WINDOW)
    for flow in list(streams.opened):
        env.send(streams.finish(flow))
    await env.drain(limit=400000)
    dut._log.info("one-character tokens: %.4f of line rate (target %.2f)", rate, ONE_CHAR_TARGET)
    await env.check_counters()
    env.check()
    assert rate >= ONE_CHAR_TARGET, f"{rate:.4f} of line rate on one-character tokens"


@cocotb.test()
async def test_one_character_tokens(dut):
    await one_character_tokens(dut)


def corpus(folder):
    model_dir = os.path.join(os.path.dirname(__file__), "..", "model")
    subprocess.run([sys.executable, os.path.join(model_dir, "tjw_corpus.py"), "--out", folder, "--encoded"],
                   check=True, stdout=subprocess.DEVNULL)
    from tjw_dict import read_corpus
    return read_corpus(os.path.join(folder, "train")), read_corpus(os.path.join(folder, "heldout"))


_corpora = {}


def encoded_corpus(dict_addr_width):
    """Training and held-out sets, the image built from the first and its statistics, made once per
    module run."""
    if dict_addr_width not in _corpora:
        from tjw_dict import build
        with tempfile.TemporaryDirectory() as folder:
            train, heldout = corpus(folder)
        image, stats, _ = build(train, dict_addr_width=dict_addr_width, norm_ctrl=NORM)
        _corpora[dict_addr_width] = (train, heldout, image, stats)
    return _corpora[dict_addr_width]


async def accuracy(dut, configure=None):
    """Labels of the block against the double-precision cosine classifier on the held-out set."""
    from tjw_cosine import CosineClassifier
    from tjw_dict import CLASS_NAMES

    env = TjwEnv(dut, seed=73)
    _, heldout, _, stats = encoded_corpus(env.dict_addr_width)
    cosine = CosineClassifier(stats)
    await start_encoded(env, image=1)
    if configure:
        await configure(env)
    env.scoreboard.keep_received = True
    segments = {}
    for number, (_, data) in enumerate(heldout):
        segments[number] = env.flow_segments(number % env.flows, data, close=True)
    env.send(traffic.interleave(segments, env.rng))
    await env.drain(limit=200000)
    env.check()

    by_flow = {verdict.flow: verdict.cls for _, verdict in env.scoreboard.received}
    assert len(heldout) <= env.flows and len(by_flow) == len(heldout)
    labels = [by_flow[number] for number in range(len(heldout))]
    misses = []
    for number, ((truth, data), label) in enumerate(zip(heldout, labels)):
        reference = cosine.classify(data)
        if reference != label:
            misses.append((number, truth, reference, label))
    agreement = 1 - len(misses) / len(heldout)
    encoded = sum(1 for _, verdict in env.scoreboard.received if verdict.flags & regs.ENCODED)
    dut._log.info("label agreement with the cosine classifier %.4f on %d requests (target %.2f), %d of them "
                  "ENCODED", agreement, len(heldout), ACCURACY_TARGET, encoded)
    for number, truth, reference, label in misses:
        dut._log.info("miss: request %d labelled %s, cosine %s, block %s", number, CLASS_NAMES[truth],
                      CLASS_NAMES[reference], CLASS_NAMES[label])
    assert agreement >= ACCURACY_TARGET, f"agreement {agreement:.4f}"


@cocotb.test()
async def test_accuracy(dut):
    await accuracy(dut)
