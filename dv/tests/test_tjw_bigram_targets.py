"""The targets under an image with bigrams in every section."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from test_tjw_scrub import SHORT_INTERVAL, UNTIMED_COUNTERS, ScrubProbe, preload, set_scrub
from test_tjw_scrub_targets import DEFAULT_INTERVAL, short_interval
from test_tjw_targets import (ACCEPT_TARGET, ACCURACY_TARGET, EARLY_WINDOW, LATENCY_TARGET, NORM, ONE_CHAR_WINDOW,
                              WINDOW, FlowStreams, corpus_requests, encoded_corpus, loaded_traffic, measure_window,
                              one_character_tokens, start_encoded)
from tjw_dict_ram import DictRam
from tjw_env import TjwEnv

# Every section pairs, at the builder's default minimum length of 2
BIGRAM_SECTIONS = 0x1F

# The scrubber at its shortest interval runs over the early targets' window to keep the module short
SHORT_WINDOW = EARLY_WINDOW

STRESS_WINDOW = EARLY_WINDOW
STRESS_BODY = 1460
LETTERS = b"abcdefghijklmnopqrstuvwxyz"

SLOW_COUNTERS = [("BIGRAMS", regs.CNT_BIGRAMS), ("TOKENS", regs.CNT_TOKENS),
                 ("SLOW_TOKENIZER", regs.CNT_SLOW_TOKENIZER), ("SLOW_LANES", regs.CNT_SLOW_LANES),
                 ("SLOW_INGRESS", regs.CNT_SLOW_INGRESS)]


async def start_preloaded(env, interval):
    """The bigram image in image 0 through the back door, its codebook and option word through
    s_axi_dict, then committed."""
    _, _, data, _ = encoded_corpus(env.dict_addr_width, BIGRAM_SECTIONS)
    await env.start()
    await set_scrub(env, True, interval)
    await preload(env, DictRam(env.dut, env.model), 0, data)
    await env.dict_write(regs.image_base(0) + regs.OPTION_OFFSET, data[regs.OPTION_OFFSET:regs.BIGRAM_IMAGE_BYTES])
    await env.commit(0)
    await env.reg_write(regs.NORM_CTRL, NORM)


async def log_counters(env, label):
    values = []
    for name, index in SLOW_COUNTERS:
        values.append(f"{name} {await env.read_counter(index, check=False)}")
    env.dut._log.info("%s: %s", label, ", ".join(values))


async def loaded_run(env, make_request, window):
    """The first target's load from make_request over a window: the accept rate, the latencies of
    the verdicts that left inside it and the scrubber's hold cycles."""
    probe = ScrubProbe(env)
    streams = FlowStreams(env, make_request)
    env.send(loaded_traffic(env, streams, window + 1000))
    holds = probe.holds
    accepted, _ = await measure_window(env, window)
    holds = probe.holds - holds
    latencies = list(env.scoreboard.latencies)
    for flow in list(streams.opened):
        env.send(streams.finish(flow))
    await env.drain(limit=400000)
    return accepted / window, latencies, holds


async def accept_rate_and_latency(dut, interval, window):
    env = TjwEnv(dut, seed=71)
    await start_preloaded(env, interval)
    pool = corpus_requests(env)
    rate, latencies, holds = await loaded_run(env, lambda: env.rng.choice(pool), window)
    worst = max(latencies) if latencies else None
    label = f"bigrams, scrub interval {interval}"
    dut._log.info("%s: beats accepted on %.4f of %d cycles (target %.2f)", label, rate, window, ACCEPT_TARGET)
    dut._log.info("%s: worst verdict latency %s cycles over %d verdicts (target %d)", label, worst, len(latencies),
                  LATENCY_TARGET)
    dut._log.info("%s: %d hold cycles in the window, whole run %s", label, holds, env.latency_summary())
    await log_counters(env, label)
    counters = regs.MODEL_COUNTERS if interval == DEFAULT_INTERVAL else UNTIMED_COUNTERS
    await env.check_counters(counters + [regs.CNT_FLAG_ENCODED])
    env.check()
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles"
    assert worst is not None and worst <= LATENCY_TARGET, f"worst verdict latency {worst} cycles"


@cocotb.test()
async def test_accept_rate_and_latency(dut):
    await accept_rate_and_latency(dut, DEFAULT_INTERVAL, WINDOW)


@cocotb.test()
async def test_accept_rate_and_latency_short_interval(dut):
    await accept_rate_and_latency(dut, SHORT_INTERVAL, SHORT_WINDOW)


@cocotb.test()
async def test_one_character_tokens(dut):
    await one_character_tokens(dut, window=ONE_CHAR_WINDOW, label="bigrams, one-character tokens",
                               bigram_sections=BIGRAM_SECTIONS)


@cocotb.test()
async def test_one_character_tokens_short_interval(dut):
    await one_character_tokens(dut, short_interval, ONE_CHAR_WINDOW,
                               f"bigrams, one-character tokens, scrub interval {SHORT_INTERVAL}",
                               bigram_sections=BIGRAM_SECTIONS)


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
    await start_encoded(env, 1, BIGRAM_SECTIONS)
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
    rate, latencies, _ = await loaded_run(env, lambda: paired_request(env.rng), STRESS_WINDOW)
    label = "bigrams, 8 paired token ends per beat"
    dut._log.info("%s: beats accepted on %.4f of %d cycles (no target)", label, rate, STRESS_WINDOW)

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
