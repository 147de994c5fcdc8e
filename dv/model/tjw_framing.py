"""HTTP/1.1 request framing of one flow, byte by byte."""

from typing import NamedTuple, Optional

# Sections
SEP = 0
DROP = 1
LINE = 2
URI = 3
QUERY = 4
HDR = 5
BODY = 6
HOST = 7

# Verdict flags set by the framer
TRUNCATED = 1 << 0
ABORTED = 1 << 1
EXPIRED = 1 << 2
MALFORMED_LINE = 1 << 3
MALFORMED_CHUNK = 1 << 4
MALFORMED_LENGTH = 1 << 5
DICT_ERROR = 1 << 6
SATURATED = 1 << 7
NO_DICT = 1 << 8
ENCODED = 1 << 9
EARLY = 1 << 10
VHOST_MISMATCH = 1 << 11
HOST_DUPLICATE = 1 << 12
VHOST_ABSENT = 1 << 13

MAX_LINE = 8192
MAX_SIZE = (1 << 32) - 1
CR = 0x0D
LF = 0x0A
SP = 0x20
HTAB = 0x09
QMARK = 0x3F
SEMICOLON = 0x3B
COLON = 0x3A

FORM_TYPE = b"application/x-www-form-urlencoded"
HEX_DIGITS = b"0123456789abcdefABCDEF"

# Framer states
IDLE = 0
METHOD = 1
TARGET = 2
TARGET_QUERY = 3
VERSION = 4
HEADER = 5
BODY_LENGTH = 6
CHUNK_SIZE = 7
CHUNK_EXTENSION = 8
CHUNK_DATA = 9
CHUNK_END = 10
CHUNK_END_CR = 11
TRAILER = 12
DISCARD = 13

REQUEST_LINE_STATES = (METHOD, TARGET, TARGET_QUERY, VERSION)


class FByte(NamedTuple):
    value: int
    section: int
    plus: bool
    image: int
    no_dict: bool


class FEnd(NamedTuple):
    reqnum: int
    image: int
    flags: int


class FlowFramer:
    def __init__(self):
        self.discarded = 0
        self.starts = 0
        self.vhost_enable = False
        self.reset()

    def reset(self):
        """Start the flow fresh, as after an open (discarded and starts are kept)."""
        self.state = IDLE
        self.next_reqnum = 0
        self.in_request = False
        self.muted = False
        self.reqnum = 0
        self.image = 0
        self.no_dict = True
        self._new_line()
        self._clear_request()

    def _new_line(self):
        self.line_length = 0
        self.line = bytearray()
        self.line_blank = True
        self.line_colon = False
        self.host_value = False

    def _clear_request(self):
        self.length_seen = False
        self.length_value = 0
        self.length_bad = False
        self.encoding_seen = False
        self.encoding_chunked = False
        self.form = False
        self.remaining = 0
        self.chunk_digits = 0
        self.chunk_bad = False
        self.host_lines = 0

    @property
    def holding(self):
        """Image held by the open request, or None."""
        if self.in_request and not self.muted and not self.no_dict:
            return self.image
        return None

    @property
    def open_request(self):
        return self.in_request and not self.muted

    @property
    def host_duplicate(self):
        """The open request has had a second Host field line so far."""
        return self.host_lines > 1

    # Request start and end

    def _start(self, active_image):
        self.in_request = True
        self.muted = False
        self.starts += 1
        self.reqnum = self.next_reqnum
        self.next_reqnum = (self.next_reqnum + 1) & 0xFFFF
        self.no_dict = active_image is None
        self.image = 0 if self.no_dict else active_image
        self._new_line()
        self._clear_request()
        self.state = METHOD

    def _end_flags(self, flags):
        if self.no_dict:
            flags |= NO_DICT
        if self.host_duplicate:
            flags |= HOST_DUPLICATE
        return FEnd(self.reqnum, self.image, flags)

    def _cut(self, items, flags):
        """End the request early and mute the rest of it."""
        if not self.muted:
            items.append(self._end_flags(flags))
            self.muted = True

    def _finish(self, items):
        if not self.muted:
            items.append(self._end_flags(0))
        self.in_request = False
        self.muted = False
        self.state = IDLE

    def _discard(self, items, flags):
        if not self.muted:
            items.append(self._end_flags(flags))
        self.in_request = False
        self.muted = False
        self.state = DISCARD

    def _emit(self, items, value, section, plus=False):
        if self.muted:
            self.discarded += 1
        else:
            items.append(FByte(value, section, plus, self.image, self.no_dict))

    # Header interpretation

    def _header_line(self):
        line = bytes(self.line)
        colon = line.find(b":")
        if colon < 0:
            return
        name = line[:colon].lower()
        value = line[colon + 1:].strip(b" \t\r")
        if name == b"content-length":
            if value and value.isdigit() and int(value) <= MAX_SIZE:
                number = int(value)
                if self.length_seen and number != self.length_value:
                    self.length_bad = True
                self.length_seen = True
                self.length_value = number
            else:
                self.length_bad = True
        elif name == b"transfer-encoding":
            last = value.split(b",")[-1].replace(b" ", b"").replace(b"\t", b"")
            self.encoding_seen = True
            self.encoding_chunked = last.lower() == b"chunked"
        elif name == b"content-type":
            media = value.split(b";")[0].replace(b" ", b"").replace(b"\t", b"")
            self.form = media.lower() == FORM_TYPE

    # The name is known at the first colon, so a Host value is tagged from the next byte on.
    # A Host line whose colon falls in a muted part was never a field of the request.
    def _field_name(self):
        self.line_colon = True
        if self.vhost_enable and not self.muted and bytes(self.line).lower() == b"host":
            self.host_value = True
            self.host_lines += 1

    def _headers_done(self, items):
        if self.encoding_seen:
            if self.encoding_chunked:
                self._enter_chunk_size()
            else:
                self._discard(items, MALFORMED_LENGTH)
        elif self.length_bad:
            self._discard(items, MALFORMED_LENGTH)
        elif self.length_seen and self.length_value > 0:
            self.remaining = self.length_value
            self.state = BODY_LENGTH
        else:
            self._finish(items)

    def _enter_chunk_size(self):
        self.state = CHUNK_SIZE
        self._new_line()
        self.chunk_digits = 0
        self.chunk_bad = False
        self.remaining = 0

    # Line length limit

    def _line_byte(self, items):
        self.line_length += 1
        if self.line_length > MAX_LINE:
            self._cut(items, MALFORMED_LINE)

    # Byte step

    def _step(self, items, value, active_image):
        state = self.state

        if state == DISCARD:
            self.discarded += 1
            return

        if state == IDLE:
            if value == CR or value == LF:
                return
            self._start(active_image)
            state = METHOD

        if state in REQUEST_LINE_STATES:
            if value == LF:
                self._emit(items, value, SEP)
                self.state = HEADER
                self._new_line()
                return
            self._line_byte(items)
            if value == CR:
                self._emit(items, value, SEP)
            elif value == SP:
                self._emit(items, value, SEP)
                if state == METHOD:
                    self.state = TARGET
                elif state != VERSION:
                    self.state = VERSION
            elif state == METHOD or state == VERSION:
                self._emit(items, value, LINE)
            elif state == TARGET:
                if value == QMARK:
                    self._emit(items, value, SEP)
                    self.state = TARGET_QUERY
                else:
                    self._emit(items, value, URI)
            else:
                self._emit(items, value, QUERY, True)
            return

        if state == HEADER or state == TRAILER:
            if value == LF:
                self._emit(items, value, SEP)
                blank = self.line_blank
                if state == HEADER and not blank:
                    self._header_line()
                self._new_line()
                if blank and state == HEADER:
                    self._headers_done(items)
                elif blank:
                    self._finish(items)
                return
            self._line_byte(items)
            if value == CR:
                self._emit(items, value, SEP)
            else:
                self.line_blank = False
                self._emit(items, value, HOST if self.host_value else HDR)
                if state == HEADER and value == COLON and not self.line_colon:
                    self._field_name()
            if state == HEADER:
                self.line.append(value)
            return

        if state == BODY_LENGTH:
            self._emit(items, value, BODY, self.form)
            self.remaining -= 1
            if self.remaining == 0:
                self._finish(items)
            return

        if state == CHUNK_SIZE or state == CHUNK_EXTENSION:
            if value == LF:
                self._emit(items, value, DROP)
                if self.chunk_bad or self.chunk_digits == 0:
                    self._discard(items, MALFORMED_CHUNK)
                elif self.remaining == 0:
                    self.state = TRAILER
                    self._new_line()
                else:
                    self.state = CHUNK_DATA
                return
            self._line_byte(items)
            self._emit(items, value, DROP)
            if state == CHUNK_SIZE:
                if value in HEX_DIGITS:
                    self.chunk_digits += 1
                    if not self.chunk_bad:
                        self.remaining = self.remaining * 16 + int(chr(value), 16)
                        if self.remaining > MAX_SIZE:
                            self.chunk_bad = True
                elif self.chunk_digits == 0:
                    self.chunk_bad = True
                    self.state = CHUNK_EXTENSION
                elif value in (SP, HTAB, CR, SEMICOLON):
                    self.state = CHUNK_EXTENSION
                else:
                    self.chunk_bad = True
                    self.state = CHUNK_EXTENSION
            return

        if state == CHUNK_DATA:
            self._emit(items, value, BODY, self.form)
            self.remaining -= 1
            if self.remaining == 0:
                self.state = CHUNK_END
            return

        if state == CHUNK_END or state == CHUNK_END_CR:
            if value == LF:
                self._emit(items, value, DROP)
                self._enter_chunk_size()
            elif value == CR and state == CHUNK_END:
                self._emit(items, value, DROP)
                self.state = CHUNK_END_CR
            else:
                self._discard(items, MALFORMED_CHUNK)
                self.discarded += 1
            return

        raise AssertionError(f"bad framer state {state}")

    def _bulk_body(self, items, data, position, end):
        """Emit a run of body bytes at once; returns the new position."""
        count = min(self.remaining, end - position)
        if self.muted:
            self.discarded += count
        else:
            plus = self.form
            image = self.image
            no_dict = self.no_dict
            items.extend(FByte(value, BODY, plus, image, no_dict)
                         for value in data[position:position + count])
        self.remaining -= count
        return position + count

    # Beats

    def feed(self, data, active_image, close=False, abort=False, vhost_enable=False):
        self.vhost_enable = vhost_enable
        items = []
        data = bytes(data)
        position = 0
        end = len(data)
        while position < end:
            state = self.state
            if state == DISCARD:
                self.discarded += end - position
                break
            if state == BODY_LENGTH:
                position = self._bulk_body(items, data, position, end)
                if self.remaining == 0:
                    self._finish(items)
                continue
            if state == CHUNK_DATA:
                position = self._bulk_body(items, data, position, end)
                if self.remaining == 0:
                    self.state = CHUNK_END
                continue
            self._step(items, data[position], active_image)
            position += 1
        if close or abort:
            if self.in_request and not self.muted:
                flags = TRUNCATED | (ABORTED if abort else 0)
                items.append(self._end_flags(flags))
            self.reset()
        return items

    def expire(self, active_image):
        items = []
        if self.in_request and not self.muted and not self.no_dict \
                and self.image != active_image:
            self._cut(items, TRUNCATED | EXPIRED)
        return items
