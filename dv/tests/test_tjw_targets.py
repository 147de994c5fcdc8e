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
EARLY_COUNTERS = [regs.CNT_FLAG_EARLY, regs.CNT_EARLY_ENDED]

# Every target is measured with all of NORM_CTRL on, an image built under that setting and the
# corpus with its encoded variants
NORM = regs.NORM_ALL

# With early verdicts the runs are shorter: 8,000 cycles still resolve the accept rate to 80 cycles
# and 4,000 the one-character rate to 0.1%
EARLY_WINDOW = 8000
EARLY_ONE_CHAR_WINDOW = 4000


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


async def one_character_tokens(dut, configure=None, window=ONE_CHAR_WINDOW, label="one-character tokens",
                               counters=regs.MODEL_COUNTERS):
    env = TjwEnv(dut, seed=72)
    await start_encoded(env)
    if configure:
        await configure(env)
    streams = FlowStreams(env, lambda: one_char_request(env))
    env.send(loaded_traffic(env, streams, 2 * window))
    _, data = await measure_window(env, window)
    rate = data / (32 * window)
    for flow in list(streams.opened):
        env.send(streams.finish(flow))
    await env.drain(limit=400000)
    dut._log.info("%s: %.4f of line rate (target %.2f)", label, rate, ONE_CHAR_TARGET)
    await env.check_counters(counters)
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


_sets = []
_images = {}


def encoded_corpus(dict_addr_width, bigram_sections=0):
    """Training and held-out sets, the image built from the first and its statistics, made once per
    module run. A nonzero bigram_sections builds the image with bigrams in those sections at the
    builder's default minimum length."""
    if not _sets:
        with tempfile.TemporaryDirectory() as folder:
            _sets.extend(corpus(folder))
    train, heldout = _sets
    key = (dict_addr_width, bigram_sections)
    if key not in _images:
        from tjw_dict import build
        image, stats, _ = build(train, dict_addr_width=dict_addr_width, norm_ctrl=NORM,
                                bigram_sections=bigram_sections)
        _images[key] = (image, stats)
    return (train, heldout) + _images[key]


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


# Early verdicts with every attack class enabled

async def early_all(env):
    await env.reg_write(regs.EARLY_CTRL, regs.EARLY_ALL)


class RecordedStreams(FlowStreams):
    """Flow streams that keep each flow's requests in order, so that a request number gives its bytes."""

    def __init__(self, env, make_request):
        super().__init__(env, self.record)
        self.source = make_request
        self.requests = {}
        self.flow = None

    def record(self):
        data = self.source()
        self.requests.setdefault(self.flow, []).append(data)
        return data

    def segment(self, flow, size):
        self.flow = flow
        return super().segment(flow, size)


async def early_load(env, window):
    """The corpus and the multi-segment requests under the first target's load with every attack
    class enabled: the accept rate over the window, the latencies of request ends and early
    verdicts up to its end, and the streams."""
    await early_all(env)
    pool = corpus_requests(env)
    long = [data for _, data in multi_segment_requests()
            if http.token_ends_per_window(data) <= MAX_TOKEN_ENDS - 1]
    streams = RecordedStreams(env, lambda: env.rng.choice(long if env.rng.random() < 0.5 else pool))
    env.send(loaded_traffic(env, streams, window + 1000))
    accepted, _ = await measure_window(env, window)
    ends = list(env.scoreboard.end_latencies)
    earlies = list(env.scoreboard.early_latencies)

    # The long requests still open are closed rather than sent to their end, to keep the run short
    for flow in list(streams.opened):
        env.send(traffic.segment_beats(flow, b"", close=True))
    await env.drain(limit=200000)
    return accepted / window, ends, earlies, streams


def report_early_load(dut, label, rate, window, ends, earlies):
    worst_end = max(ends) if ends else None
    worst_early = max(earlies) if earlies else None
    dut._log.info("%s: beats accepted on %.4f of %d cycles (target %.2f)", label, rate, window, ACCEPT_TARGET)
    dut._log.info("%s: worst request-end latency %s cycles over %d verdicts (target %d)", label, worst_end,
                  len(ends), LATENCY_TARGET)
    dut._log.info("%s: worst early latency %s cycles over %d verdicts (target %d)", label, worst_early,
                  len(earlies), LATENCY_TARGET)
    return worst_end, worst_early


def check_early_load(rate, worst_end, worst_early):
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles"
    assert worst_end is not None and worst_end <= LATENCY_TARGET, f"worst request-end latency {worst_end} cycles"
    assert worst_early is not None and worst_early <= LATENCY_TARGET, f"worst early latency {worst_early} cycles"


def multi_segment_requests():
    """One round of the multi-segment corpus: long bodies and header blocks with the attack string
    early, late or absent, with its encoded variants."""
    from tjw_corpus import generate_multi_segment
    return [(request.label, request.data) for request in generate_multi_segment(1, encoded=True)]


def early_differences(env, dut, label, streams):
    """Log every early verdict whose class differs from the model's class of its whole request. The
    run closes the requests still open at its end, so each request is judged again on its own."""
    from tjw_dict import CLASS_NAMES
    from tjw_model import Model

    _, _, image, _ = encoded_corpus(env.dict_addr_width)
    model = Model(flow_id_width=env.flow_id_width, dict_addr_width=env.dict_addr_width)
    model.load_image(0, image)
    model.reg_write(regs.DICT_COMMIT, 0)
    model.reg_write(regs.NORM_CTRL, NORM)
    early = [verdict for _, verdict in env.scoreboard.received if verdict.flags & regs.EARLY]
    differ = []
    for verdict in early:
        data = streams.requests[verdict.flow][verdict.request]
        whole = model.beat(0, data, True, True, open=True, close=True)[0]
        if whole.cls != verdict.cls:
            differ.append((verdict, whole))
    dut._log.info("%s: %d early verdicts, %d of them differ from the whole request's class", label, len(early),
                  len(differ))
    for verdict, whole in differ:
        dut._log.info("early class differs: flow %#x request %d early %s after %d tokens, whole request %s after %d",
                      verdict.flow, verdict.request, CLASS_NAMES[verdict.cls], verdict.tokens, CLASS_NAMES[whole.cls],
                      whole.tokens)
