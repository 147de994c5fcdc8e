"""Self-tests of the scrubber model."""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tjw_ecc as ecc  # noqa: E402
from tjw_scrub import (  # noqa: E402
    LANES, PARTS, SCRUB_PASSES, SCRUB_PERSIST, SCRUB_UNCORR, SCRUB_WRITTEN, LogEvent, Memory,
    Scrubber, Walk, log_event, log_field, visit)

WORDS = [0x12_3456_789A_BCDE_F012, 0xFF_0000_0000_0000_0001, 0x80_8080_8080_8080_8080]


def clean_copies(lanes=LANES):
    return [[ecc.encode(word) for word in WORDS] for _ in range(lanes)]


def test_clean_visit_takes_one_slot():
    copies = clean_copies()
    result = visit(copies, 1, 17)
    assert result.slots == 1
    assert result.events == [] and result.written == [] and result.corrected == []
    assert result.counts == {SCRUB_WRITTEN: 0, SCRUB_PERSIST: 0, SCRUB_UNCORR: 0}
    assert result.copies == copies
    assert result.reference == [ecc.encode(word) for word in WORDS]


def test_single_error_repaired():
    copies = clean_copies()
    copies[3][1] ^= 1 << 40
    result = visit(copies, 0, 5)
    assert result.corrected == [(3, 1)] and result.written == [(3, 1)] and result.persistent == []
    assert result.slots == 3
    assert result.events == [LogEvent(ecc.CORRECTED, 1, 3, 0, 1, 5, ecc.COLUMNS[40])]
    assert result.copies == clean_copies()
    assert result.counts[SCRUB_WRITTEN] == 1


def test_check_bit_error_repaired():
    copies = clean_copies()
    copies[0][2] ^= 1 << 77
    result = visit(copies, 1, 2047)
    assert result.events == [LogEvent(ecc.CORRECTED, 1, 0, 1, 2, 2047, 0x20)]
    assert result.copies == clean_copies()


def test_double_error_repaired_from_another_lane():
    copies = clean_copies()
    copies[0][0] ^= (1 << 3) | (1 << 60)
    result = visit(copies, 0, 9)
    assert result.reference[0] == ecc.encode(WORDS[0])
    assert result.uncorrectable == [False] * PARTS
    assert result.events == [LogEvent(ecc.CORRECTED, 1, 0, 0, 0, 9, ecc.COLUMNS[3] ^ ecc.COLUMNS[60])]
    assert result.written == [(0, 0)]
    assert result.copies == clean_copies()


def test_reference_is_lowest_decoding_lane():
    # Lane 0 cannot decode, lane 1 is corrected, lane 2 holds another clean codeword
    copies = clean_copies()
    copies[0][1] ^= 0b11
    copies[1][1] ^= 1 << 70
    copies[2][1] = ecc.encode(0x5A)
    result = visit(copies, 0, 0)
    assert result.reference[1] == ecc.encode(WORDS[1])
    assert result.corrected == [(0, 1), (1, 1)]
    assert [row[1] for row in result.copies[:3]] == [ecc.encode(WORDS[1])] * 2 + [ecc.encode(0x5A)]


def test_uncorrectable_partition_left_alone():
    copies = clean_copies()
    for lane in range(LANES):
        copies[lane][2] ^= (1 << lane) | (1 << (lane + 10))
    copies[5][0] ^= 1 << 7
    result = visit(copies, 1, 33)
    assert result.uncorrectable == [False, False, True]
    assert result.counts == {SCRUB_WRITTEN: 1, SCRUB_PERSIST: 0, SCRUB_UNCORR: 1}
    syndrome = ecc.COLUMNS[0] ^ ecc.COLUMNS[10]
    # Uncorrectable first, reported as lane 0, then the corrected copy
    assert result.events == [LogEvent(ecc.UNCORRECTABLE, 1, 0, 1, 2, 33, syndrome),
                             LogEvent(ecc.CORRECTED, 1, 5, 1, 0, 33, ecc.COLUMNS[7])]
    assert [row[2] for row in result.copies] == [row[2] for row in copies]
    assert result.copies[5][0] == ecc.encode(WORDS[0])


def test_uncorrectable_only_takes_one_slot():
    copies = clean_copies(2)
    copies[0][0] ^= 0b11
    copies[1][0] ^= 0b101
    result = visit(copies, 0, 1)
    assert result.slots == 1 and result.written == []
    assert result.counts[SCRUB_UNCORR] == 1


def test_events_ordered_by_lane_then_partition():
    copies = clean_copies()
    for lane, part in ((6, 0), (2, 2), (2, 0), (0, 1)):
        copies[lane][part] ^= 1 << 11
    result = visit(copies, 0, 4)
    assert [(event.lane, event.part) for event in result.events] == [(0, 1), (2, 0), (2, 2), (6, 0)]


def stuck_at(lane, part, bit, value):
    def stuck(target_lane, target_part, codeword):
        if (target_lane, target_part) != (lane, part):
            return codeword
        return (codeword & ~(1 << bit)) | (value << bit)
    return stuck


def test_stuck_bit_is_persistent():
    clean = ecc.encode(WORDS[0])
    bit = next(position for position in range(80) if not (clean >> position) & 1)
    copies = clean_copies()
    copies[4][0] |= 1 << bit
    result = visit(copies, 0, 100, stuck=stuck_at(4, 0, bit, 1))
    assert result.written == [(4, 0)] and result.persistent == [(4, 0)]
    assert result.counts == {SCRUB_WRITTEN: 1, SCRUB_PERSIST: 1, SCRUB_UNCORR: 0}
    assert result.events == [LogEvent(ecc.CORRECTED, 1, 4, 0, 0, 100, ecc.COLUMNS[bit]),
                             LogEvent(ecc.PERSISTENT, 1, 4, 0, 0, 100, ecc.COLUMNS[bit])]
    assert result.copies[4][0] == clean | (1 << bit)


def test_stuck_bit_at_its_correct_value_is_clean():
    clean = ecc.encode(WORDS[2])
    copies = clean_copies()
    result = visit(copies, 0, 8, stuck=stuck_at(1, 2, 7, (clean >> 7) & 1))
    assert result.events == [] and result.slots == 1


def test_persistent_syndrome_is_of_the_reread():
    # The copy had a double error; the stuck bit leaves one error after the write
    clean = ecc.encode(WORDS[1])
    bit = 30
    stuck_value = 1 - ((clean >> bit) & 1)
    copies = clean_copies()
    copies[7][1] ^= (1 << bit) | (1 << 31)
    result = visit(copies, 1, 3, stuck=stuck_at(7, 1, bit, stuck_value))
    assert [event.kind for event in result.events] == [ecc.CORRECTED, ecc.PERSISTENT]
    assert result.events[0].syndrome == ecc.COLUMNS[bit] ^ ecc.COLUMNS[31]
    assert result.events[1].syndrome == ecc.COLUMNS[bit]


def test_dropped_visit_keeps_first_read():
    copies = clean_copies()
    copies[2][1] ^= 1 << 5
    result = visit(copies, 1, 7, dropped=True)
    assert result.events == [LogEvent(ecc.CORRECTED, 1, 2, 1, 1, 7, ecc.COLUMNS[5])]
    assert result.written == [] and result.copies == copies
    assert result.counts[SCRUB_WRITTEN] == 0


def test_random_single_and_double_errors():
    rng = random.Random(5)
    for _ in range(200):
        words = [rng.getrandbits(72) for _ in range(PARTS)]
        copies = [[ecc.encode(word) for word in words] for _ in range(LANES)]
        bad = set()
        for _ in range(rng.randint(1, 4)):
            lane, part = rng.randrange(LANES - 1) + 1, rng.randrange(PARTS)
            for bit in rng.sample(range(80), rng.randint(1, 2)):
                copies[lane][part] ^= 1 << bit
            bad.add((lane, part))
        result = visit(copies, 0, 0)
        expected = sorted(entry for entry in bad if copies[entry[0]][entry[1]] != ecc.encode(words[entry[1]]))
        assert result.corrected == expected == result.written
        assert result.copies == [[ecc.encode(word) for word in words] for _ in range(LANES)]


def test_log_field_round_trip():
    event = LogEvent(ecc.PERSISTENT, 1, 6, 1, 2, 2047, 0xA5)
    assert log_event(log_field(event)) == event
    assert log_field(event) == 2 | 1 << 2 | 6 << 3 | 1 << 6 | 2 << 7 | 2047 << 9 | 0xA5 << 20


# Walk and pass

def visits_of(walk, valid, count):
    return [walk.next_visit(valid) for _ in range(count)]


def test_walk_order_both_images():
    walk = Walk(4)
    places = visits_of(walk, (True, True), 9)
    assert [(a, i) for a, i, _ in places] == [(0, 0), (0, 1), (1, 0), (1, 1), (2, 0), (2, 1), (3, 0), (3, 1),
                                            (0, 0)]
    assert [done for _, _, done in places] == [False] * 7 + [True, False]


def test_walk_skips_invalid_image():
    for valid, image in (((True, False), 0), ((False, True), 1)):
        walk = Walk(3)
        places = visits_of(walk, valid, 4)
        assert places == [(0, image, False), (1, image, False), (2, image, True), (0, image, False)]


def test_walk_idle_without_valid_image():
    walk = Walk(3)
    assert walk.next_visit((False, False)) is None
    assert (walk.address, walk.image) == (0, 0)


def test_commit_during_pass_visits_from_the_walks_place():
    walk = Walk(4)
    assert visits_of(walk, (True, False), 2) == [(0, 0, False), (1, 0, False)]
    assert visits_of(walk, (True, True), 6) == [(1, 1, False), (2, 0, False), (2, 1, False), (3, 0, False),
                                              (3, 1, True), (0, 0, False)]


def test_commit_of_image_one_at_last_address():
    # A visit to the last address completes the pass when image 1 is not valid yet
    walk = Walk(2)
    assert visits_of(walk, (True, False), 2) == [(0, 0, False), (1, 0, True)]
    assert visits_of(walk, (True, True), 4) == [(0, 0, False), (0, 1, False), (1, 0, False), (1, 1, True)]


def test_first_commit_of_image_one():
    walk = Walk(3)
    assert walk.next_visit((False, True)) == (0, 1, False)
    assert walk.next_visit((True, True)) == (1, 0, False)


def test_pass_counts_and_repairs():
    rng = random.Random(11)
    memory = Memory(dict_addr_width=4)
    images = [[[rng.getrandbits(72) for _ in range(16)] for _ in range(PARTS)] for _ in range(2)]
    memory.load(0, images[0])
    memory.load(1, images[1])
    memory.data[0][2][1][5] ^= 1 << 9
    memory.data[1][0][0][15] ^= (1 << 1) | (1 << 2)
    for lane in range(LANES):
        memory.data[1][lane][2][3] ^= (1 << 0) | (1 << 79)
    scrubber = Scrubber(memory, valid=(True, True))
    results = scrubber.run_pass()
    assert len(results) == 32 and results[-1].completes
    assert [(r.address, r.image) for r in results][:3] == [(0, 0), (0, 1), (1, 0)]
    assert scrubber.counters == {SCRUB_WRITTEN: 2, SCRUB_PERSIST: 0, SCRUB_UNCORR: 1, SCRUB_PASSES: 1}
    assert [(e.kind, e.image, e.address) for e in scrubber.events] == [
        (ecc.UNCORRECTABLE, 1, 3), (ecc.CORRECTED, 0, 5), (ecc.CORRECTED, 1, 15)]
    assert memory.data[0][2][1][5] == ecc.encode(images[0][1][5])
    assert memory.data[1][0][0][15] == ecc.encode(images[1][0][15])

    # A second pass finds only the partition that no lane can decode
    scrubber.events = []
    scrubber.run_pass()
    assert scrubber.counters[SCRUB_PASSES] == 2 and scrubber.counters[SCRUB_UNCORR] == 2
    assert [e.kind for e in scrubber.events] == [ecc.UNCORRECTABLE]


def test_pass_over_one_image():
    memory = Memory(dict_addr_width=3)
    memory.load(1, [[0] * 8 for _ in range(PARTS)])
    scrubber = Scrubber(memory, valid=(False, True))
    results = scrubber.run_pass()
    assert [(r.address, r.image) for r in results] == [(a, 1) for a in range(8)]
    assert scrubber.counters[SCRUB_PASSES] == 1
    assert Scrubber(memory).run_pass() == []
