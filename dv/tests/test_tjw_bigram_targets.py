"""The targets under an image with bigrams in every section."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from test_tjw_scrub import SHORT_INTERVAL, UNTIMED_COUNTERS, ScrubProbe, preload, set_scrub
from test_tjw_scrub_targets import DEFAULT_INTERVAL
from test_tjw_targets import (ACCEPT_TARGET, ACCURACY_TARGET, EARLY_WINDOW, LATENCY_TARGET, NORM, ONE_CHAR_TARGET,
                              ONE_CHAR_WINDOW, WINDOW, FlowStreams, corpus_requests, encoded_corpus, loaded_traffic,
                              measure_window, one_char_request)
from tjw_dict_ram import DictRam
from tjw_env import TjwEnv

# Every section pairs, at the builder's default minimum length of 2
BIGRAM_SECTIONS = 0x1F

# The scrubber at its shortest interval runs over the early targets' window to keep the module short
SHORT_WINDOW = EARLY_WINDOW

STRESS_WINDOW = EARLY_WINDOW

# The input queue is topped up during the window rather than filled ahead, so that little is left
# to drain after it at rates near one half
FEED_LOW = 256
FEED_BEATS = 128
STRESS_BODY = 1460
LETTERS = b"abcdefghijklmnopqrstuvwxyz"

LOGGED_COUNTERS = [("BIGRAMS", regs.CNT_BIGRAMS), ("TOKENS", regs.CNT_TOKENS),
                 ("SLOW_TOKENIZER", regs.CNT_SLOW_TOKENIZER), ("SLOW_LANES", regs.CNT_SLOW_LANES),
                 ("SLOW_INGRESS", regs.CNT_SLOW_INGRESS)]


async def start_preloaded(env, interval, image=0):
    """The bigram image's words through the back door, its codebook and option word through
    s_axi_dict, then committed."""
    _, _, data, _ = encoded_corpus(env.dict_addr_width, BIGRAM_SECTIONS)
    await env.start()
    await set_scrub(env, True, interval)
    await preload(env, DictRam(env.dut, env.model), image, data)
    base = regs.image_base(image) + regs.OPTION_OFFSET
    await env.dict_write(base, data[regs.OPTION_OFFSET:regs.BIGRAM_IMAGE_BYTES])
    await env.commit(image)
    await env.reg_write(regs.NORM_CTRL, NORM)


def counters_at(interval):
    return regs.MODEL_COUNTERS if interval == DEFAULT_INTERVAL else UNTIMED_COUNTERS


async def log_counters(env, label):
    values = []
    for name, index in LOGGED_COUNTERS:
        values.append(f"{name} {await env.read_counter(index, check=False)}")
    env.dut._log.info("%s: %s", label, ", ".join(values))


class LoadedRun:
    """The first target's load from make_request over a window: the share of cycles with a beat
    accepted, the share of line rate, the latencies of the verdicts that left inside the window and
    the scrubber's hold cycles and places visited. Every request is then sent to its end and drained."""

    def __init__(self, env, make_request, window):
        self.env = env
        self.make_request = make_request
        self.window = window

    async def feed(self, streams):
        while not self.done:
            if self.env.source.count() < FEED_LOW:
                self.env.send(loaded_traffic(self.env, streams, FEED_BEATS))
            await self.env.wait_cycles(8)

    async def run(self):
        env = self.env
        probe = ScrubProbe(env)
        streams = FlowStreams(env, self.make_request)
        self.done = False
        feeder = cocotb.start_soon(self.feed(streams))
        holds, places = probe.holds, len(probe.places)
        accepted, data = await measure_window(env, self.window)
        self.done = True
        await feeder
        self.holds, self.places = probe.holds - holds, len(probe.places) - places
        self.rate = accepted / self.window
        self.line_rate = data / (32 * self.window)
        self.latencies = list(env.scoreboard.latencies)
        for flow in list(streams.opened):
            env.send(streams.finish(flow))
        await env.drain(limit=400000)
        return self


async def accept_rate_and_latency(dut, interval, window):
    env = TjwEnv(dut, seed=71)
    await start_preloaded(env, interval)
    pool = corpus_requests(env)
    run = await LoadedRun(env, lambda: env.rng.choice(pool), window).run()
    rate, latencies = run.rate, run.latencies
    worst = max(latencies) if latencies else None
    label = f"bigrams, scrub interval {interval}"
    dut._log.info("%s: beats accepted on %.4f of %d cycles (target %.2f)", label, rate, window, ACCEPT_TARGET)
    dut._log.info("%s: worst verdict latency %s cycles over %d verdicts (target %d)", label, worst, len(latencies),
                  LATENCY_TARGET)
    dut._log.info("%s: %d hold cycles and %d scrub places visited in the window, whole run %s", label,
                  run.holds, run.places, env.latency_summary())
    await log_counters(env, label)
    await env.check_counters(counters_at(interval) + [regs.CNT_FLAG_ENCODED])
    env.check()
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles"
    assert worst is not None and worst <= LATENCY_TARGET, f"worst verdict latency {worst} cycles"


@cocotb.test()
async def test_accept_rate_and_latency(dut):
    await accept_rate_and_latency(dut, DEFAULT_INTERVAL, WINDOW)


@cocotb.test()
async def test_accept_rate_and_latency_short_interval(dut):
    await accept_rate_and_latency(dut, SHORT_INTERVAL, SHORT_WINDOW)


async def one_character_tokens(dut, interval):
    env = TjwEnv(dut, seed=72)
    await start_preloaded(env, interval)
    run = await LoadedRun(env, lambda: one_char_request(env), ONE_CHAR_WINDOW).run()
    label = f"bigrams, scrub interval {interval}"
    dut._log.info("%s: one-character tokens at %.4f of line rate over %d cycles (target %.2f)", label,
                  run.line_rate, ONE_CHAR_WINDOW, ONE_CHAR_TARGET)
    await log_counters(env, label)
    await env.check_counters(counters_at(interval))
    env.check()
    assert run.line_rate >= ONE_CHAR_TARGET, f"{run.line_rate:.4f} of line rate on one-character tokens"


@cocotb.test()
async def test_one_character_tokens(dut):
    await one_character_tokens(dut, DEFAULT_INTERVAL)


@cocotb.test()
async def test_one_character_tokens_short_interval(dut):
    await one_character_tokens(dut, SHORT_INTERVAL)


@cocotb.test()
async def test_accuracy(dut):
    """Labels of the block against the cosine classifier with the same bigram features, on the
    held-out set."""
    from tjw_cosine import CosineClassifier, reference_statistics
    from tjw_dict import CLASS_NAMES, image_option_word

    env = TjwEnv(dut, seed=73)
    train, heldout, image, stats = encoded_corpus(env.dict_addr_width, BIGRAM_SECTIONS)
    cosine = CosineClassifier(stats)
    plain = CosineClassifier(reference_statistics(train, NORM, image_option_word(image), bigrams=False))
    await start_preloaded(env, DEFAULT_INTERVAL, image=1)
    env.scoreboard.keep_received = True
    segments = {}
    for number, (_, data) in enumerate(heldout):
        segments[number] = env.flow_segments(number % env.flows, data, close=True)
    env.send(traffic.interleave(segments, env.rng))
    await env.drain(limit=200000)
    await env.check_counters(regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED])
    env.check()

    by_flow = {verdict.flow: verdict.cls for _, verdict in env.scoreboard.received}
    assert len(heldout) <= env.flows and len(by_flow) == len(heldout)
    misses = []
    right = right_plain = 0
    for number, (truth, data) in enumerate(heldout):
        reference = cosine.classify(data)
        right += reference == truth
        right_plain += plain.classify(data) == truth
        if reference != by_flow[number]:
            misses.append((number, truth, reference, by_flow[number]))
    agreement = 1 - len(misses) / len(heldout)
    bigrams = await env.read_counter(regs.CNT_BIGRAMS, check=False)
    dut._log.info("bigrams: label agreement with the cosine classifier %.4f on %d requests (target %.2f), "
                  "%d misses, BIGRAMS %d", agreement, len(heldout), ACCURACY_TARGET, len(misses), bigrams)
    dut._log.info("bigrams: cosine classifier against the corpus labels %.4f with bigram features, %.4f without",
                  right / len(heldout), right_plain / len(heldout))
    for number, truth, reference, label in misses:
        dut._log.info("miss: request %d labelled %s, cosine %s, block %s", number, CLASS_NAMES[truth],
                      CLASS_NAMES[reference], CLASS_NAMES[label])
    assert agreement >= ACCURACY_TARGET, f"agreement {agreement:.4f}"


def paired_request(rng):
    """A form body of three-letter names and values, 8 paired token ends in every 32 bytes."""
    word = lambda: bytes(rng.choice(LETTERS) for _ in range(3))
    pairs = b"&".join(word() + b"=" + word() for _ in range(STRESS_BODY // 8 + 1))
    return http.post(b"/t", pairs[:STRESS_BODY])


@cocotb.test()
async def test_paired_token_stress(dut):
    """Every beat at the first target's bound of token ends, all paired. The specification expects
    about half the line rate, so the rate and latency are logged, not asserted."""
    env = TjwEnv(dut, seed=76)
    await start_preloaded(env, DEFAULT_INTERVAL)
    run = await LoadedRun(env, lambda: paired_request(env.rng), STRESS_WINDOW).run()
    latencies = run.latencies
    label = "bigrams, 8 paired token ends per beat"
    dut._log.info("%s: beats accepted on %.4f of %d cycles (no target)", label, run.rate, STRESS_WINDOW)

    # Few requests end inside the window, so the latency is taken over the whole run, which keeps
    # every beat paired until the last flows drain
    whole = env.scoreboard.latencies
    dut._log.info("%s: worst verdict latency %s cycles over %d verdicts of the whole run (no target)", label,
                  max(whole) if whole else None, len(whole))
    dut._log.info("%s: %d of those verdicts left inside the window, worst %s cycles", label, len(latencies),
                  max(latencies) if latencies else None)
    await log_counters(env, label)
    await env.check_counters(regs.MODEL_COUNTERS)
    env.check()
