"""Corner cases of commits, request numbering, close with abort and cut escapes."""

import copy

import cocotb

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv


@cocotb.test()
async def test_commit_while_pending(dut):
    """A second DICT_COMMIT while the first waits for the loader is ignored."""
    env = TjwEnv(dut, seed=71)
    await env.start()
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_COMMIT_DONE)
    await env.load_image(0, traffic.random_image(12, env.dict_addr_width))
    later = traffic.random_image(13, env.dict_addr_width)

    # Image 1 stays invalid and inactive throughout, so its load is never refused
    load = cocotb.start_soon(env.load_image(1, later))
    await env.wait_cycles(200)

    # Both writes go out back to back while the loader is busy. The model never sees the second
    # one, so DICT_ACTIVE and DICT_VALID read back against it show that it was ignored.
    first = cocotb.start_soon(env.reg_write(regs.DICT_COMMIT, 0))
    second_resp = copy.deepcopy(env.model).reg_write(regs.DICT_COMMIT, 1)
    second = cocotb.start_soon(env.reg_write(regs.DICT_COMMIT, 1, expect_resp=second_resp, model=False))
    await first
    await second
    await env.poll(regs.STATUS, regs.STATUS_COMMIT_PENDING, 0)
    await env.reg_read(regs.DICT_ACTIVE)
    await env.reg_read(regs.DICT_VALID)
    await env.reg_read(regs.IRQ_STATUS)
    env.send(env.flow_beats(0x0C1, http.get(b"/after?first=commit")))
    await env.drain()

    # The ignored image still commits normally once its load is done
    await load
    await env.reg_write(regs.IRQ_STATUS, 0xFF)
    await env.commit(1)
    await env.reg_read(regs.DICT_VALID)
    await env.reg_read(regs.IRQ_STATUS)
    env.send(env.flow_beats(0x0C2, http.get(b"/after?second=commit")))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_commit_active_image(dut):
    """Committing the active image changes nothing but raises IRQ_COMMIT_DONE."""
    env = TjwEnv(dut, seed=72)
    await env.setup(image_seed=14, image=1)
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_COMMIT_DONE)
    request = http.get(b"/same/image?q=select+from")
    env.send(env.flow_beats(0x0D1, request))
    await env.drain()
    await env.reg_write(regs.IRQ_STATUS, 0xFF)
    await env.reg_read(regs.IRQ_STATUS)

    await env.commit(1)
    await env.reg_read(regs.DICT_ACTIVE)
    await env.reg_read(regs.DICT_VALID)
    await env.reg_read(regs.DICT_REFCOUNT1)
    await env.reg_read(regs.IRQ_STATUS)
    assert int(dut.irq.value) == 1, "irq low after a commit of the active image"
    env.send(env.flow_beats(0x0D2, request))
    await env.drain()
    env.check()
    before, after = env.verdicts(0x0D1)[0], env.verdicts(0x0D2)[0]
    assert (before.image, before.scores, before.cls) == (after.image, after.scores, after.cls), \
        f"verdict changed by the commit: {before} then {after}"


@cocotb.test()
async def test_request_number_wrap(dut):
    """65,537 three-byte requests on one flow: the request number wraps from 65,535 to 0."""
    env = TjwEnv(dut, seed=73)
    await env.start()
    flow = 0x0E1
    count = (1 << 16) + 1
    env.send(traffic.segment_beats(flow, b"G\n\n" * count, open=True))
    await env.drain(limit=400000)
    await env.check_counters()
    env.check()
    verdicts = env.verdicts(flow)
    assert len(verdicts) == count, f"{len(verdicts)} verdicts for {count} requests"
    around = [verdict.request for verdict in verdicts[65533:]]
    assert around == [65533, 65534, 65535, 0], f"request numbers around the wrap {around}"
    assert all(verdict.flags == regs.NO_DICT for verdict in verdicts[65533:])


@cocotb.test()
async def test_close_and_abort(dut):
    """Close and abort on one last beat in mid-request abort the flow."""
    env = TjwEnv(dut, seed=74)
    await env.setup(image_seed=15)
    await env.reg_write(regs.IRQ_ENABLE, 0xFF)
    request = http.post(b"/upload?name=x", b"field=" + b"v" * 80)
    flows = (0x0F1, 0x0F2, 0x0F3)
    # Inside the body over several beats, on the request line in one beat, and after a whole request
    beats = traffic.segment_beats(flows[0], request[:-20], open=True, close=True, abort=True)
    beats += traffic.segment_beats(flows[1], b"GET /cut?q=", open=True, close=True, abort=True)
    beats += traffic.segment_beats(flows[2], http.get(b"/whole") + b"GET /next", open=True, close=True,
                                   abort=True)
    env.send(beats)
    await env.drain()

    # The flows are closed, so new segments open them implicitly and number from 0
    for flow in flows:
        env.send(traffic.segment_beats(flow, http.get(b"/again")))
    await env.drain()
    await env.check_counters()
    await env.reg_read(regs.IRQ_STATUS)
    env.check()
    for flow in flows:
        cut = env.verdicts(flow)[-2]
        assert cut.flags & (regs.TRUNCATED | regs.ABORTED) == regs.TRUNCATED | regs.ABORTED, f"{cut}"
        assert env.verdicts(flow)[-1].request == 0, f"{env.verdicts(flow)[-1]}"


@cocotb.test()
async def test_escape_cut_by_request_end(dut):
    """Requests that end after % and after %4 keep the cut escape as literal bytes."""
    env = TjwEnv(dut, seed=75)
    await env.setup(image_seed=16)
    head = b"POST /e HTTP/1.1\r\nHost: example.com\r\nContent-Type: text/plain\r\n"
    cases = {
        0x101: head + b"Content-Length: 7\r\n\r\nwhere%4",
        0x102: head + b"Content-Length: 7\r\n\r\nwhere%4" + http.get(b"/next"),
        0x103: head + b"Content-Length: 7\r\n\r\nselect%",
        0x104: head + b"Content-Length: 9\r\n\r\nunion%41%",
    }
    # Last byte at the end of a beat, and in the middle of one
    for flow, data in cases.items():
        env.send(traffic.segment_beats(flow, data, open=True))
        env.send(traffic.segment_beats(flow, data, beat_sizes=[len(data) % 32 + 5]))
    await env.drain()

    # Close right after the % and after the first digit
    env.send(traffic.segment_beats(0x105, b"GET /a?b=c%", open=True, close=True))
    env.send(traffic.segment_beats(0x106, b"GET /a?b=c%4", open=True, close=True))
    await env.drain()
    await env.check_counters()
    env.check()
    assert all(env.verdicts(flow) for flow in list(cases) + [0x105, 0x106])


@cocotb.test()
async def test_release_during_sweep(dut):
    """A DICT_RELEASE write while a sweep runs is ignored."""
    env = TjwEnv(dut, seed=76)
    await env.setup(image_seed=16)
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_RELEASE_DONE)
    flows = (0x111, 0x112, 0x113)
    for flow in flows:
        env.send(traffic.segment_beats(flow, b"GET /open?q=held", open=True))
    await env.drain()

    # The model hears of the first write only, so STATUS read back against it shows that the
    # second write started no sweep of its own
    await env.reg_write(regs.DICT_RELEASE, 1)
    status, _ = await env.reg_read(regs.STATUS, check=False)
    assert status & regs.STATUS_RELEASE_BUSY, f"STATUS {status:#x}: no sweep running"
    await env.reg_write(regs.DICT_RELEASE, 1, expect_resp=0, model=False)
    await env.poll(regs.STATUS, regs.STATUS_RELEASE_BUSY, 0, limit=20000)
    assert env.model_release() == []
    await env.wait_cycles(50)
    await env.reg_read(regs.STATUS)
    await env.reg_read(regs.IRQ_STATUS)

    # The requests hold the active image, so the sweep leaves them to finish normally
    for flow in flows:
        env.send(traffic.segment_beats(flow, b" HTTP/1.1\r\nHost: a\r\n\r\n"))
    await env.drain()
    await env.check_counters()
    env.check()
