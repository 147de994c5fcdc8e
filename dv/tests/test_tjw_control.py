"""Resets, registers, counters, interrupts and dictionary loads."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiBurstType

import tjw_http as http
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv
from tjw_model import Verdict


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """A transfer on every port in the first cycle after reset, and a NO_DICT verdict."""
    env = TjwEnv(dut, seed=51)
    dut.clk.value = 0
    dut.rst_n.value = 0
    env.idle_inputs()
    await Timer(1, unit="ns")
    env.start_clock()
    await ClockCycles(dut.clk, 10)

    request = b"GET /first?q=1 HTTP/1.1\r\n\r\n"
    beat = traffic.Beat(0x7, request, first=True, last=True, open=True)
    tdata, tkeep = beat.lanes()
    dut.rst_n.value = 1
    dut.s_axis_seg_tvalid.value = 1
    dut.s_axis_seg_tdata.value = int.from_bytes(tdata, "little")
    dut.s_axis_seg_tkeep.value = sum(bit << lane for lane, bit in enumerate(tkeep))
    dut.s_axis_seg_tuser.value = beat.tuser(env.flow_id_width)
    dut.s_axil_awvalid.value = 1
    dut.s_axil_awaddr.value = regs.thresh(3)
    dut.s_axil_awprot.value = 0
    dut.s_axil_wvalid.value = 1
    dut.s_axil_wdata.value = 5
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = regs.ID
    dut.s_axil_arprot.value = 0
    dut.s_axi_dict_awvalid.value = 1
    dut.s_axi_dict_awid.value = 3
    dut.s_axi_dict_awaddr.value = regs.CODEBOOK_OFFSET
    dut.s_axi_dict_awlen.value = 0
    dut.s_axi_dict_awsize.value = 3
    dut.s_axi_dict_awburst.value = 1
    dut.s_axi_dict_wvalid.value = 1
    dut.s_axi_dict_wdata.value = 0x0807060504030201
    dut.s_axi_dict_wstrb.value = 0xFF
    dut.s_axi_dict_wlast.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axi_dict_bready.value = 1
    dut.m_axis_verdict_tready.value = 1

    handshakes = {"s_axis_seg_t": None, "s_axil_aw": None, "s_axil_w": None, "s_axil_ar": None,
                  "s_axi_dict_aw": None, "s_axi_dict_w": None}
    responses = {}
    verdicts = []
    for cycle in range(1, 300):
        await RisingEdge(dut.clk)
        for prefix, seen in handshakes.items():
            if seen is None and getattr(dut, prefix + "ready").value:
                handshakes[prefix] = cycle
                getattr(dut, prefix + "valid").value = 0
        for name, resp in (("s_axil_b", "s_axil_bresp"), ("s_axil_r", "s_axil_rresp"),
                           ("s_axi_dict_b", "s_axi_dict_bresp")):
            if getattr(dut, name + "valid").value and name not in responses:
                data = int(dut.s_axil_rdata.value) if name == "s_axil_r" else None
                responses[name] = (int(getattr(dut, resp).value), data)
                getattr(dut, name + "ready").value = 0
        if dut.m_axis_verdict_tvalid.value:
            verdicts.append(Verdict.unpack(int(dut.m_axis_verdict_tdata.value)))
        if len(responses) == 3 and verdicts:
            break

    assert handshakes["s_axis_seg_t"] == 1, f"payload beat taken in cycle {handshakes['s_axis_seg_t']}"
    assert None not in handshakes.values(), f"transfers never taken: {handshakes}"
    dut._log.info("first-cycle handshakes %s", handshakes)

    expected = env.model.beat(0x7, request, True, True, open=True)
    assert env.model.reg_write(regs.thresh(3), 5) == responses["s_axil_b"][0]
    assert responses["s_axil_r"] == (regs.OKAY, regs.ID_VALUE), f"ID read {responses['s_axil_r']}"
    model_resp = env.model.dict_write(regs.CODEBOOK_OFFSET, (0x0807060504030201).to_bytes(8, "little"))
    assert responses["s_axi_dict_b"][0] == model_resp
    assert len(verdicts) == 1 and verdicts[0] == expected[0], f"verdict {verdicts} expected {expected}"
    assert verdicts[0].flags == regs.NO_DICT
    env.model.verdict_delivered(expected[0])

    # The block goes on normally
    env.idle_inputs()
    env.start_drivers()
    await env.load_and_commit(0, traffic.random_image(5, env.dict_addr_width))
    env.send(env.flow_beats(0x7, http.get(b"/second?q=2")))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = TjwEnv(dut, seed=52)
    await env.setup()
    env.set_backpressure(0.3)
    segments = {}
    for flow in env.rng.sample(range(env.flows), 32):
        data = b"".join(http.random_request(env.rng) for _ in range(3))
        segments[flow] = env.flow_segments(flow, data, close=True)
    env.send(traffic.interleave(segments, env.rng))
    await env.wait_cycles(700)
    await env.reset()

    # Nothing survives but the dictionary memories, which no image covers
    await env.reg_read(regs.DICT_ACTIVE)
    await env.reg_read(regs.DICT_VALID)
    await env.reg_read(regs.STATUS)
    await env.check_counters()
    env.send(env.flow_beats(0x33, http.get(b"/no/dictionary")))
    await env.drain()

    await env.load_and_commit(1, traffic.random_image(6, env.dict_addr_width))
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_reset_mid_load(dut):
    env = TjwEnv(dut, seed=53)
    await env.setup()
    image = traffic.random_image(8, env.dict_addr_width)
    load = cocotb.start_soon(env.load_image(1, image))
    await env.wait_cycles(3000)
    await env.reset()
    load.cancel()
    await env.wait_cycles(20)
    await env.reg_read(regs.DICT_VALID)
    await env.reg_read(regs.DICT_ACTIVE)
    env.send(env.flow_beats(0x44, http.get(b"/still?no=dictionary")))
    await env.drain()
    await env.load_and_commit(1, image)
    await env.reg_read(regs.DICT_VALID)
    env.send(env.flow_beats(0x44, http.get(b"/now?with=dictionary")))
    await env.drain()
    env.check()


@cocotb.test()
async def test_register_map(dut):
    env = TjwEnv(dut, seed=54)
    await env.start()
    listed = [regs.ID, regs.CONTROL, regs.STATUS, regs.DICT_ACTIVE, regs.DICT_VALID, regs.DICT_REFCOUNT0,
              regs.DICT_REFCOUNT1, regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.SECTION_MASK, regs.MIN_TOKEN_LEN,
              regs.NORM_CTRL, regs.EARLY_CTRL, regs.DICT_COMMIT, regs.DICT_RELEASE]
    listed += [regs.thresh(cls) for cls in range(8)]
    listed += [regs.delim_class(byte) for byte in range(256)]
    for address in listed:
        await env.reg_read(address)

    # Read and write back every writable register
    for address, value in ((regs.IRQ_ENABLE, 0xA5), (regs.SECTION_MASK, 0x0B), (regs.MIN_TOKEN_LEN, 0x12345),
                           (regs.NORM_CTRL, 0xFFFFFFFD), (regs.NORM_CTRL, 0), (regs.EARLY_CTRL, 0xFF),
                           (regs.EARLY_CTRL, 0),
                           (regs.thresh(0), 0xFFFFFFFF), (regs.thresh(7), 0x1234),
                           (regs.delim_class(0x41), 0x1F), (regs.delim_class(0x20), 0x0),
                           (regs.delim_class(0xFF), 0x2A), (regs.CONTROL, 0x3), (regs.ID, 0),
                           (regs.STATUS, 7), (regs.DICT_ACTIVE, 1), (regs.DICT_VALID, 3)):
        await env.reg_write(address, value)
        await env.reg_read(address)

    # Unmapped addresses
    first_unused = regs.counter(regs.COUNTERS)
    for address in (0x00C, 0x028, 0x02C, 0x038, 0x03C, 0x07C, 0x0A0, 0x3FC, 0x068, first_unused, first_unused + 4,
                    0x9FC, 0xFFC):
        await env.reg_read(address)
        await env.reg_write(address, 0x55)
    await env.reg_read(regs.IRQ_STATUS)
    await env.reg_write(regs.IRQ_ENABLE, 0)
    await env.wait_cycles(2)
    assert int(dut.irq.value) == 0, "irq with every cause disabled"
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_REG_ERROR)
    await env.wait_cycles(2)
    assert int(dut.irq.value) == 1, "irq low with IRQ_REG_ERROR pending and enabled"
    await env.reg_write(regs.IRQ_STATUS, regs.IRQ_REG_ERROR)
    await env.wait_cycles(2)
    assert int(dut.irq.value) == 0, "irq high after clearing its cause"
    await env.reg_read(regs.IRQ_STATUS)
    await env.check_counters()
    await env.reg_write(regs.CONTROL, regs.CONTROL_COUNTER_CLEAR)
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_norm_ctrl_id_and_new_counters(dut):
    """NORM_CTRL keeps bits 2:0 and resets to 0, the ID reads back, counters 39 and 40 read back."""
    env = TjwEnv(dut, seed=61)
    await env.start()
    assert await env.reg_read(regs.ID) == (regs.ID_VALUE, regs.OKAY)
    assert await env.reg_read(regs.NORM_CTRL) == (0, regs.OKAY), "NORM_CTRL after reset"

    # Reserved bits read 0
    for value in (regs.NORM_ALL, 0xFFFFFFFF, regs.NORM_PCT_NESTED | regs.NORM_HTML_ENTITY, regs.NORM_UTF8_OVERLONG,
                  0xFFFFFFF8, regs.NORM_HTML_ENTITY, 0):
        assert await env.reg_write(regs.NORM_CTRL, value) == regs.OKAY
        read = await env.reg_read(regs.NORM_CTRL)
        assert read == (value & regs.NORM_ALL, regs.OKAY), f"NORM_CTRL wrote {value:#x}, read {read}"

    # Reset clears it again
    await env.reg_write(regs.NORM_CTRL, regs.NORM_ALL)
    await env.reset()
    assert await env.reg_read(regs.NORM_CTRL) == (0, regs.OKAY), "NORM_CTRL after a second reset"

    # Counters 39 and 40, both words, after a clear. The address past the last counter is unmapped.
    await env.reg_write(regs.CONTROL, regs.CONTROL_COUNTER_CLEAR)
    for index in (regs.CNT_FLAG_ENCODED, regs.CNT_SLOW_NORMALIZER):
        assert await env.reg_read(regs.counter(index)) == (0, regs.OKAY), f"counter {index} low word"
        assert await env.reg_read(regs.counter(index) + 4) == (0, regs.OKAY), f"counter {index} high word"
    assert (await env.reg_read(regs.counter(regs.COUNTERS)))[1] == regs.SLVERR

    # Encoded requests at the reset setting decode one level only and are not flagged
    await env.load_and_commit(0, traffic.random_image(12, env.dict_addr_width))
    requests = [http.get(b"/a%2541?q=%253Cscript%253E"), http.get(b"/b?x=&lt;img&#x20;src&#61;x&gt;"),
                http.get(b"/c/%C0%AE%C0%AE/%E0%80%AFetc?p=%F0%80%80%BC"),
                http.post(b"/d", b"q=%2527+or+1%253D1&r=&#39;")]
    segments = {0xC00 + number: env.flow_segments(0xC00 + number, request, close=True)
                for number, request in enumerate(requests)}
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()
    await env.check_counters(regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED])
    env.check()
    for flow in segments:
        flags = [verdict.flags & regs.ENCODED for verdict in env.verdicts(flow)]
        assert flags == [0], f"flow {flow:#x}: ENCODED at the reset setting"


@cocotb.test()
async def test_encoded_counter(dut):
    """Verdicts with ENCODED count in counter 39 and in no FLAG counter."""
    env = TjwEnv(dut, seed=62)
    await env.setup()
    await env.reg_write(regs.NORM_CTRL, regs.NORM_ALL)
    await env.reg_write(regs.CONTROL, regs.CONTROL_COUNTER_CLEAR)

    requests = [http.get(b"/e?x=%2541"), http.get(b"/f/g"), http.post(b"/h", b"k=&#x3c;v"),
                http.get(b"/i?j=%C0%BCscript")]
    segments = {0xD00 + number: env.flow_segments(0xD00 + number, request)
                for number, request in enumerate(requests)}
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()

    await env.check_counters(regs.MODEL_COUNTERS + [regs.CNT_FLAG_ENCODED])
    encoded = await env.read_counter(regs.CNT_FLAG_ENCODED, check=False)
    assert encoded == 3, f"FLAG_ENCODED {encoded}, 3 encoded requests"
    env.check()


@cocotb.test()
async def test_register_changes_between_requests(dut):
    env = TjwEnv(dut, seed=55)
    await env.setup()
    requests = [http.get(b"/a/b.c?d=e+f&g=%3Chtml%3E"), http.post(b"/x", b"user=root&cmd=ls+-la"),
                http.chunked(b"/y", [b"a=1&b=22&c=333"], trailers=[(b"T", b"v")])]
    settings = [
        [(regs.thresh(0), 1 << 20), (regs.thresh(2), 1000)],
        [(regs.SECTION_MASK, regs.SECTION_QUERY | regs.SECTION_BODY)],
        [(regs.SECTION_MASK, regs.SECTION_ALL), (regs.MIN_TOKEN_LEN, 3)],
        [(regs.delim_class(ord(".")), 0x1F), (regs.delim_class(ord("=")), 0x04), (regs.MIN_TOKEN_LEN, 0)],
        [(regs.delim_class(ord("a")), regs.SECTION_URI), (regs.delim_class(ord(" ")), 0)],
        [(regs.thresh(cls), 0xFFFFFFFF) for cls in range(8)],
    ]
    for index, writes in enumerate(settings):
        for address, value in writes:
            await env.reg_write(address, value)
        env.send(env.flow_beats(0x600 + index, b"".join(requests), close=True))
        await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_counters_and_interrupts(dut):
    env = TjwEnv(dut, seed=56)
    await env.setup()
    await env.reg_write(regs.IRQ_ENABLE, 0xFF)
    beats = []
    # Implicit open, then a beat without first inside nothing
    beats += traffic.segment_beats(0x700, http.get(b"/implicit"))
    beats += [traffic.Beat(0x701, b"GET /nofirst HTTP/1.1\r\n\r\n", last=True)]
    # Another flow inside an open segment, and first inside an open segment
    long_request = http.post(b"/p", b"k=" + b"v" * 100)
    opened = traffic.segment_beats(0x702, long_request, open=True)
    beats += opened[:2]
    beats += traffic.segment_beats(0x703, http.get(b"/intruder"), open=True)
    beats += traffic.segment_beats(0x702, long_request[64:], open=False)
    beats += traffic.segment_beats(0x704, long_request, open=True)[:1]
    beats += traffic.segment_beats(0x704, long_request[32:], open=True)
    # Open without first
    beats += [traffic.Beat(0x705, b"GET /x", first=True)]
    beats += [traffic.Beat(0x705, b" HTTP/1.1\r\n\r\n", open=True, last=True)]
    # Malformed requests and discarded bytes
    beats += traffic.segment_beats(0x706, b"POST /c HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\nzz\r\nabc",
                                   open=True)
    beats += traffic.segment_beats(0x707, b"POST /l HTTP/1.1\r\nContent-Length: 1x\r\n\r\nbody", open=True)
    beats += traffic.segment_beats(0x708, b"GET /" + b"u" * 8300 + b" HTTP/1.1\r\n\r\n" + http.get(b"/ok"),
                                   open=True)
    beats += traffic.segment_beats(0x709, b"GET /abort?q=1", open=True, abort=True)
    env.send(beats)
    await env.drain()
    await env.check_counters()
    await env.reg_read(regs.IRQ_STATUS)
    assert int(dut.irq.value) == int(env.model.irq), "irq pin against the model"
    await env.reg_write(regs.IRQ_STATUS, 0xFF)
    await env.reg_read(regs.IRQ_STATUS)
    env.check()


@cocotb.test()
async def test_refused_dictionary_writes(dut):
    env = TjwEnv(dut, seed=57)
    await env.setup(image=0)
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_DICT_REFUSED)
    words = bytes(range(64))
    # Active image, then an inactive one still referenced
    await env.dict_write(regs.DICT_IMG0, words)
    env.send(env.flow_beats(0x800, b"GET /held HTTP/1.1\r\n"))
    await env.drain()
    await env.load_and_commit(1, traffic.random_image(10, env.dict_addr_width))
    await env.dict_write(regs.DICT_IMG0 + 0x100, words)
    await env.reg_read(regs.DICT_REFCOUNT0)
    # Malformed bursts once image 0 is free again
    env.send(env.flow_beats(0x800, b"\r\n", open=False))
    await env.drain()
    await env.reg_read(regs.DICT_REFCOUNT0)
    for address, data, size, burst in (
            (regs.DICT_IMG0, words, 2, AxiBurstType.INCR),
            (regs.DICT_IMG0, words, None, AxiBurstType.FIXED),
            (regs.DICT_IMG0 + 4, words[:8], None, AxiBurstType.INCR),
            (regs.DICT_IMG0 + 0x18048, words[:16], None, AxiBurstType.INCR),
            (regs.DICT_IMG0 + 0x18050, words[:8], None, AxiBurstType.INCR),
            (regs.DICT_IMG0 + 0x19000, words[:8], None, AxiBurstType.INCR),
            (regs.DICT_IMG1 + 0x1F000, words[:8], None, AxiBurstType.INCR)):
        await env.dict_write(address, data, size=size, burst=burst)
    await env.dict_write(regs.DICT_IMG0, words)
    await env.read_counter(regs.CNT_DICT_REFUSED)
    await env.reg_read(regs.IRQ_STATUS)
    assert int(dut.irq.value) == 1
    env.check()


@cocotb.test()
async def test_ecc_double_injection(dut):
    """Every fifth burst stored with a double error in every lane: DICT_ERROR and zero words."""
    env = TjwEnv(dut, seed=58)
    await env.start()
    image = traffic.random_image(11, env.dict_addr_width)
    chunks = traffic.bursts(regs.DICT_IMG1, image)
    for number, (address, chunk) in enumerate(chunks):
        inject = number % 5 == 2
        if inject:
            first = env.rng.randrange(80)
            second = (first + env.rng.randrange(1, 80)) % 80
            await env.reg_write(regs.ECC_INJECT, regs.ecc_inject(first, second, double=True))
        await env.dict_write(address, chunk)
        if inject:
            # An answered burst may still be on its way to the memories
            await env.poll(regs.STATUS, regs.STATUS_LOADER_BUSY, 0)
            await env.reg_write(regs.ECC_INJECT, 0)
    await env.commit(1)
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_ECC_UNCORR)
    segments = {flow: env.flow_segments(flow, http.random_request(env.rng), close=True)
                for flow in range(0x900, 0x920)}
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()
    await env.check_counters()
    await env.reg_read(regs.IRQ_STATUS)
    env.check()
    flagged = sum(1 for _, verdict in env.scoreboard.received if verdict.flags & regs.DICT_ERROR)
    assert flagged, "no request read an uncorrectable word"


@cocotb.test()
async def test_thresholds_and_ties(dut):
    env = TjwEnv(dut, seed=59)
    await env.start()
    codebook = [[10 * (level + 1) for level in range(8)]] + [[3] * 8 for _ in range(8)]
    await env.load_and_commit(0, traffic.uniform_image((1 << 72) - 1, codebook, env.dict_addr_width))
    request = http.get(b"/one/two?three=four")
    env.scoreboard.keep_received = True
    settings = [
        [],
        [(regs.thresh(0), 0xFFFFFFFF)],
        [(regs.thresh(1), 0xFFFFFFFF), (regs.thresh(2), 0xFFFFFFFF)],
        [(regs.thresh(cls), 0xFFFFFFFF) for cls in range(8)],
        [(regs.thresh(0), 0)],
    ]
    for index, writes in enumerate(settings):
        for address, value in writes:
            await env.reg_write(address, value)
        env.send(env.flow_beats(0xA00 + index, request))
        await env.drain()

    classes = [env.verdicts(0xA00 + index)[0].cls for index in range(len(settings))]
    assert classes == [0, 1, 3, 0, 0], f"winning classes {classes}"

    # Class 1 exactly at its threshold wins, one below it loses to class 2
    assert env.scoreboard.received, "no verdict to take the score from"
    score = env.scoreboard.received[0][1].scores[1]
    for offset in (0, 1):
        for cls in range(8):
            await env.reg_write(regs.thresh(cls), 0xFFFFFFFF if cls == 0 else score + offset if cls == 1 else 0)
        env.send(env.flow_beats(0xA10 + offset, request))
        await env.drain()

    assert [env.verdicts(0xA10 + offset)[0].cls for offset in (0, 1)] == [1, 2]

    # All-zero words: every score zero, class 0
    await env.load_and_commit(1, traffic.uniform_image(0, codebook, env.dict_addr_width))
    env.send(env.flow_beats(0xA20, request))
    await env.drain()
    env.check()
    verdict = env.verdicts(0xA20)[0]
    assert verdict.cls == 0 and verdict.scores == [0] * 8, f"{verdict}"


@cocotb.test()
async def test_saturation(dut):
    """Over 66,000 one-byte tokens at the largest weight saturate the score and the token count."""
    env = TjwEnv(dut, seed=60)
    await env.start()
    codebook = [[255] * 8 for _ in range(9)]
    await env.load_and_commit(0, traffic.uniform_image((1 << 72) - 1, codebook, env.dict_addr_width))
    await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_SATURATED)
    body = b"a&" * 66100
    env.send(env.flow_beats(0xB00, http.post(b"/s", body), low=1460, high=1460))
    await env.drain(limit=40000)
    await env.check_counters()
    await env.reg_read(regs.IRQ_STATUS)
    env.check()
    verdict = env.verdicts(0xB00)[0]
    assert verdict.flags == regs.SATURATED and verdict.tokens == 0xFFFF, f"{verdict}"


@cocotb.test()
async def test_early_ctrl_register(dut):
    """EARLY_CTRL resets to 0 and keeps bits 7:1, bit 0 reads 0, and counters 41 and 42 read back."""
    env = TjwEnv(dut, seed=63)
    await env.start()

    # Expected values straight from the register description, not from the model
    async def early_ctrl():
        return await env.reg_read(regs.EARLY_CTRL, check=False)

    assert await early_ctrl() == (0, regs.OKAY), "EARLY_CTRL after reset"
    for value in (regs.EARLY_ALL, 0x01, 0xFF, regs.early_class(2), 0xFFFFFFFF, 0x55, 0xFFFFFF00,
                  regs.early_class(1) | regs.early_class(7), 0):
        assert await env.reg_write(regs.EARLY_CTRL, value, expect_resp=regs.OKAY, model=False) == regs.OKAY
        read = await early_ctrl()
        assert read == (value & regs.EARLY_ALL, regs.OKAY), f"EARLY_CTRL wrote {value:#x}, read {read}"

    await env.reg_write(regs.EARLY_CTRL, regs.EARLY_ALL, expect_resp=regs.OKAY, model=False)
    await env.reset()
    assert await early_ctrl() == (0, regs.OKAY), "EARLY_CTRL after a second reset"

    # The new counters, both words, after a clear. The first address past them is unmapped.
    await env.reg_write(regs.CONTROL, regs.CONTROL_COUNTER_CLEAR)
    for index in (regs.CNT_FLAG_EARLY, regs.CNT_EARLY_ENDED):
        assert await env.reg_read(regs.counter(index), check=False) == (0, regs.OKAY), f"counter {index} low word"
        assert await env.reg_read(regs.counter(index) + 4, check=False) == (0, regs.OKAY), \
            f"counter {index} high word"
    assert (await env.reg_read(regs.counter(regs.COUNTERS), check=False))[1] == regs.SLVERR
    assert await env.reg_read(regs.ID, check=False) == (regs.ID_VALUE, regs.OKAY)
    env.check()
