"""Dictionary words with errors, as lookups see them: verdicts, counters, interrupts and the log.

The scrubber is disabled (SCRUB_CTRL.ENABLE = 0) before the image is committed in every test
here, because its repairs would change the copies that the lookups read and so the counts.
Requests carry one URI token each unless stated otherwise, and each is sent to an idle block,
so its lookup reads lane 0.
"""

import cocotb
from cocotb.triggers import RisingEdge

import tjw_ecc as ecc
import tjw_regs as regs
import tjw_traffic as traffic
from tjw_dict_ram import DictRam
from tjw_env import TjwEnv
from tjw_model import token_indices

IMAGE = 0


class EccBench:
    def __init__(self, dut, seed):
        self.env = TjwEnv(dut, seed=seed)
        self.ram = DictRam(dut, self.env.model)
        self.flow = 0x100
        self.data = None
        self.widest = 0

    async def start(self, image_seed):
        env = self.env
        await env.start()
        await env.reg_write(regs.SCRUB_CTRL, regs.scrub_ctrl(False, 1))
        self.data = traffic.random_image(image_seed, env.dict_addr_width)
        await env.load_image(IMAGE, self.data)
        await env.reg_write(regs.SECTION_MASK, regs.SECTION_URI)
        await env.reg_write(regs.IRQ_ENABLE, regs.IRQ_ECC_CORR | regs.IRQ_ECC_UNCORR)

    def tokens(self, count, prefix=b"w"):
        """Tokens whose words share no index with another token's in any partition."""
        chosen = []
        taken = set()
        number = 0
        while len(chosen) < count:
            token = prefix + b"%04x" % number
            number += 1
            indices = token_indices(token, self.env.dict_addr_width)
            keys = set(enumerate(indices))
            if keys & taken:
                continue
            taken |= keys
            chosen.append((token, indices))
        return chosen

    async def rewrite(self, part, index, inject):
        """Write one partition word again through the loader, with ECC_INJECT set."""
        env = self.env
        offset = part * regs.PARTITION_STRIDE + 16 * index
        await env.reg_write(regs.ECC_INJECT, inject)
        await env.dict_write(regs.image_base(IMAGE) + offset, self.data[offset:offset + 16])
        # An answered burst may still be on its way to the memories
        await env.poll(regs.STATUS, regs.STATUS_LOADER_BUSY, 0)
        await env.reg_write(regs.ECC_INJECT, 0)

    def compare_copies(self, part, index):
        for lane in range(8):
            text = self.ram.compare(lane, IMAGE, part, index)
            if text:
                self.env.scoreboard.error(text)

    async def lookup(self, *tokens):
        """One request with the given URI tokens, on a fresh flow, waited for."""
        env = self.env
        target = b"/" + b"/".join(tokens)
        request = b"GET " + target + b" HTTP/1.1\r\nHost: example.com\r\n\r\n"
        env.send(env.flow_beats(self.flow, request, close=True))
        self.flow += 1
        await env.drain()
        return env.verdicts(self.flow - 1)

    async def log(self, clear=True):
        value, _ = await self.env.reg_read(regs.ECC_LOG)
        if clear:
            await self.env.reg_write(regs.ECC_LOG, regs.LOG_VALID)
        return value

    async def finish(self):
        env = self.env
        await env.check_counters()
        await env.reg_read(regs.IRQ_STATUS)
        await env.reg_read(regs.SCRUB_STATUS)
        assert int(env.dut.irq.value) == int(env.model.irq), "irq pin against the model"
        env.check()


@cocotb.test()
async def test_single_error_positions(dut):
    """One flipped bit at each of the 80 codeword positions, spread over partitions and lanes."""
    bench = EccBench(dut, seed=91)
    env = bench.env
    await bench.start(image_seed=21)
    patterns = [0x01, 0xFF, 0xFE, None]
    cases = []
    for position, (token, indices) in enumerate(bench.tokens(80)):
        part = position % 3
        lanes = patterns[position % 4]
        if lanes is None:
            lanes = env.rng.randrange(256) | 1
        await bench.rewrite(part, indices[part], regs.ecc_inject(position, lanes=lanes))
        bench.compare_copies(part, indices[part])
        cases.append((token, position, part, lanes))
    await env.commit(IMAGE)

    for token, position, part, lanes in cases:
        verdict, = await bench.lookup(token)
        entry = await bench.log()
        if lanes & 1:
            expected = regs.ecc_log(regs.LOG_CORRECTED, regs.LOG_LOOKUP, 0, IMAGE, part,
                                    token_indices(token, env.dict_addr_width)[part], ecc.COLUMNS[position])
            assert entry == expected, f"bit {position}: log {entry:#x} expected {expected:#x}"
        else:
            assert entry == 0, f"bit {position} outside lane 0: log {entry:#x}"
        assert not verdict.flags & regs.DICT_ERROR
    corrected = sum(1 for case in cases if case[3] & 1)
    assert env.model.counters[regs.CNT_ECC_CORRECTED] == corrected
    await bench.finish()


@cocotb.test()
async def test_double_errors(dut):
    """Two flipped bits: DICT_ERROR, a zero word, ECC_UNCORR and an uncorrectable log entry."""
    bench = EccBench(dut, seed=92)
    env = bench.env
    await bench.start(image_seed=22)
    pairs = [(0, 1), (71, 72), (72, 79), (3, 60), (78, 79), (10, 10), (5, 85), (40, 41)]
    pairs += [tuple(env.rng.sample(range(80), 2)) for _ in range(8)]
    cases = []
    for number, (token, indices) in enumerate(bench.tokens(len(pairs), prefix=b"d")):
        first, second = pairs[number]
        part = env.rng.randrange(3)
        lanes = 0xFF if number % 2 else env.rng.randrange(256) | 1
        await bench.rewrite(part, indices[part], regs.ecc_inject(first, second, double=True, lanes=lanes))
        bench.compare_copies(part, indices[part])
        cases.append((token, first, second, part))
    await env.commit(IMAGE)

    for token, first, second, part in cases:
        verdict, = await bench.lookup(token)
        entry = await bench.log()
        fields = regs.ecc_log_fields(entry)
        flips = {bit for bit in (first, second) if bit < 80}
        if first == second:
            flips = set()
        if len(flips) == 2:
            assert verdict.flags & regs.DICT_ERROR and verdict.scores == [0] * 8, f"bits {first}, {second}: {verdict}"
            syndrome = ecc.COLUMNS[first] ^ ecc.COLUMNS[second]
            assert fields["kind"] == regs.LOG_UNCORRECTABLE and fields["syndrome"] == syndrome, \
                f"bits {first}, {second}: log {fields}"
        else:
            assert not verdict.flags & regs.DICT_ERROR
    await bench.finish()


@cocotb.test()
async def test_errors_in_several_lanes(dut):
    """One address with errors in every lane and partition: each word read is counted."""
    bench = EccBench(dut, seed=93)
    env = bench.env
    await bench.start(image_seed=23)
    await env.commit(IMAGE)
    (token, indices), (quiet, quiet_indices) = bench.tokens(2, prefix=b"s")
    for lane in range(8):
        bench.ram.flip(lane, IMAGE, 0, indices[0], (9 * lane) % 72)
        bench.ram.flip(lane, IMAGE, 1, indices[1], lane, 40 + lane)
        bench.ram.flip(lane, IMAGE, 2, indices[2], 72 + lane)
        if lane:
            bench.ram.flip(lane, IMAGE, 1, quiet_indices[1], 20 + lane)
    await env.wait_cycles(2)
    for part in range(3):
        bench.compare_copies(part, indices[part])

    # Lane 0 alone: two corrected words and one uncorrectable
    verdict, = await bench.lookup(token)
    assert verdict.flags & regs.DICT_ERROR and verdict.scores == [0] * 8
    await bench.log()
    assert env.model.counters[regs.CNT_ECC_CORRECTED] == 2 and env.model.counters[regs.CNT_ECC_UNCORR] == 1

    # Errors outside lane 0 only
    await bench.lookup(quiet)
    assert await bench.log() == 0

    # Eight lookups of one address in one request, so several lanes may read it at once
    watch = cocotb.start_soon(widest_step(dut, bench))
    verdict, = await bench.lookup(*[token] * 8)
    watch.cancel()
    env.log.info("at most %d corrected words in one cycle", bench.widest)
    fields = regs.ecc_log_fields(await bench.log())
    assert fields["overflow"] and fields["kind"] == regs.LOG_UNCORRECTABLE and fields["lane"] == 0
    assert env.model.counters[regs.CNT_ECC_CORRECTED] == 18 and env.model.counters[regs.CNT_ECC_UNCORR] == 9
    for part in range(3):
        bench.compare_copies(part, indices[part])
    await bench.finish()


async def widest_step(dut, bench):
    """Largest number of corrected-word events in one cycle."""
    events = dut.u_dict_lookup.ev_ecc_corrected
    while True:
        await RisingEdge(dut.clk)
        value = events.value
        if value.is_resolvable:
            bench.widest = max(bench.widest, bin(int(value)).count("1"))


@cocotb.test()
async def test_log_priority_and_overflow(dut):
    """A corrected entry is kept against corrected errors and taken over by an uncorrectable one."""
    bench = EccBench(dut, seed=94)
    env = bench.env
    await bench.start(image_seed=24)
    tokens = bench.tokens(6, prefix=b"p")
    settings = [
        [(0, regs.ecc_inject(17))],
        [(2, regs.ecc_inject(2, 75, double=True))],
        [(1, regs.ecc_inject(74))],
        [(0, regs.ecc_inject(30)), (2, regs.ecc_inject(31, 32, double=True))],
        [(1, regs.ecc_inject(50))],
        [(1, regs.ecc_inject(6, 7, double=True))],
    ]
    for (token, indices), writes in zip(tokens, settings):
        for part, inject in writes:
            await bench.rewrite(part, indices[part], inject)
    await env.commit(IMAGE)
    corrected, uncorrectable, kept, mixed, first, second = [token for token, _ in tokens]

    # Corrected, then uncorrectable takes over, then a corrected error is not logged
    await bench.lookup(corrected)
    assert regs.ecc_log_fields(await bench.log(clear=False))["overflow"] == 0
    await bench.lookup(uncorrectable)
    fields = regs.ecc_log_fields(await bench.log(clear=False))
    assert fields["kind"] == regs.LOG_UNCORRECTABLE and fields["overflow"]
    await bench.lookup(kept)
    fields = regs.ecc_log_fields(await bench.log(clear=False))
    assert fields["kind"] == regs.LOG_UNCORRECTABLE and fields["part"] == 2
    await env.reg_write(regs.ECC_LOG, regs.LOG_OVERFLOW)
    await bench.log()
    assert await bench.log() == 0

    # Both kinds in one lookup
    await bench.lookup(mixed)
    fields = regs.ecc_log_fields(await bench.log())
    assert fields["kind"] == regs.LOG_UNCORRECTABLE and fields["part"] == 2 and fields["overflow"]

    # Both kinds in one request: the lane of the second token is free
    await bench.lookup(first, second)
    value, _ = await env.reg_read(regs.ECC_LOG, check=False)
    seen = regs.ecc_log_fields(value)
    expected = regs.ecc_log_fields(env.model.ecc_log)
    seen.pop("lane")
    expected.pop("lane")
    if seen != expected:
        env.scoreboard.error(f"log after a corrected and an uncorrectable token: {seen}, expected {expected}")
    await env.reg_write(regs.ECC_LOG, regs.LOG_VALID)
    await bench.log()
    await bench.finish()


@cocotb.test()
async def test_log_clear_under_errors(dut):
    """ECC_LOG cleared again and again while lookups correct a word in most cycles.

    Some clears meet a new error in their cycle, which the specification logs into the cleared
    entry. The cycle can't be chosen from the bus, so every read between clears is checked to be
    empty or one whole entry of that word, and the count of corrected words against the model."""
    bench = EccBench(dut, seed=95)
    env = bench.env
    await bench.start(image_seed=25)
    (token, indices), = bench.tokens(1, prefix=b"c")
    position = 9
    await bench.rewrite(0, indices[0], regs.ecc_inject(position))
    await env.commit(IMAGE)

    request = b"GET /" + b"/".join([token] * 120) + b" HTTP/1.1\r\nHost: example.com\r\n\r\n"
    for number in range(24):
        env.send(env.flow_beats(bench.flow + number % 6, request, close=number >= 18))
    expected = dict(valid=1, kind=regs.LOG_CORRECTED, source=regs.LOG_LOOKUP, image=IMAGE, part=0,
                    address=indices[0], syndrome=ecc.COLUMNS[position])
    entries = 0
    for _ in range(150):
        await env.reg_write(regs.ECC_LOG, regs.LOG_VALID, model=False)
        value, _ = await env.reg_read(regs.ECC_LOG, check=False)
        if value:
            fields = regs.ecc_log_fields(value)
            entries += 1
            for name, field in expected.items():
                if fields[name] != field:
                    env.scoreboard.error(f"ECC_LOG {value:#x} between clears: {name} {fields[name]}, "
                                         f"expected {field}")
    await env.drain(limit=100000)
    dut._log.info("%d of 150 reads between clears held an entry", entries)
    assert entries > 0, "no error reached the log between clears"
    await env.reg_write(regs.ECC_LOG, regs.LOG_VALID)
    assert await bench.log() == 0
    await bench.finish()


@cocotb.test()
async def test_stuck_bit_backdoor(dut):
    """A stuck bit in one lane's copy survives a loader write, and the other lanes get the codeword."""
    bench = EccBench(dut, seed=95)
    env = bench.env
    await env.start()
    await env.reg_write(regs.SCRUB_CTRL, regs.scrub_ctrl(False, 1))
    word = env.rng.getrandbits(72)
    index = env.rng.randrange(1 << env.dict_addr_width)
    codeword = ecc.encode(word)
    bit = next(position for position in range(80) if not codeword >> position & 1)
    bench.ram.stick(2, 1, 1, index, bit, 1)
    await env.wait_cycles(2)
    forced = bench.ram.forced
    offset = regs.PARTITION_STRIDE + 16 * index
    data = word.to_bytes(9, "little") + bytes(7)
    await env.dict_write(regs.image_base(1) + offset, data)
    await env.poll(regs.STATUS, regs.STATUS_LOADER_BUSY, 0)
    await env.wait_cycles(2)
    bench.ram.sync_model()
    assert env.model.copy(2, 1, 1, index) == codeword | 1 << bit
    for lane in range(8):
        text = bench.ram.compare(lane, 1, 1, index)
        if text:
            env.scoreboard.error(text)
    assert bench.ram.forced > forced, "the stuck bit was not forced back after the write"
    bench.ram.unstick_all()
    env.check()
