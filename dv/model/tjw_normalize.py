"""Decoding of one run of a request's bytes."""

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
PERCENT = 0x25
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


# Streaming form, for the model and the unit testbenches

class PercentStage:
    """One level of percent-decoding that holds only an escape that is not yet complete."""

    def __init__(self):
        self.held = bytearray()
        self.decoded = False

    def push(self, value, out):
        held = self.held
        held.append(value)
        while held:
            if held[0] != PERCENT:
                out.append(held.pop(0))
                continue
            if len(held) >= 2 and held[1] not in HEX_DIGITS or \
                    len(held) >= 3 and held[2] not in HEX_DIGITS:
                out.append(held.pop(0))
                continue
            if len(held) == 3:
                out.append(int(bytes(held[1:]), 16))
                held.clear()
                self.decoded = True
            return

    def finish(self, out):
        out += self.held
        self.held.clear()


def step3_undecided(data, overlong, entity):
    """True while bytes yet to come in the run could change what starts at data[0]."""
    size = len(data)
    lead = data[0]
    if overlong:
        if lead in (0xC0, 0xC1):
            return size < 2
        if lead == 0xE0:
            return size < 2 or size < 3 and data[1] in (0x80, 0x81)
        if lead == 0xF0:
            return size < 2 or size < 3 and data[1] == 0x80 or \
                size < 4 and data[1] == 0x80 and data[2] in (0x80, 0x81)
    if not entity or lead != AMPERSAND:
        return False
    if size < 2:
        return True
    if data[1] != HASH:
        return any(len(name) > size and name.startswith(bytes(data)) for name in NAMED_ENTITIES)

    # Numeric: open while the digit run reaches the end and can still decode
    start = 2
    if size > 2 and data[2] in b"xX":
        start = 3
    digits, limit, base = (HEX_DIGITS, HEX_DIGITS_MAX, 16) if start == 3 else \
        (DECIMAL_DIGITS, DECIMAL_DIGITS_MAX, 10)
    if size == start:
        return True
    if any(value not in digits for value in data[start:]):
        return False
    return size - start <= limit and int(bytes(data[start:]), base) <= 0xFF


class Step3Stage:
    """The overlong and entity pass, holding a sequence whose outcome is still open."""

    def __init__(self, overlong, entity):
        self.overlong = overlong
        self.entity = entity
        self.held = bytearray()
        self.decoded = False

    def push(self, value, out):
        self.held.append(value)
        self._drain(out, False)

    def finish(self, out):
        self._drain(out, True)

    def _drain(self, out, final):
        held = self.held
        while held:
            if not final and step3_undecided(held, self.overlong, self.entity):
                return
            found = None
            if self.overlong:
                found = overlong_at(held, 0)
            if found is None and self.entity:
                found = entity_at(held, 0)
            if found is None:
                out.append(held.pop(0))
                continue
            value, length = found
            out.append(value)
            del held[:length]
            self.decoded = True


class RunDecoder:
    """normalize_run on a run that arrives byte by byte. A byte leaves as soon as nothing
    later in the run can change it."""

    def __init__(self, norm_ctrl, plus=False):
        self.plus = plus
        self.level1 = PercentStage()
        self.level2 = PercentStage() if norm_ctrl & NORM_PCT_NESTED else None
        self.step3 = Step3Stage(bool(norm_ctrl & NORM_UTF8_OVERLONG), bool(norm_ctrl & NORM_HTML_ENTITY))

    @property
    def encoded(self):
        return bool(self.level2 and self.level2.decoded) or self.step3.decoded

    def held(self):
        """Bytes not yet out, oldest first, each stage's in its own terms."""
        stages = [self.step3, self.level2, self.level1]
        return b"".join(bytes(stage.held) for stage in stages if stage)

    def push(self, value):
        if self.plus and value == PLUS:
            value = SPACE
        return self._pass(lambda stage, out: stage.push(value, out), first=True)

    def finish(self):
        return self._pass(lambda stage, out: stage.finish(out), first=False)

    def _pass(self, action, first):
        data = bytearray()
        action(self.level1, data)
        if self.level2:
            level2 = bytearray()
            for value in data:
                self.level2.push(value, level2)
            # A held escape %X with X other than 3, 4 or 6 can only give a byte that is
            # no hex digit, so what the second level holds is settled and leaves now
            held = self.level1.held
            if first and self.level2.held and len(held) == 2 and held[1] not in b"346":
                level2 += self.level2.held
                self.level2.held.clear()
            if not first:
                self.level2.finish(level2)
            data = level2
        out = bytearray()
        for value in data:
            self.step3.push(value, out)
        if not first:
            self.step3.finish(out)
        return fold(out)
