"""Self-tests of the dictionary code."""

import itertools
import os
import random
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tjw_ecc  # noqa: E402
from tjw_ecc import (  # noqa: E402
    CLEAN, CODE_BITS, COLUMNS, CORRECTED, DATA_BITS, DATA_MASK, UNCORRECTABLE, decode, encode,
    inject)

DOC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc", "ecc_columns.rst")

rng = random.Random(0x5ECDED)
WORDS = [0, DATA_MASK, 1, 1 << 71, 0x5A5A5A5A5A5A5A5A5A] + [rng.getrandbits(DATA_BITS) for _ in range(4)]


def test_columns_match_the_table():
    table = {}
    with open(DOC) as text:
        for line in text:
            if re.match(r"^\d+\s+0x", line):
                fields = line.split()
                for index in range(0, len(fields), 2):
                    table[int(fields[index])] = int(fields[index + 1], 16)
    assert table == dict(enumerate(tjw_ecc.DATA_COLUMNS))


def test_column_weights():
    assert len(COLUMNS) == CODE_BITS and len(set(COLUMNS)) == CODE_BITS
    assert all(bin(column).count("1") in (3, 5) for column in COLUMNS[:DATA_BITS])
    assert all(bin(column).count("1") == 1 for column in COLUMNS[DATA_BITS:])
    for check in range(8):
        assert sum(1 for column in COLUMNS[:DATA_BITS] if column >> check & 1) == 31


def test_worked_example():
    assert encode(1) == 0x07 << 72 | 1
    stored = inject(encode(1), 0, 75, True)
    kind, syndrome, data, _ = decode(stored)
    assert (kind, syndrome, data) == (UNCORRECTABLE, 0x0F, 0)


def test_clean_words():
    for word in WORDS:
        assert decode(encode(word)) == (CLEAN, 0, word, encode(word))


def test_every_single_error_corrects():
    for word in WORDS:
        codeword = encode(word)
        for position in range(CODE_BITS):
            kind, syndrome, data, fixed = decode(inject(codeword, position))
            assert (kind, syndrome, data, fixed) == (CORRECTED, COLUMNS[position], word, codeword)


def test_every_double_error_is_uncorrectable():
    pairs = list(itertools.combinations(range(CODE_BITS), 2))
    assert len(pairs) == 3160
    for word in WORDS[:3]:
        codeword = encode(word)
        for first, second in pairs:
            stored = inject(codeword, first, second, True)
            kind, syndrome, data, fixed = decode(stored)
            assert kind == UNCORRECTABLE and data == 0 and fixed == stored
            assert syndrome == COLUMNS[first] ^ COLUMNS[second]
            assert bin(syndrome).count("1") % 2 == 0


def test_inject_rules():
    codeword = encode(WORDS[5])
    assert inject(codeword, 80) == codeword
    assert inject(codeword, 127, 3, True) == codeword ^ 1 << 3
    assert inject(codeword, 9, 9, True) == codeword
    assert inject(codeword, 9, 10, False) == codeword ^ 1 << 9
