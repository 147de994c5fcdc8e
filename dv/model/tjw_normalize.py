"""Decoding of one run: plus-to-space, percent levels, overlong UTF-8, HTML entities, case."""

import urllib.parse

# NORM_CTRL bits
NORM_PCT_NESTED = 1
NORM_UTF8_OVERLONG = 2
NORM_HTML_ENTITY = 4
NORM_ALL = NORM_PCT_NESTED | NORM_UTF8_OVERLONG | NORM_HTML_ENTITY

NAMED_ENTITIES = {b"&lt;": 0x3C, b"&gt;": 0x3E, b"&amp;": 0x26, b"&quot;": 0x22, b"&apos;": 0x27}
DECIMAL_DIGITS = frozenset(b"0123456789")
HEX_DIGITS = frozenset(b"0123456789abcdefABCDEF")
DECIMAL_DIGITS_MAX = 7
HEX_DIGITS_MAX = 6
ENTITY_MAX = 10

AMPERSAND = 0x26
HASH = 0x23
SEMICOLON = 0x3B
PLUS = 0x2B
SPACE = 0x20


def percent_decode(run, nested):
    """unquote_to_bytes once, or twice when nested; True when the second level decoded anything."""
    once = urllib.parse.unquote_to_bytes(bytes(run))
    if not nested:
        return once, False
    twice = urllib.parse.unquote_to_bytes(once)

    # Every decoded escape takes two bytes off
    return twice, len(twice) < len(once)


def _continuation(value):
    return 0x80 <= value <= 0xBF


def overlong_at(data, position):
    """(byte, length) of an overlong encoding of a code point below 0x80 at position, or None."""
    size = len(data)
    lead = data[position]
    if lead in (0xC0, 0xC1):
        if position + 1 < size and _continuation(data[position + 1]):
            return (lead & 0x1F) << 6 | data[position + 1] & 0x3F, 2
    elif lead == 0xE0:
        if position + 2 < size and data[position + 1] in (0x80, 0x81) \
                and _continuation(data[position + 2]):
            return (data[position + 1] & 0x3F) << 6 | data[position + 2] & 0x3F, 3
    elif lead == 0xF0:
        if position + 3 < size and data[position + 1] == 0x80 and data[position + 2] in (0x80, 0x81) \
                and _continuation(data[position + 3]):
            return (data[position + 2] & 0x3F) << 6 | data[position + 3] & 0x3F, 4
    return None


def entity_at(data, position):
    """(byte, length) of a decodable HTML entity at position, or None."""
    if data[position] != AMPERSAND:
        return None
    for name, value in NAMED_ENTITIES.items():
        if data.startswith(name, position):
            return value, len(name)
    size = len(data)
    if position + 1 >= size or data[position + 1] != HASH:
        return None

    # Numeric reference: the digit run stops at the first non-digit or the run's end
    start = position + 2
    hexadecimal = start < size and data[start] in b"xX"
    if hexadecimal:
        start += 1
    digits, limit, base = (HEX_DIGITS, HEX_DIGITS_MAX, 16) if hexadecimal else \
        (DECIMAL_DIGITS, DECIMAL_DIGITS_MAX, 10)
    end = start
    while end < size and data[end] in digits:
        end += 1
    if not 1 <= end - start <= limit:
        return None
    value = int(bytes(data[start:end]), base)
    if value > 0xFF:
        return None
    if end < size and data[end] == SEMICOLON:
        end += 1
    return value, end - position


def decode_step3(data, overlong, entity):
    """One left-to-right pass of the overlong and entity rules; True when anything was decoded."""
    data = bytes(data)
    out = bytearray()
    decoded = False
    position = 0
    while position < len(data):
        found = None
        if overlong:
            found = overlong_at(data, position)
        if found is None and entity:
            found = entity_at(data, position)
        if found is None:
            out.append(data[position])
            position += 1
            continue

        # The produced byte is never looked at again
        value, length = found
        out.append(value)
        position += length
        decoded = True
    return bytes(out), decoded


def plus_to_space(data):
    return bytes(data).replace(b"+", b" ")


def fold(data):
    return bytes(value | 0x20 if 0x41 <= value <= 0x5A else value for value in data)


def normalize_run(raw, plus, norm_ctrl):
    """Steps 1 to 4 on the bytes of one run; returns the bytes and ENCODED."""
    data = plus_to_space(raw) if plus else bytes(raw)
    data, nested = percent_decode(data, bool(norm_ctrl & NORM_PCT_NESTED))
    data, decoded = decode_step3(data, bool(norm_ctrl & NORM_UTF8_OVERLONG),
                                 bool(norm_ctrl & NORM_HTML_ENTITY))
    return fold(data), nested or decoded
