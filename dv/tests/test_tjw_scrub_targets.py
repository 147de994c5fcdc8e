"""The four targets measured again with the scrubber running."""

import cocotb

import tjw_regs as regs
from test_tjw_scrub import SHORT_INTERVAL, UNTIMED_COUNTERS, ScrubProbe, preload, set_scrub
from test_tjw_targets import (ACCEPT_TARGET, LATENCY_TARGET, NORM, WINDOW, FlowStreams, accuracy, corpus_requests,
                              encoded_corpus, loaded_traffic, measure_window, one_character_tokens)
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
