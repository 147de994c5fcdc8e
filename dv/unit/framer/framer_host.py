"""Host field lines of a flow's framed items, for the framer's own testbench."""

from typing import NamedTuple

from tjw_framing import HDR, FByte, FEnd

HOST = 7
CR = 0x0D
LF = 0x0A
COLON = 0x3A

# Where the tagger is in a request
REQUEST_LINE = 0
HEADER = 1
AFTER = 2


class HostEnd(NamedTuple):
    """Request end with HOST_DUPLICATE. The kind keeps it unequal to an end without."""
    reqnum: int
    image: int
    flags: int
    kind: str = "end, HOST_DUPLICATE"


class HostCheck(NamedTuple):
    """Check marker with HOST_DUPLICATE."""
    reqnum: int
    image: int
    flags: int
    kind: str = "check, HOST_DUPLICATE"


class HostTagger:
    """Turns one flow's framed items into what the framer gives with Host lines.

    The items are bytes that belong to a request and its markers, in stream
    order, as the framing model gives them: muted and discarded bytes are
    already gone. A request starts at the first byte after an end. Its header
    block is the lines between the request line and the first blank line.
    In a header line whose name before the first colon is ``host`` in any
    case, the bytes after that colon become HOST when ENABLE is set, CR and
    LF excepted. A Host line counts from its colon if ENABLE is set for its
    beat, and a marker after the second counted one of its request carries
    HOST_DUPLICATE.
    """

    def __init__(self):
        self.in_request = False
        self.where = REQUEST_LINE
        self.line = bytearray()
        self.colon = False
        self.blank = True
        self.host_line = False
        self.hosts = 0

    def _byte(self, item, enabled):
        if not self.in_request:
            self.in_request = True
            self.where = REQUEST_LINE
            self.hosts = 0
            self._new_line()
        value = item.value
        if self.where == REQUEST_LINE:
            if value == LF:
                self.where = HEADER
                self._new_line()
            return item
        if self.where != HEADER:
            return item
        if value == LF:
            if self.blank:
                self.where = AFTER
            self._new_line()
            return item
        if value != CR:
            self.blank = False
        if self.colon:
            if self.host_line and value != CR and enabled:
                assert item.section in (HDR, HOST), item
                return item._replace(section=HOST)
            return item
        if value == COLON:
            self.colon = True
            if bytes(self.line).lower() == b"host":
                self.host_line = True
                if enabled:
                    self.hosts = min(2, self.hosts + 1)
        else:
            self.line.append(value)
        return item

    def _new_line(self):
        self.line = bytearray()
        self.colon = False
        self.blank = True
        self.host_line = False

    def feed(self, items, enabled):
        """Items of one beat (or one expire), tagged; markers of a duplicate request widened."""
        result = []
        for item in items:
            if isinstance(item, FByte):
                result.append(self._byte(item, enabled))
                continue
            duplicate = self.hosts >= 2
            if isinstance(item, FEnd):
                self.in_request = False
                result.append(HostEnd(*item[:3]) if duplicate else item)
            else:
                result.append(HostCheck(*item[:3]) if duplicate else item)
        return result
