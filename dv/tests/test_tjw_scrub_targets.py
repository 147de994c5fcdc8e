"""The four targets measured again with the scrubber running."""

import cocotb

import tjw_regs as regs
from test_tjw_scrub import SHORT_INTERVAL, UNTIMED_COUNTERS, ScrubProbe, preload, set_scrub
from test_tjw_targets import (ACCEPT_TARGET, EARLY_COUNTERS, EARLY_ONE_CHAR_WINDOW, EARLY_WINDOW, LATENCY_TARGET, NORM,
                              WINDOW, FlowStreams, accuracy, check_early_load, corpus_requests, early_all,
                              early_differences, early_load, encoded_corpus, loaded_traffic, measure_window,
                              one_character_tokens, report_early_load)
from tjw_dict_ram import DictRam
from tjw_env import TjwEnv

DEFAULT_INTERVAL = 4096


async def start_scrubbed(env, interval):
    _, _, image, _ = encoded_corpus(env.dict_addr_width)
    await env.start()
    await set_scrub(env, True, interval)
    await preload(env, DictRam(env.dut, env.model), 0, image)
    await env.commit(0)
    await env.reg_write(regs.NORM_CTRL, NORM)


async def accept_rate_and_latency(dut, interval, seed):
    env = TjwEnv(dut, seed=seed)
    await start_scrubbed(env, interval)
    probe = ScrubProbe(env)
    pool = corpus_requests(env)
    streams = FlowStreams(env, lambda: env.rng.choice(pool))
    env.send(loaded_traffic(env, streams, WINDOW + 1000))
    holds = probe.holds
    accepted, _ = await measure_window(env, WINDOW)
    holds = probe.holds - holds
    rate = accepted / WINDOW
    window_latencies = list(env.scoreboard.latencies)
    for flow in list(streams.opened):
        env.send(streams.finish(flow))
    await env.drain(limit=200000)
    worst = max(window_latencies) if window_latencies else None
    dut._log.info("scrub interval %d: beats accepted on %.4f of %d cycles (target %.2f), worst latency %s "
                  "cycles (target %d) over %d verdicts, %d hold cycles, %d passes", interval, rate, WINDOW,
                  ACCEPT_TARGET, worst, LATENCY_TARGET, len(window_latencies), holds, probe.passes)
    await env.check_counters(UNTIMED_COUNTERS + [regs.CNT_FLAG_ENCODED])
    env.check()
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles"
    assert worst is not None and worst <= LATENCY_TARGET, f"worst verdict latency {worst} cycles"


@cocotb.test()
async def test_accept_rate_and_latency_default_interval(dut):
    await accept_rate_and_latency(dut, DEFAULT_INTERVAL, 71)


@cocotb.test()
async def test_accept_rate_and_latency_short_interval(dut):
    await accept_rate_and_latency(dut, SHORT_INTERVAL, 71)


async def short_interval(env):
    await set_scrub(env, True, SHORT_INTERVAL)


# At the reset value of INTERVAL these two are test_tjw_targets' own runs, which leave the scrubber enabled
@cocotb.test()
async def test_one_character_tokens_short_interval(dut):
    await one_character_tokens(dut, short_interval)


@cocotb.test()
async def test_accuracy_short_interval(dut):
    await accuracy(dut, short_interval)


# Early verdicts with every attack class enabled, at the shortest interval; test_tjw_targets runs them
# at the default one
@cocotb.test()
async def test_accept_rate_and_latency_early_short_interval(dut):
    env = TjwEnv(dut, seed=75)
    await start_scrubbed(env, SHORT_INTERVAL)
    probe = ScrubProbe(env)
    rate, ends, earlies = await early_load(env, EARLY_WINDOW)
    label = f"scrub interval {SHORT_INTERVAL}, early verdicts on"
    worst_end, worst_early = report_early_load(dut, label, rate, EARLY_WINDOW, ends, earlies)
    dut._log.info("%s: %d hold cycles, %d passes", label, probe.holds, probe.passes)
    early_differences(env, dut, label)
    await env.check_counters(UNTIMED_COUNTERS + [regs.CNT_FLAG_ENCODED] + EARLY_COUNTERS)
    env.check()
    check_early_load(rate, worst_end, worst_early)


async def short_interval_early(env):
    await short_interval(env)
    await early_all(env)


@cocotb.test()
async def test_one_character_tokens_early_short_interval(dut):
    await one_character_tokens(dut, short_interval_early, EARLY_ONE_CHAR_WINDOW,
                               f"one-character tokens, scrub interval {SHORT_INTERVAL}, early verdicts on",
                               regs.MODEL_COUNTERS + EARLY_COUNTERS)
