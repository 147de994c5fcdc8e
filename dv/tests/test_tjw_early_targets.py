"""The targets with every attack class's early verdict enabled, at the default and the shortest
scrub interval. They run apart from the other targets so that the test modules finish together."""

import cocotb

import tjw_regs as regs
from test_tjw_scrub import SHORT_INTERVAL, UNTIMED_COUNTERS, ScrubProbe
from test_tjw_scrub_targets import short_interval, start_scrubbed
from test_tjw_targets import (EARLY_COUNTERS, EARLY_ONE_CHAR_WINDOW, EARLY_WINDOW, check_early_load, early_all,
                              early_differences, early_load, one_character_tokens, report_early_load,
                              start_encoded)
from tjw_env import TjwEnv


@cocotb.test()
async def test_accept_rate_and_latency_early(dut):
    env = TjwEnv(dut, seed=75)
    await start_encoded(env)
    rate, ends, earlies, streams = await early_load(env, EARLY_WINDOW)
    worst_end, worst_early = report_early_load(dut, "early verdicts on", rate, EARLY_WINDOW, ends, earlies)
    early_differences(env, dut, "early verdicts on", streams)
    await env.check_counters(regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED] + EARLY_COUNTERS)
    env.check()
    check_early_load(rate, worst_end, worst_early)


@cocotb.test()
async def test_one_character_tokens_early(dut):
    await one_character_tokens(dut, early_all, EARLY_ONE_CHAR_WINDOW, "one-character tokens, early verdicts on",
                               regs.MODEL_COUNTERS + EARLY_COUNTERS)


@cocotb.test()
async def test_accept_rate_and_latency_early_short_interval(dut):
    env = TjwEnv(dut, seed=75)
    await start_scrubbed(env, SHORT_INTERVAL)
    probe = ScrubProbe(env)
    rate, ends, earlies, streams = await early_load(env, EARLY_WINDOW)
    label = f"scrub interval {SHORT_INTERVAL}, early verdicts on"
    worst_end, worst_early = report_early_load(dut, label, rate, EARLY_WINDOW, ends, earlies)
    dut._log.info("%s: %d hold cycles, %d passes", label, probe.holds, probe.passes)
    early_differences(env, dut, label, streams)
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
