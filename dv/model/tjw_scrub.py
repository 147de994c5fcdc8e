"""Transaction-level model of the dictionary scrubber."""

import os
import sys
from collections import namedtuple

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tjw_ecc as ecc  # noqa: E402

LANES = 8
PARTS = 3

# Counter indices
SCRUB_WRITTEN = 34
SCRUB_PERSIST = 35
SCRUB_UNCORR = 36
SCRUB_PASSES = 37
SCRUB_HOLDS = 38

SOURCE_SCRUB = 1

# One error offered to the log, as in ECC_LOG
LogEvent = namedtuple("LogEvent", "kind source lane image part address syndrome")


def log_field(event):
    """An event packed as ECC_LOG bits 29:2."""
    return (event.kind | event.source << 2 | event.lane << 3 | event.image << 6 | event.part << 7
            | event.address << 9 | event.syndrome << 20)


def log_event(entry):
    """ECC_LOG bits 29:2 (or the lookup's log candidate) unpacked."""
    return LogEvent(entry & 3, (entry >> 2) & 1, (entry >> 3) & 7, (entry >> 6) & 1, (entry >> 7) & 3,
                    (entry >> 9) & 0x7FF, (entry >> 20) & 0xFF)


def event_order(event):
    """Log priority within one cycle: kind, source, lane, partition."""
    rank = {ecc.UNCORRECTABLE: 0, ecc.PERSISTENT: 1, ecc.CORRECTED: 2}[event.kind]
    return rank, event.source, event.lane, event.part


class VisitResult:
    """What one visit to one address of one image found and did."""

    def __init__(self, image, address):
        self.image = image
        self.address = address
        self.uncorrectable = [False] * PARTS
        self.reference = [None] * PARTS
        self.corrected = []
        self.written = []
        self.persistent = []
        self.events = []
        self.copies = None
        self.slots = 1

    @property
    def counts(self):
        return {SCRUB_WRITTEN: len(self.written), SCRUB_PERSIST: len(self.persistent),
                SCRUB_UNCORR: sum(self.uncorrectable)}


def visit(copies, image, address, stuck=None, dropped=False):
    """One visit. copies[lane][part] are the stored codewords at the address.

    stuck(lane, part, codeword) gives what a memory holds after the codeword is written
    into it (a stuck bit, for example). With dropped set, a loader write to the image
    arrives after the first read, so only the first read's findings are kept.
    """
    lanes = len(copies)
    result = VisitResult(image, address)
    after = [list(row) for row in copies]
    first_events = []

    # First read
    for part in range(PARTS):
        decoded = [ecc.decode(after[lane][part]) for lane in range(lanes)]
        good = [lane for lane in range(lanes) if decoded[lane][0] != ecc.UNCORRECTABLE]
        if not good:
            result.uncorrectable[part] = True
            first_events.append(LogEvent(ecc.UNCORRECTABLE, SOURCE_SCRUB, 0, image, part, address,
                                         decoded[0][1]))
            continue
        result.reference[part] = decoded[good[0]][3]
        for lane in range(lanes):
            if decoded[lane][0] != ecc.CLEAN:
                result.corrected.append((lane, part))
                first_events.append(LogEvent(ecc.CORRECTED, SOURCE_SCRUB, lane, image, part, address,
                                             decoded[lane][1]))
    result.corrected.sort()
    result.events = sorted(first_events, key=event_order)
    if not result.corrected or dropped:
        result.copies = after
        return result

    # Write-back from the reference
    result.slots = 3
    for lane, part in result.corrected:
        value = result.reference[part]
        after[lane][part] = stuck(lane, part, value) if stuck else value
        result.written.append((lane, part))

    # Re-read of the copies written
    persistent_events = []
    for lane, part in result.written:
        kind, syndrome, _, _ = ecc.decode(after[lane][part])
        if kind != ecc.CLEAN:
            result.persistent.append((lane, part))
            persistent_events.append(LogEvent(ecc.PERSISTENT, SOURCE_SCRUB, lane, image, part, address,
                                              syndrome))
    result.events += sorted(persistent_events, key=event_order)
    result.copies = after
    return result


class Memory:
    """Every lane's copy of both images: words[image][lane][part][address]."""

    def __init__(self, dict_addr_width=11, lanes=LANES):
        self.words = 1 << dict_addr_width
        self.lanes = lanes
        self.data = [[[[0] * self.words for _ in range(PARTS)] for _ in range(lanes)] for _ in range(2)]

    def load(self, image, words):
        """words[part][address] data words, encoded into every lane."""
        for part in range(PARTS):
            for address in range(self.words):
                code = ecc.encode(words[part][address])
                for lane in range(self.lanes):
                    self.data[image][lane][part][address] = code

    def copies(self, image, address):
        return [[self.data[image][lane][part][address] for part in range(PARTS)] for lane in range(self.lanes)]

    def store(self, image, address, copies):
        for lane, row in enumerate(copies):
            for part, value in enumerate(row):
                self.data[image][lane][part][address] = value


class Walk:
    """The scrubber's place: address, then image 0 and 1 at that address."""

    def __init__(self, words):
        self.words = words
        self.address = 0
        self.image = 0

    def reset(self):
        self.address = 0
        self.image = 0

    def next_visit(self, valid):
        """(address, image, completes a pass) of the next visit, or None while no image is
        valid. An image is skipped when its valid bit is clear as the walk reaches it, so an
        image committed during a pass is visited from the walk's place on."""
        if not any(valid):
            return None
        address, image = self.address, self.image
        while not valid[image]:
            address, image = (address, 1) if image == 0 else ((address + 1) % self.words, 0)
        completes = address == self.words - 1 and (image == 1 or not valid[1])
        if completes:
            self.address, self.image = 0, 0
        elif image == 0:
            self.address, self.image = address, 1
        else:
            self.address, self.image = address + 1, 0
        return address, image, completes


class Scrubber:
    """Walk, memory and counters of the scrubber."""

    def __init__(self, memory, valid=(False, False), stuck=None):
        self.memory = memory
        self.valid = list(valid)
        self.stuck = stuck
        self.walk = Walk(memory.words)
        self.counters = {SCRUB_WRITTEN: 0, SCRUB_PERSIST: 0, SCRUB_UNCORR: 0, SCRUB_PASSES: 0}
        self.events = []
        self.visits = []

    def step(self, dropped=False):
        """One visit at the walk's place; None while no image is valid."""
        place = self.walk.next_visit(self.valid)
        if place is None:
            return None
        address, image, completes = place
        result = visit(self.memory.copies(image, address), image, address, self.stuck, dropped)
        self.memory.store(image, address, result.copies)
        for index, amount in result.counts.items():
            self.counters[index] += amount
        if completes:
            self.counters[SCRUB_PASSES] += 1
        result.completes = completes
        self.events += result.events
        self.visits.append(result)
        return result

    def run_pass(self):
        """Visits up to and including the one that completes a pass."""
        results = []
        while True:
            result = self.step()
            if result is None:
                return results
            results.append(result)
            if result.completes:
                return results
