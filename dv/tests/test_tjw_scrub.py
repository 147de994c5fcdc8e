"""Scrubber at the top level: repairs, stuck bits, reloads under load, walk corners and resets."""

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import tjw_ecc as ecc
import tjw_regs as regs
import tjw_traffic as traffic
from test_tjw_load import Feeder
from test_tjw_targets import ACCEPT_TARGET, FlowStreams, bounded_request
from tjw_dict_ram import DictRam
from tjw_env import TjwEnv
from tjw_model import request_tokens, token_indices
from tjw_scrub import (PARTS, SCRUB_PASSES, SCRUB_PERSIST, SCRUB_UNCORR, SCRUB_WRITTEN, LogEvent, Memory,
                       Scrubber, Walk, log_event)

SHORT_INTERVAL = 1
FORCE_AFTER = 64
LANES = 8
PASS_LIMIT = 400000

# Bad words are placed below this address, which the walk reaches soon under load
EARLY = 2 * FORCE_AFTER

# Counters the scrubber changes behind the env's model: the lookups' ECC counts depend on
# when a copy was repaired
UNTIMED_COUNTERS = [index for index in regs.MODEL_COUNTERS
                    if index not in (regs.CNT_ECC_CORRECTED, regs.CNT_ECC_UNCORR)]


class ScrubProbe:
    """Counts the scrubber's events at the lookup's ports, cycle by cycle."""

    def __init__(self, env):
        self.env = env
        lookup = env.dut.u_dict_lookup
        self.ports = [lookup.ev_scrub_corrected, lookup.ev_scrub_written, lookup.ev_scrub_persist,
                      lookup.ev_scrub_uncorr, lookup.ev_scrub_pass, lookup.ev_scrub_hold, lookup.ev_log_valid,
                      lookup.ev_log_entry, lookup.scrub_status_addr, lookup.scrub_status_image,
                      lookup.ev_ecc_corrected]
        self.config = [lookup.cfg_scrub_enable, lookup.cfg_scrub_interval, lookup.dict_valid]
        self.clear()
        self.task = cocotb.start_soon(self.run())

    def clear(self):
        self.passes = 0
        self.pass_cycles = []
        self.holds = 0
        self.corrected = Counter()
        self.written = Counter()
        self.persist = Counter()
        self.uncorr = 0
        self.lookup_corrected = 0
        self.candidates = []
        self.places = []
        self.visits = []

    @staticmethod
    def bits(value, width):
        return [(bit // 3, bit % 3) for bit in range(width) if value >> bit & 1]

    async def run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk)
        moved = self.env.cycle
        while True:
            await edge
            cycle = self.env.cycle
            enable, interval, valid = (int(port.value) for port in self.config)
            if not dut.rst_n.value or not enable or not valid:
                moved = cycle
                continue
            # A visit takes at most three slots, each within 65 cycles of being due
            stall_limit = 3 * (max(interval, 1) + FORCE_AFTER + 1) + 32
            if cycle - moved > stall_limit:
                self.env.scoreboard.error(f"the scrubber's walk stood still for {stall_limit} cycles")
                raise AssertionError(f"scrub walk stalled at cycle {cycle}")
            (corrected, written, persist, uncorr, passed, hold, log_valid, log_entry, address, image,
             lookup_corrected) = (int(port.value) for port in self.ports)
            place = (address, image)
            if not self.places or self.places[-1][1:] != place:
                self.places.append((cycle, address, image))
                moved = cycle
            if corrected:
                copies = self.bits(corrected, 3 * LANES)
                self.corrected.update(copies)
                self.visits.append({"cycle": cycle, "place": place, "corrected": copies, "written": []})
            if written:
                copies = self.bits(written, 3 * LANES)
                self.written.update(copies)
                if self.visits:
                    self.visits[-1]["written"] += copies
            if persist:
                self.persist.update(self.bits(persist, 3 * LANES))
            self.uncorr += bin(uncorr).count("1")
            if passed:
                self.passes += 1
                self.pass_cycles.append(cycle)
            self.holds += hold
            self.lookup_corrected += bin(lookup_corrected).count("1")
            if log_valid:
                event = log_event(log_entry)
                if event.source == 1:
                    self.candidates.append((cycle, event))

    async def wait_passes(self, count, limit=PASS_LIMIT):
        start = self.env.cycle
        while self.passes < count:
            await self.env.wait_cycles(16)
            if self.env.cycle - start > limit:
                self.env.scoreboard.error(f"scrub pass {count} not complete after {limit} cycles")
                return False
        return True


def image_words(data, words):
    """Partition words of an image file, words[part][index]."""
    result = []
    for part in range(PARTS):
        row = []
        for index in range(words):
            offset = part * regs.PARTITION_STRIDE + 16 * index
            row.append(int.from_bytes(data[offset:offset + 8], "little") | data[offset + 8] << 64)
        result.append(row)
    return result


async def preload(env, ram, image, data):
    """Every lane's copy of an image through the back door, the codebook through s_axi_dict."""
    words = image_words(data, 1 << env.dict_addr_width)
    for part in range(PARTS):
        for index, word in enumerate(words[part]):
            code = ecc.encode(word)
            for lane in range(LANES):
                ram.deposit(lane, image, part, index, code, model=False)
    env.model.load_image(image, data[:regs.CODEBOOK_OFFSET])
    base = regs.image_base(image) + regs.CODEBOOK_OFFSET
    await env.dict_write(base, data[regs.CODEBOOK_OFFSET:regs.IMAGE_BYTES])
    await env.wait_cycles(2)
    return words


async def start_with_image(env, image=0, seed=7, interval=SHORT_INTERVAL, enable=False):
    """Reset, scrubber set up, one image preloaded and committed."""
    await env.start()
    await set_scrub(env, enable, interval)
    ram = DictRam(env.dut, env.model)
    data = traffic.random_image(seed, env.dict_addr_width)
    words = await preload(env, ram, image, data)
    await env.commit(image)
    return ram, data, words


async def set_scrub(env, enable, interval):
    """SCRUB_CTRL with ENABLE clear first, so that the scrubber is due an interval after the write."""
    await env.reg_write(regs.SCRUB_CTRL, regs.scrub_ctrl(False, interval))
    if enable:
        await env.reg_write(regs.SCRUB_CTRL, regs.scrub_ctrl(True, interval))


def word_reads(token, dict_addr_width):
    return set(enumerate(token_indices(token, dict_addr_width)))


def avoiding(env, blocked):
    """A request of the first target's load whose tokens read none of the blocked words."""
    while True:
        request = bounded_request(env)
        reads = set()
        for token in request_tokens(request):
            reads |= word_reads(token, env.dict_addr_width)
        if not reads & blocked:
            return request


def feeder_avoiding(env, blocked):
    flows = env.rng.sample(range(env.flows), 256)
    feeder = Feeder(env, flows)
    feeder.streams = FlowStreams(env, lambda: avoiding(env, blocked))
    return feeder


def free_word(env, rng, taken, high=None):
    while True:
        word = (rng.randrange(PARTS), rng.randrange(FORCE_AFTER, high or 1 << env.dict_addr_width))
        if word not in taken:
            return word


async def wait_walk_past(env, probe, address, limit=PASS_LIMIT):
    """Until the walk has gone past an address of the pass it is in."""
    start = env.cycle
    while not probe.places or probe.places[-1][1] <= address:
        await env.wait_cycles(16)
        if env.cycle - start > limit:
            env.scoreboard.error(f"the walk did not pass address {address} in {limit} cycles")
            return


async def read_counters(env, indices):
    return {index: await env.read_counter(index, check=False) for index in indices}


def compare_copies(env, ram, memory, image, addresses):
    for address in addresses:
        for lane in range(LANES):
            for part in range(PARTS):
                seen = ram.read(lane, image, part, address)
                expected = memory.data[image][lane][part][address]
                if seen != expected:
                    env.scoreboard.error(f"image {image} lane {lane} part {part} address {address}: copy "
                                         f"{seen if seen is None else hex(seen)}, model {expected:#x}")


def finish_load(env, feeder):
    for flow in list(feeder.streams.opened):
        env.send(feeder.streams.finish(flow))


@cocotb.test()
async def test_repair_single_and_double_under_load(dut):
    """Single errors in every lane of a hot word, a double error in one lane and a word no lane can
    decode: one pass repairs the first two and reports the third."""
    env = TjwEnv(dut, seed=91)
    ram, data, words = await start_with_image(env)
    probe = ScrubProbe(env)
    rng = env.rng

    # Every request line has the token "http", so its word is read all the time. The words are
    # early in the walk, so that the load can stop once the walk has passed them.
    assert b"http" in request_tokens(b"GET / HTTP/1.1\r\n\r\n")
    hot_index, hot_part = min((index, part) for part, index in enumerate(token_indices(b"http",
                                                                                      env.dict_addr_width)))
    double_part, double_index = free_word(env, rng, {(hot_part, hot_index)}, high=EARLY)
    lost_part, lost_index = free_word(env, rng, {(hot_part, hot_index), (double_part, double_index)},
                                      high=EARLY)
    double_lane = rng.randrange(LANES)
    memory = Memory(env.dict_addr_width)
    memory.load(0, words)
    syndromes = {}
    for lane in range(LANES):
        bit = rng.randrange(ecc.CODE_BITS)
        syndromes[lane] = ecc.COLUMNS[bit]
        memory.data[0][lane][hot_part][hot_index] = ram.flip(lane, 0, hot_part, hot_index, bit)
        pair = rng.sample(range(ecc.CODE_BITS), 2)
        memory.data[0][lane][lost_part][lost_index] = ram.flip(lane, 0, lost_part, lost_index, *pair)
    pair = rng.sample(range(ecc.CODE_BITS), 2)
    memory.data[0][double_lane][double_part][double_index] = ram.flip(double_lane, 0, double_part,
                                                                      double_index, *pair)
    dut._log.info("single errors at part %d index %d in every lane, double error at lane %d part %d index %d, "
                  "double errors in every lane at part %d index %d", hot_part, hot_index, double_lane,
                  double_part, double_index, lost_part, lost_index)
    scrubber = Scrubber(memory, valid=(True, False))
    scrubber.run_pass()

    # Lookups correct the hot word until the scrubber has been there
    feeder = feeder_avoiding(env, {(double_part, double_index), (lost_part, lost_index)})
    feeder.start()
    await feeder.warm_up(500)
    before = await env.read_counter(regs.CNT_ECC_CORRECTED, check=False)
    await set_scrub(env, True, SHORT_INTERVAL)
    start = env.cycle
    await wait_walk_past(env, probe, max(hot_index, double_index, lost_index))
    dut._log.info("the walk passed the bad words under load after %d cycles, %d holds", env.cycle - start,
                  probe.holds)
    repaired = await env.read_counter(regs.CNT_ECC_CORRECTED, check=False)
    await env.wait_cycles(3000)
    later = await env.read_counter(regs.CNT_ECC_CORRECTED, check=False)
    await feeder.stop()
    finish_load(env, feeder)
    await env.drain(limit=100000)

    # The rest of the pass on an idle block
    await probe.wait_passes(1)
    await set_scrub(env, False, SHORT_INTERVAL)

    dut._log.info("ECC_CORRECTED %d before scrubbing, %d once the walk passed the words, %d 3,000 cycles later",
                  before, repaired, later)
    counters = await read_counters(env, (SCRUB_WRITTEN, SCRUB_PERSIST, SCRUB_UNCORR, SCRUB_PASSES))
    log, _ = await env.reg_read(regs.ECC_LOG, check=False)
    irq, _ = await env.reg_read(regs.IRQ_STATUS, check=False)
    status, _ = await env.reg_read(regs.SCRUB_STATUS, check=False)
    await env.check_counters(UNTIMED_COUNTERS)
    env.check()

    expected = scrubber.counters
    assert before > 0, "no lookup corrected the hot word before the scrubber ran"
    assert later == repaired, f"ECC_CORRECTED grew from {repaired} to {later} after the pass"
    assert regs.scrub_status(status)[0] < FORCE_AFTER, f"SCRUB_STATUS {status:#x}: the walk went on too far"
    assert expected[SCRUB_WRITTEN] == LANES + 1 and expected[SCRUB_UNCORR] == 1
    for index in (SCRUB_WRITTEN, SCRUB_PERSIST, SCRUB_UNCORR, SCRUB_PASSES):
        assert counters[index] == expected[index], f"counter {index}: {counters[index]}, model {expected[index]}"
    assert probe.passes == 1
    written = Counter((lane, part) for visit in scrubber.visits for lane, part in visit.written)
    assert probe.written == written, f"copies written {dict(probe.written)}, model {dict(written)}"
    compare_copies(env, ram, memory, 0, (hot_index, double_index, lost_index))
    env.scoreboard.check()
    scrub_events = set(scrubber.events)
    for cycle, event in probe.candidates:
        assert event in scrub_events, f"cycle {cycle}: log candidate {event} not in the model's events"

    # The uncorrectable partition takes the log over from whatever corrected error came first
    lost = [event for event in scrubber.events if event.kind == ecc.UNCORRECTABLE]
    assert len(lost) == 1
    assert log == regs.ecc_log(*lost[0], overflow=True), f"ECC_LOG {log:#x}, model {lost[0]}"
    assert irq & regs.IRQ_ECC_UNCORR and irq & regs.IRQ_ECC_CORR, f"IRQ_STATUS {irq:#x}"


@cocotb.test()
async def test_stuck_bit_under_load(dut):
    """A bit held at the wrong value in one lane: a persistent fault each pass, and the load keeps its rate."""
    env = TjwEnv(dut, seed=92)
    ram, data, words = await start_with_image(env)
    probe = ScrubProbe(env)
    rng = env.rng
    # The case of the design review: a data bit of lane 5, partition 1, address 0x123 stuck at 1
    lane, part, index = 5, 1, 0x123
    clean = ecc.encode(words[part][index])
    bit = rng.choice([position for position in range(ecc.DATA_BITS) if not clean >> position & 1])
    ram.stick(lane, 0, part, index, bit, 1)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)

    memory = Memory(env.dict_addr_width)
    memory.load(0, words)
    memory.data[0][lane][part][index] = clean | 1 << bit

    def stuck(target_lane, target_part, codeword):
        if (target_lane, target_part) == (lane, part):
            return codeword | 1 << bit
        return codeword

    scrubber = Scrubber(memory, valid=(True, False))
    scrubber.stuck = stuck
    scrubber.run_pass()
    dut._log.info("bit %d stuck at 1 in lane %d part %d index %d", bit, lane, part, index)

    feeder = feeder_avoiding(env, {(part, index)})
    feeder.start()
    await feeder.warm_up(500)
    await set_scrub(env, True, SHORT_INTERVAL)
    cycles, beats = env.cycle, env.accepted_beats
    await wait_walk_past(env, probe, index)
    await env.wait_cycles(2000)
    cycles, beats = env.cycle - cycles, env.accepted_beats - beats
    rate = beats / cycles
    await feeder.stop()
    finish_load(env, feeder)
    await env.drain(limit=100000)

    # The rest of the pass on an idle block
    await probe.wait_passes(1)
    await set_scrub(env, False, SHORT_INTERVAL)

    counters = await read_counters(env, (SCRUB_WRITTEN, SCRUB_PERSIST, SCRUB_UNCORR, SCRUB_PASSES))
    log, _ = await env.reg_read(regs.ECC_LOG, check=False)
    status, _ = await env.reg_read(regs.SCRUB_STATUS, check=False)
    dut._log.info("stuck bit under load: %d cycles, beats accepted on %.4f of them (target %.2f), "
                  "%d holds, counters %s, ECC_LOG %#x", cycles, rate, ACCEPT_TARGET, probe.holds, counters, log)
    await env.check_counters(UNTIMED_COUNTERS)
    env.check()

    visits = 1
    assert regs.scrub_status(status)[0] < FORCE_AFTER, f"SCRUB_STATUS {status:#x}: the walk went on too far"
    expected = scrubber.counters
    assert expected[SCRUB_PERSIST] == 1 and expected[SCRUB_WRITTEN] == 1
    assert counters[SCRUB_PASSES] == probe.passes == 1, (counters, probe.passes)
    assert counters[SCRUB_PERSIST] == visits and counters[SCRUB_WRITTEN] == visits, counters
    assert probe.persist == Counter({(lane, part): visits}), dict(probe.persist)
    persistent = scrubber.events[-1]
    assert persistent == LogEvent(ecc.PERSISTENT, 1, lane, 0, part, index, ecc.COLUMNS[bit])
    assert persistent in [event for _, event in probe.candidates], "the persistent fault was never a log candidate"
    assert log == regs.ecc_log(ecc.CORRECTED, 1, lane, 0, part, index, ecc.COLUMNS[bit], overflow=True), \
        f"ECC_LOG {log:#x}"
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles"
    ram.unstick_all()


@cocotb.test()
async def test_reload_inactive_image_at_full_load(dut):
    """Image 1 reloaded under full load with the shortest interval, while the scrubber finds errors in it."""
    env = TjwEnv(dut, seed=93)
    ram, data, words = await start_with_image(env, interval=0)
    old_words = await preload(env, ram, 1, traffic.random_image(11, env.dict_addr_width))
    await env.commit(1)
    await env.commit(0)
    probe = ScrubProbe(env)
    new_image = traffic.random_image(12, env.dict_addr_width)
    new_words = image_words(new_image, 1 << env.dict_addr_width)

    # Errors in the old words of image 1 ahead of the walk, in the last partition the loader reaches
    count = 256
    for address in range(count):
        lane = env.rng.randrange(LANES)
        ram.flip(lane, 1, 2, address, env.rng.randrange(ecc.CODE_BITS))

    feeder = Feeder(env, env.rng.sample(range(env.flows), 256))
    feeder.start()
    await feeder.warm_up(500)
    await set_scrub(env, True, 0)
    start, beats, holds = env.cycle, env.accepted_beats, probe.holds
    load = cocotb.start_soon(env.load_image(1, new_image))
    await load
    cycles = env.cycle - start
    rate = (env.accepted_beats - beats) / cycles
    hold_cycles = probe.holds - holds
    counter_holds = await env.read_counter(regs.CNT_SCRUB_HOLDS, check=False)
    await set_scrub(env, False, 0)
    await feeder.stop()
    finish_load(env, feeder)
    await env.drain(limit=100000)
    # Visits that found errors before the last bursts, so that only a loader write can have dropped them
    found = [visit for visit in probe.visits if visit["cycle"] < start + cycles - 1000]
    dropped = [visit for visit in found if not visit["written"]]
    dut._log.info("reload under load: %d cycles, beats accepted on %.4f of them, %d hold cycles "
                  "(SCRUB_HOLDS %d), %d visits found errors, %d of them dropped, %d copies written",
                  cycles, rate, hold_cycles, counter_holds, len(found), len(dropped),
                  sum(probe.written.values()))
    await env.check_counters(UNTIMED_COUNTERS)
    env.check()

    # Every copy of image 1 holds the new word, whatever the scrubber wrote before the loader
    memory = Memory(env.dict_addr_width)
    memory.load(1, new_words)
    compare_copies(env, ram, memory, 1, range(count))
    compare_copies(env, ram, memory, 1, env.rng.sample(range(count, 1 << env.dict_addr_width), 64))
    env.scoreboard.check()
    assert old_words != new_words
    assert rate >= ACCEPT_TARGET, f"beats accepted on {rate:.4f} of cycles during the reload"
    assert counter_holds >= hold_cycles
    assert hold_cycles <= cycles // (FORCE_AFTER + 1) + 1, f"{hold_cycles} hold cycles in {cycles} cycles"
    assert len(dropped) > 0, "no visit was dropped by a loader write"


@cocotb.test()
async def test_image_never_committed_is_skipped(dut):
    """Only image 0 is valid: the walk never shows image 1, and passes complete."""
    env = TjwEnv(dut, seed=94)
    ram, data, words = await start_with_image(env)
    probe = ScrubProbe(env)
    await set_scrub(env, True, SHORT_INTERVAL)
    images = set()
    for _ in range(20):
        status, _ = await env.reg_read(regs.SCRUB_STATUS, check=False)
        images.add(regs.scrub_status(status)[1])
    await probe.wait_passes(2)
    counters = await read_counters(env, (SCRUB_WRITTEN, SCRUB_UNCORR, SCRUB_PASSES))
    dut._log.info("two passes over image 0 in %d cycles, counters %s", probe.pass_cycles[-1], counters)
    shown = [place for place in probe.places if place[2] == 1]
    dut._log.info("SCRUB_STATUS.IMAGE read %s, %d places of image 1 at the lookup's status port, first %s",
                  images, len(shown), shown[:4])
    env.check()
    assert images == {0}, f"SCRUB_STATUS.IMAGE read {images}"
    assert not shown, f"{len(shown)} places of image 1, first {shown[:4]}"
    assert counters[SCRUB_PASSES] >= 2 and counters[SCRUB_WRITTEN] == 0 and counters[SCRUB_UNCORR] == 0
    addresses = [address for _, address, _ in probe.places]
    first = addresses.index(0)
    assert addresses[first:first + (1 << env.dict_addr_width)] == list(range(1 << env.dict_addr_width))


def replay_walk(places, words):
    """Checks the seen places against the walk, image 1 becoming valid at some visit.
    Returns (index of the first image 1 place, passes the walk completed)."""
    walk = Walk(words)
    valid = [True, False]
    switched = None
    passes = 0
    for number, (cycle, address, image) in enumerate(places):
        saved = (walk.address, walk.image)
        place = walk.next_visit(valid)
        if place[:2] != (address, image) and not valid[1]:
            walk.address, walk.image = saved
            valid[1] = True
            switched = number
            place = walk.next_visit(valid)
        assert place[:2] == (address, image), f"place {number} at cycle {cycle}: {(address, image)}, " \
                                              f"walk expects {place[:2]}"
        passes += place[2]
    return switched, passes


@cocotb.test()
async def test_commit_and_release_during_pass(dut):
    """A commit of image 1 and a release sweep while a pass runs."""
    env = TjwEnv(dut, seed=95)
    ram, data, words = await start_with_image(env)
    await preload(env, ram, 1, traffic.random_image(21, env.dict_addr_width))
    probe = ScrubProbe(env)

    # Requests left open on image 0, for the sweep to expire
    flows = env.rng.sample(range(env.flows), 32)
    segments = {flow: [traffic.segment_beats(flow, bounded_request(env)[:20], open=True)] for flow in flows}
    env.send(traffic.interleave(segments, env.rng))
    await env.drain()

    await set_scrub(env, True, SHORT_INTERVAL)
    while not probe.places or probe.places[-1][1] < 700:
        await env.wait_cycles(16)
    commit_address = probe.places[-1][1]
    commit_cycle = env.cycle
    await env.commit(1)
    await env.release()
    await env.drain()
    passes = probe.passes
    await probe.wait_passes(passes + 2)
    counters = await read_counters(env, (SCRUB_PASSES, SCRUB_WRITTEN, SCRUB_UNCORR))
    env.scoreboard.parking = False
    await env.check_counters()
    env.check()

    # Before the commit the status port can show image 1 between two addresses, the fault that
    # test_image_never_committed_is_skipped fails on, so those places are left out here
    early = [place for place in probe.places if place[0] < commit_cycle and place[2] == 1]
    places = [place for place in probe.places if place[0] >= commit_cycle or place[2] == 0]
    switched, walk_passes = replay_walk(places, 1 << env.dict_addr_width)
    expired = [verdict for _, verdict in env.scoreboard.received if verdict.flags & regs.EXPIRED]
    dut._log.info("commit at walk address %d, image 1 first visited at %s, %d passes, %d expired, "
                  "%d places of image 1 shown before the commit", commit_address,
                  places[switched][1:] if switched is not None else None, probe.passes, len(expired), len(early))
    assert switched is not None and places[switched][1] >= commit_address
    assert walk_passes == probe.passes == counters[SCRUB_PASSES], (walk_passes, probe.passes, counters)
    assert counters[SCRUB_WRITTEN] == 0 and counters[SCRUB_UNCORR] == 0, counters
    assert len(expired) == len(flows)
    seen = {(address, image) for _, address, image in places[switched:]}
    assert len(seen) == 2 << env.dict_addr_width, f"{len(seen)} places visited after the commit"


@cocotb.test()
async def test_reset_during_visit_and_write_back(dut):
    """Resets between a visit's first read and its write-back, and around the write-back itself."""
    env = TjwEnv(dut, seed=96)
    interval = 8
    ram, data, words = await start_with_image(env, interval=interval)
    probe = ScrubProbe(env)
    rng = env.rng
    part, index = free_word(env, rng, set(), high=EARLY)
    lane = rng.randrange(LANES)
    clean = ecc.encode(words[part][index])
    bad = ram.flip(lane, 0, part, index, rng.randrange(ecc.CODE_BITS))
    outcomes = []

    for offset in range(2, interval + 2):
        ram.deposit(lane, 0, part, index, bad)
        await set_scrub(env, True, interval)
        while not probe.visits or probe.visits[-1]["place"] != (index, 0) or probe.visits[-1]["written"]:
            await env.wait_cycles(1)
            if env.cycle > PASS_LIMIT:
                raise AssertionError("the scrubber never found the bad copy")
        await env.wait_cycles(offset)
        first = traffic.Beat(rng.randrange(env.flows), b"GET /r?x=1 HTTP/1.1\r\n\r\n", first=True, last=True,
                             open=True)
        taken = await env.reset(first_beat=first)
        assert taken == 1, f"the first beat after reset was taken in cycle {taken}"
        probe.visits.clear()
        copy = ram.read(lane, 0, part, index)
        status, _ = await env.reg_read(regs.SCRUB_STATUS)
        counters = await read_counters(env, (SCRUB_WRITTEN, SCRUB_PASSES))
        outcomes.append((offset, copy == clean))
        assert copy in (bad, clean), f"reset {offset} cycles after the first read: copy {copy:#x}"
        assert status == 0, f"SCRUB_STATUS {status:#x} after reset"
        assert counters == {SCRUB_WRITTEN: 0, SCRUB_PASSES: 0}, counters
        if offset == 2:
            assert copy == bad, "the write-back was not dropped by a reset before its slot"
        await set_scrub(env, False, interval)
        await env.drain()

        # Software loads an image again after reset. Only the codebook is written here, because
        # the words must keep what the reset left in them.
        await env.dict_write(regs.CODEBOOK_OFFSET, data[regs.CODEBOOK_OFFSET:regs.IMAGE_BYTES])
        await env.commit(0)
    dut._log.info("reset offsets after the first read and whether the copy was repaired: %s", outcomes)

    # The next pass after the last reset repairs the copy
    ram.deposit(lane, 0, part, index, bad)
    await set_scrub(env, True, SHORT_INTERVAL)
    await probe.wait_passes(1)
    memory = Memory(env.dict_addr_width)
    memory.load(0, words)
    compare_copies(env, ram, memory, 0, rng.sample(range(1 << env.dict_addr_width), 32) + [index])
    flow = rng.randrange(env.flows)
    env.send(env.flow_beats(flow, bounded_request(env), close=True))
    await env.drain()
    dut._log.info("after the resets: %s", env.verdicts(flow))
    env.check()
    assert ram.read(lane, 0, part, index) == clean
