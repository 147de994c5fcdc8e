"""Directed bigram cases for chains across checks, lane groups and option word reloads."""

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from test_tjw_bigram import (bigram_count, finish, form_head, quiet, segment, term_counts, uniform,
                             wrong_scores)
from tjw_env import TjwEnv
from tjw_model import request_terms

QUERY_BODY = regs.SECTION_QUERY | regs.SECTION_BODY
FORM = b"user=admin&pwd=secret&role=root&mode=full"
WORDS = [b"union", b"select", b"from", b"where", b"etc", b"passwd", b"root", b"admin", b"table",
         b"drop", b"or", b"and", b"sleep", b"order", b"by", b"having"]


def pair_count(data, option):
    return len([term for term in request_terms(data, option_word=option) if isinstance(term, tuple)])


# Chains across checks

@cocotb.test()
async def test_pair_across_check(dut):
    """A form body cut into two segments of one flow with checks on: the cut leaves the chain open
    after a complete token, inside a token, or right before a token's delimiter, so the pair that
    joins the segments forms in the first run, at position 0, or continuing the carried token.
    Class 3 never wins on the uniform image, so its checks send nothing and the end counts every
    pair. With class 2 the first check fires and the end sends nothing."""
    env = TjwEnv(dut, seed=601)
    option = traffic.option_word(regs.SECTION_BODY, 2)
    await env.setup(data=uniform(env, option))
    request = form_head(len(FORM)) + FORM
    body = len(request) - len(FORM)
    cuts = [body + FORM.index(mark) for mark in (b"pwd", b"&pwd", b"min&", b"ecret", b"&role", b"le=")]
    tokens, pairs = term_counts(request, option)
    assert len(pairs) == 7, pairs
    wrong = []
    flow = 0x300
    for early in (regs.early_class(3), regs.early_class(2)):
        await env.reg_write(regs.EARLY_CTRL, early)
        for cut in cuts:
            before = await bigram_count(env)
            env.send(segment(flow, request[:cut], open=True))
            env.send(segment(flow, request[cut:], close=True))
            await quiet(env)
            assert await bigram_count(env) - before == len(pairs), f"cut at {cut}"
            if early == regs.early_class(3):
                wrong += wrong_scores(env, flow, [(tokens, tokens + len(pairs), 0)])
            elif [verdict.flags for verdict in env.verdicts(flow)] != [regs.EARLY]:
                wrong.append(f"flow {flow:#x}: {env.verdicts(flow)}, one early verdict expected")
            flow += 1
    await env.reg_write(regs.EARLY_CTRL, 0)
    await finish(env)
    assert not wrong, "\n".join(wrong)


# Lane groups across segment switches

def paired_run(rng, count):
    """Words of two to six letters joined by form delimiters, so every token after the first pairs."""
    return b"".join(rng.choice(WORDS) + rng.choice((b"&", b"=")) for _ in range(count))


@cocotb.test()
async def test_bigrams_on_both_sides_of_a_switch(dut):
    """Sixteen flows keep a form body open while segments of six to eleven paired tokens go round
    between them, back to back and with no check. A segment fills two or three lane groups, so the
    next one may start inside its last group, and that group holds bigram lanes on both sides of
    the switch. Each segment ends on a delimiter, so its first token pairs with the last one of the
    flow's segment before."""
    env = TjwEnv(dut, seed=602)
    option = traffic.option_word(QUERY_BODY, 2)
    await env.setup(data=uniform(env, option))
    rng = env.rng
    flows = rng.sample(range(env.flows), 16)
    rounds = 12
    pieces = {flow: [paired_run(rng, rng.randint(6, 11)) for _ in range(rounds)] for flow in flows}
    bodies = {flow: b"".join(pieces[flow]) + b"end" for flow in flows}
    for flow in flows:
        env.send(segment(flow, form_head(len(bodies[flow])), open=True))
    await quiet(env)

    before = await bigram_count(env)
    for number in range(rounds):
        for flow in flows:
            env.send(segment(flow, pieces[flow][number]))
    for flow in flows:
        env.send(segment(flow, b"end", close=True))
    await quiet(env)

    expected = sum(pair_count(form_head(len(bodies[flow])) + bodies[flow], option) for flow in flows)
    assert await bigram_count(env) - before == expected
    wrong = []
    for flow in flows:
        tokens, pairs = term_counts(form_head(len(bodies[flow])) + bodies[flow], option)
        wrong += wrong_scores(env, flow, [(tokens, tokens + len(pairs), 0)])
    await finish(env)
    assert not wrong, "\n".join(wrong)


# Option word reloads

@cocotb.test()
async def test_legacy_reload_after_bigram_commit(dut):
    """Image 0 is committed with bigrams on, the active image moves to image 1, and image 0 is
    reloaded from a release 1.3 file and committed again. The reload's first burst cleared the
    option word and no option beat followed, so image 0 now forms no bigram."""
    env = TjwEnv(dut, seed=603)
    await env.start()
    option = traffic.option_word(regs.SECTION_ALL, 2)
    request = http.get(b"/q?id=7+union+select+passwd+from+users")
    assert pair_count(request, option) > 0

    await env.load_image(1, traffic.random_image(65, env.dict_addr_width))
    await env.load_and_commit(0, traffic.random_image(64, env.dict_addr_width, option_word=option))
    before = await bigram_count(env)
    env.send(segment(0x400, request, open=True, close=True))
    await quiet(env)
    assert await bigram_count(env) - before == pair_count(request, option)

    await env.commit(1)
    await env.load_and_commit(0, traffic.random_image(66, env.dict_addr_width))
    before = await bigram_count(env)
    env.send(segment(0x401, request, open=True, close=True))
    await quiet(env)
    assert await bigram_count(env) == before, "bigrams after a release 1.3 reload of a bigram image"
    assert [verdict.image for verdict in env.verdicts(0x400) + env.verdicts(0x401)] == [0, 0]
    await finish(env)


# Slots at a piece cut and at position 0

@cocotb.test()
async def test_slot_spill_and_unpaired_reserve(dut):
    """Form bodies repeat a 32-byte unit of ten two-character tokens and one one-character token,
    which sits at a different place in each flow. Every beat then holds 21 slots, and the single
    one-slot end shifts the paired tokens by one, so in most beats a token lands in slot 15 and its
    bigram opens the second piece. In another flow a long token crosses a beat after a
    one-character token, so it ends at position 0 of the next beat with its bigram slot reserved
    and no pair."""
    env = TjwEnv(dut, seed=604)
    option = traffic.option_word(regs.SECTION_BODY, 2)
    await env.setup(data=uniform(env, option))
    bodies = {0x500 + place: (b"ab&" * place + b"x&" + b"ab&" * (10 - place)) * 4 + b"end" for place in range(7)}
    bodies[0x510] = b"x&" + b"q" * 30 + b"&ab+cd"
    assert all(len(body) > traffic.BEAT_BYTES for body in bodies.values())
    wrong = []
    for flow, body in bodies.items():
        request = form_head(len(body)) + body
        tokens, pairs = term_counts(request, option)
        before = await bigram_count(env)
        env.send(segment(flow, form_head(len(body)), open=True))
        env.send(segment(flow, body, close=True))
        await quiet(env)
        assert await bigram_count(env) - before == len(pairs), f"flow {flow:#x}"
        wrong += wrong_scores(env, flow, [(tokens, tokens + len(pairs), 0)])
    await finish(env)
    assert not wrong, "\n".join(wrong)
