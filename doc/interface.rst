Tejat-WAF interface specification
=================================

Tejat-WAF classifies HTTP/1.1 requests found in reassembled TCP payload.
Payload arrives on ``s_axis_seg`` as segments of up to 4,096 interleaved
flows, 32 bytes per cycle. The block frames each flow into requests, decodes
and tokenizes every request, hashes each token, looks the token up in a
Bloom-filter dictionary and adds its weight to eight class scores. When a
request ends, one 384-bit verdict leaves on ``m_axis_verdict``. Software can
also ask for an early verdict on a long request, sent at a segment end as
soon as the request scores as an enabled attack class. A dictionary image
can also hold term bigrams, pairs of neighbouring tokens that are scored like
single tokens, and up to 16 dictionaries, one per virtual host, chosen per
request by a flow binding or by the previous request's ``Host`` header.
Flows may also carry HTTP/2, whose frames and HPACK-compressed header blocks
are decoded into the same request text. Software loads dictionaries through ``s_axi_dict`` and drives registers and counters
through ``s_axil``.

This page is everything that can be seen at the ports and registers. A
testbench and a reference model can be written from it alone. The scoring
scheme is the quantized TF-IDF classifier of Ulmer et al., "Massively
parallel acceleration of a document-similarity classifier to detect web
attacks" (J. Parallel Distrib. Comput. 71, 2011), section 5.

Parameters
----------

=================== ========= =========== ====================================
Parameter           Full size Layout size Meaning
=================== ========= =========== ====================================
``FLOW_ID_WIDTH``   12        8           Flow ID bits (4,096 or 256 flows)
``DICT_ADDR_WIDTH`` 11        9           Words per dictionary partition, log2
``LANES``           8         8           Lookup lanes
``DICT_ID_WIDTH``   4         4           AXI ID bits on ``s_axi_dict``
``STREAM_CONTEXTS`` 1024      64          HTTP/2 stream contexts
``POOL_WIDTH``      19        15          HPACK table pool bytes, log2
=================== ========= =========== ====================================

Clock and reset
---------------

There is one clock, ``clk`` (384 MHz), and one synchronous active-low reset,
``rst_n``. The block has a single clock domain, so a reset always resets the
whole block. Reset clears every register, counter, pending commit, release
sweep, image valid bit, reference count and pending flow binding, and closes
every flow, all at
the first rising edge of ``clk`` with ``rst_n`` low. The codebooks are
registers and are cleared too. The partition words in the lookup memories
are not cleared, but after reset no image is valid, so no word is read
before it is written again, and an image is loaded in full (words and
codebook) before it is committed. While ``rst_n`` is low every ready output
(``s_axis_seg_tready``, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axi_dict_awready``, ``s_axi_dict_wready``) and every
valid output (``m_axis_verdict_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid``,
``s_axi_dict_bvalid``) is low, from the first cycle of reset on. A transfer may be offered in the first cycle after
``rst_n`` rises and is accepted as in any other cycle.

Ports
-----

================================ ====== =============== ==============================================
Port                             Dir    Width           Meaning
================================ ====== =============== ==============================================
``clk``                          in     1               Clock
``rst_n``                        in     1               Synchronous reset, active low
``s_axis_seg_tvalid/tready``     in/out 1               Payload handshake
``s_axis_seg_tdata``             in     256             Payload, byte 0 in bits 7:0
``s_axis_seg_tkeep``             in     32              Byte valid; bytes with a clear bit are skipped
``s_axis_seg_tuser``             in     FLOW_ID_WIDTH+5 Flow ID and segment flags, see below
``m_axis_verdict_tvalid/tready`` out/in 1               Verdict handshake
``m_axis_verdict_tdata``         out    384             One verdict record per beat
``s_axil_*``                     --     32-bit data     AXI4-Lite slave, 12-bit address
``s_axi_dict_*``                 --     64-bit data     AXI4 write-only slave, 18-bit address
``irq``                          out    1               Level interrupt
================================ ====== =============== ==============================================

``s_axil`` has the signals ``awvalid``, ``awready``, ``awaddr``, ``awprot``,
``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``, ``rvalid``,
``rready``, ``rdata`` and ``rresp``. ``s_axi_dict`` has ``awvalid``,
``awready``, ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``wlast``, ``bvalid``,
``bready``, ``bid`` and ``bresp``. Both follow the AXI rules: address and
data channels are independent, and a response is held until it is accepted.

Payload segments
----------------

A segment is a run of beats of one flow, from a beat with ``first`` to a beat
with ``last`` (one beat may carry both). There is no ``tlast``. Segments of
different flows may be interleaved only at segment boundaries, and segments
of one flow arrive in order.

========== ========= ====================================================
tuser bits Field     Meaning
========== ========= ====================================================
FW-1:0     ``flow``  Flow ID (FW is ``FLOW_ID_WIDTH``)
FW         ``first`` First beat of a segment
FW+1       ``last``  Last beat of a segment
FW+2       ``open``  The flow starts with this segment (first beat only)
FW+3       ``close`` The flow ends after this beat (last beat only)
FW+4       ``abort`` The flow is aborted after this beat (last beat only)
========== ========= ====================================================

Bytes whose ``tkeep`` bit is clear are skipped, whatever the pattern. A beat
may have no valid byte at all, which is how an empty close is sent.
``close`` and ``abort`` are acted on only on a beat with ``last``, and
elsewhere ignored. When both are set, the flow is aborted.

A flow is open from its first segment (with or without ``open``) until a
close or abort. The first segment of a flow that is not open is an implicit
open and is counted. After an open, explicit or implicit, the flow starts
fresh: request numbering restarts at 0 and no state of an earlier life of
the flow is used. An ``open`` on a flow that is already open acts as an
empty close segment followed by the new segment, so an open request of the
flow ends with TRUNCATED first.

Framing errors are repaired as follows, counted (``FRAMING_REPAIRS``) and
raise ``IRQ_FRAMING``.

=========================================== ===================================================
Error                                       Repair
=========================================== ===================================================
A beat without ``first`` when no segment is The beat starts a segment.
open
A beat of another flow inside a segment     The open segment ends (as if its last beat had
                                            ``last`` without close), the beat starts a segment.
``first`` inside an open segment            As above.
``open`` on a beat without ``first``        As above; the new segment opens its flow.
=========================================== ===================================================

HTTP framing
------------

Each flow's payload is parsed as a sequence of HTTP/1.1 requests. Every
byte that belongs to a request gets a section.

======= =============================================================================
Section Bytes
======= =============================================================================
LINE    The method and the protocol version on the request line
URI     The request target up to its first ``?``
QUERY   The request target after its first ``?``
HDR     Every header line and trailer line, name, colon and value, except HOST bytes
HOST    With ``VHOST_CTRL.ENABLE`` set, the bytes after the colon of a ``Host`` header
        line, up to its line ending (see Virtual hosts)
BODY    The body after de-chunking
SEP     Every SP on the request line, the first ``?`` of the target, and every CR
        and LF on the request line, header lines, trailer lines and the blank line
DROP    Chunk-size lines, the line ending after each chunk's data, and the last-chunk
        line, all bytes including CR and LF
======= =============================================================================

Lines. A line ends at LF. CR is SEP wherever it stands on the request line,
a header line, a trailer line or the blank line, so both CR LF and bare LF
endings are accepted and a stray CR is a separator. A line is blank when it
holds nothing but CR bytes before its LF. A line's length is its byte count
before the LF.

Between requests, CR and LF bytes are skipped and belong to no request. Any
other byte starts a request: it is the first byte of the request line.

Request line. The method runs to the first SP. The target runs from there
to the next SP or the end of the line, and the rest of the line is the
version. Every SP of the request line is SEP, and further SP bytes in the
version part are SEP too. The first ``?`` of the target is SEP and separates
URI from QUERY.

Headers. Header lines follow the request line up to the blank line. A
header's name is the bytes before the line's first colon, matched
case-insensitively and exactly (no white space). Its value is the bytes
after the colon with leading and trailing SP, HTAB and CR removed. Three
names are interpreted:

- ``Content-Length``: the value must be one or more decimal digits with a
  value of at most 2^32 - 1. A non-conforming value, or two lines with
  different values, make the length bad.
- ``Transfer-Encoding``: the value is a comma-separated list of codings. The
  last coding of the last such line, with SP and HTAB removed, decides:
  ``chunked`` (any case) gives a chunked body, anything else (including an
  empty last element) makes the length bad.
- ``Content-Type``: the media type of the last such line, which is the value
  up to its first ``;`` with SP and HTAB removed, is compared
  case-insensitively with ``application/x-www-form-urlencoded``. A match makes
  the body a form body.

The body length is judged once, at the blank line. With a
``Transfer-Encoding`` line, the body is chunked when the last coding is
chunked, whatever the ``Content-Length`` lines say, and otherwise the request
is MALFORMED_LENGTH. Without one, a bad length gives MALFORMED_LENGTH, a
``Content-Length`` of N > 0 gives a body of exactly N bytes, and otherwise
there is no body. A request without a body ends after the LF of its blank
line. A ``Content-Length`` body ends after its last byte.

Chunked body. Each chunk starts with a chunk-size line: one or more hex
digits, optionally followed by SP, HTAB, CR or ``;`` and then anything up to
the LF. The size must be at most 2^32 - 1. A chunk of size N > 0 has N data
bytes (BODY), followed by a line ending (LF or CR LF), which is DROP. Size 0
is the last chunk. Trailer lines follow it (HDR, with CR and LF as SEP, names
not interpreted) up to a blank line (SEP), and the request ends after that
LF.

Errors end a request early, with a flag in its verdict.

=============================================== ============================== ==============================================
Case                                            Where the request ends         What follows
=============================================== ============================== ==============================================
A request line, header, chunk-size or trailer   Before the 8,193rd byte of     The rest of the request is muted. Framing goes
line longer than 8,192 bytes: MALFORMED_LINE    the line                       on as usual, the flow's next request is framed
                                                                               and classified normally.
Chunk-size line without a leading hex digit,    After the LF of that line      The flow is discarded until its next open.
with a byte other than SP, HTAB, CR, ``;`` or
LF after the digits, or with a size above
2^32 - 1: MALFORMED_CHUNK
A byte other than CR LF or LF after chunk data: Before that byte               The flow is discarded until its next open.
MALFORMED_CHUNK
Bad length (see above): MALFORMED_LENGTH        After the LF of the blank line The flow is discarded until its next open.
Close in mid-request: TRUNCATED                 After the close beat's bytes   The flow is closed.
Abort in mid-request: TRUNCATED and ABORTED     After the abort beat's bytes   The flow is closed.
Release sweep on a request that holds the       Where the sweep reaches it     The rest of the request is muted.
inactive image: TRUNCATED and EXPIRED           (between segments)
=============================================== ============================== ==============================================

A muted request has already had its verdict. Its remaining bytes are framed
so that the next request is found, but they are not classified, and it gets
no second verdict, not even at a close. A discarded flow's bytes are neither
framed nor classified until a segment that opens the flow (explicitly, or
implicitly after a close or abort). Muted and discarded bytes are counted in
``DISCARDED_BYTES``. A close or abort with no open request, or in a muted
request, gives no verdict. Several requests may end in one beat, and a beat
may hold the end of one request, a whole second one and the start of a
third.

Requests of a flow are numbered from 0 after each open, one per request in
order of their first byte, modulo 2^16.

Dictionary images
-----------------

There are two dictionary images, 0 and 1. Each has three partitions of
2^DICT_ADDR_WIDTH words of 72 bits, and a codebook of nine vectors of eight
8-bit levels. Every lane holds its own copy of both images, and every word is
stored with an error-correcting code (see Dictionary ECC and scrubbing). Vector 0 is idf and vector 1 + c is class c. Bit 8v + l of a
word is the Bloom-filter column of vector v at level l.

Each image has a valid bit, cleared by reset and set by a commit. At most one
image is active. At a request's first byte, the active image is sampled and
the request holds it, and its reference count is incremented. The count is
decremented when the request's verdict leaves on ``m_axis_verdict``. A
request that had an early verdict keeps its reference until its end has
passed through the block (see Early verdict). A
request that starts while no image is active holds none. It does no lookups,
scores zero and is flagged NO_DICT. Every token of a request is looked up in
the image the request holds, so a request never mixes images.

Dictionary address map
~~~~~~~~~~~~~~~~~~~~~~

``s_axi_dict`` addresses are byte addresses. Image i occupies
``0x20000 * i`` to ``0x20000 * i + 0x18057`` (``DICT_IMG0 = 0x00000``,
``DICT_IMG1 = 0x20000``). A dictionary image file is the byte content of
that range, so ``axi_write(DICT_IMG1, dict.img)`` loads it. A file in the
release 1.3 format ends at 0x18047, without the option words, and loads with
bigrams off (see Term bigrams). A file in the release 1.4 format ends at
0x1804F and loads with vhost 0 alone (see Virtual hosts).

=================== ==========================================================
Offset in the image Content
=================== ==========================================================
0x00000 + 0x8000 p  Partition p (0 to 2), word w in the 16 bytes at ``16 w``
+ 16 w + 0          Word bits 63:0
+ 16 w + 8          Word bits 71:64 in byte 0, bytes 1 to 7 ignored
0x18000 + 8 v       Codebook vector v (0 to 8), byte l is the value of level l
0x18048             Option word: bits 4:0 bigram section mask (LINE 0, URI 1,
                    QUERY 2, HDR 3, BODY 4), bits 15:8 bigram minimum length,
                    bits 63:16 ignored
0x18050             Second option word: bits 15:1 vhost mask (bit v for vhost
                    v), bit 0 reads as set, bits 63:16 ignored
=================== ==========================================================

The word index is the low DICT_ADDR_WIDTH bits of address bits 14:4, so at
layout size only the first 512 words of each partition exist. A word is
written to the lookup memories when its high half (offset 8) is written,
together with the low half most recently written, so the low half must be
written first (an incrementing burst over the image does this). The eight
check bits are computed on the write, and the same codeword is written into
every lane's copy, except where ``ECC_INJECT`` flips bits of it. A codebook
beat and the option words are written as they arrive.

Transfers. Bursts must be INCR with ``awsize`` 3 (8 bytes), start on an
8-byte boundary and stay inside one image range. A burst that breaks any of
these rules, or writes an image that may not be written, is dropped whole and
answered with SLVERR. Every beat must have ``wstrb`` 0xFF. A beat with any
other strobe, and every later beat of its burst, is dropped, and the burst
answers SLVERR. Earlier beats of that burst may have been written. Other
bursts answer OKAY. SLVERR bursts are counted in ``DICT_REFUSED`` and raise
``IRQ_DICT_REFUSED`` when their response is queued.

Acceptance. A write to image i is accepted while image i is not valid, or
while it is not active and its reference count is zero. Any other write is
refused: SLVERR, dropped, counted in ``DICT_REFUSED`` and raising
``IRQ_DICT_REFUSED``. Acceptance is judged when a burst's address is
accepted.

Commit. Writing ``DICT_COMMIT`` with image i starts a commit. The commit
takes effect once every burst that was answered before the register write
was accepted has been written into the lookup memories (bursts still in
flight at that moment may or may not be included). It then sets image i's
valid bit, makes i the active image and raises ``IRQ_COMMIT_DONE``. While a
commit is pending, ``STATUS.COMMIT_PENDING`` reads 1 and further commit
writes are ignored. A commit of the image that is already active changes
nothing but raises the interrupt. A request holds the image that is active
when its first byte is framed, which is a few cycles after the byte is
accepted on ``s_axis_seg`` and later under backpressure. So a request whose
first byte is accepted after ``DICT_ACTIVE`` first reads the new image holds
the new one. A request accepted earlier may hold either image, and the
verdict's image field tells which. Requests are framed in the order of
acceptance, so no request that holds the old image started after one that
holds the new image.

Release. A request that stays open holds its image forever, and its image
cannot be reloaded. Writing ``DICT_RELEASE`` starts a sweep over all open
flows. The sweep reaches each flow once, only between two of its segments.
A request that holds an image that is not active when the sweep reaches it
ends with TRUNCATED and EXPIRED and its remaining bytes are muted. Requests
that hold the active image, and flows with no open request, are untouched.
While the sweep runs, ``STATUS.RELEASE_BUSY`` reads 1. At its end
``IRQ_RELEASE_DONE`` is raised. A write to ``DICT_RELEASE`` during a sweep
is ignored. The sweep sends one expire step through the pipeline for every
open flow, whatever image its request holds, because only the framer knows
that. Each step takes one cycle in which a payload beat could have been
accepted, so a sweep over N open flows costs at most N input cycles
(``SLOW_INGRESS``), and it makes progress under full load.

Normalization
-------------

Within a request, the bytes that are not DROP form runs of one section. A
run ends at a change of section and at the request's end, whatever ends the
request: its last byte, a close, an abort, a reopen, a release sweep or a
line cut as MALFORMED_LINE. Each run is decoded on its own, in the four
steps below, and SEP bytes pass unchanged. ``NORM_CTRL`` turns on the
optional parts. It resets to 0, which gives one level of percent-decoding
and nothing of step 3.

1. In QUERY, and in a form BODY, ``+`` becomes SP.
2. Percent-decoding, bytewise: every ``%`` followed by two hex digits
   (either case) becomes the byte they give. This is exactly Python's
   ``urllib.parse.unquote_to_bytes`` applied to the run. With
   ``NORM_CTRL.PCT_NESTED`` set, it is applied twice, exactly
   ``unquote_to_bytes(unquote_to_bytes(run))``, so ``%2541`` gives ``A``
   while a third level of encoding keeps one level of escapes
   (``%252541`` gives ``%41``).
3. One pass from left to right over the result of step 2, which decodes
   two kinds of sequence. A byte produced in this step is never decoded
   again in it, so ``\xC0\xA6lt;`` gives ``&lt;``.

   - With ``NORM_CTRL.UTF8_OVERLONG`` set, an overlong UTF-8 form of a code
     point below 0x80 becomes that byte. The forms are 0xC0 or 0xC1
     followed by one byte of 0x80 to 0xBF, 0xE0 followed by 0x80 or 0x81
     and one byte of 0x80 to 0xBF, and 0xF0 0x80 followed by 0x80 or 0x81
     and one byte of 0x80 to 0xBF. The code point is made of the low bits
     as in UTF-8 (``\xC1\x81`` and ``\xE0\x81\x81`` give ``A``). Every other
     byte sequence is left as it is.
   - With ``NORM_CTRL.HTML_ENTITY`` set, HTML character references are
     decoded. The named references are ``&lt;``, ``&gt;``, ``&amp;``,
     ``&quot;`` and ``&apos;``, in lower case and with their semicolon. A
     numeric reference is ``&#`` followed by a run of decimal digits, or
     ``&#x`` or ``&#X`` followed by a run of hex digits (either case). Its
     digit run ends at the first byte that is not such a digit or at the
     run's end, and one ``;`` right after the digits belongs to the
     reference. A reference with 1 to 7 decimal digits, or 1 to 6 hex
     digits, whose value is below 256 becomes the byte of that value
     (``&#39;``, ``&#0000039`` and ``&#x27`` all give ``'``). A longer
     digit run, a value of 256 or more, or no digit at all leaves every
     byte of it as it is (``&#256;``, ``&#;``, ``&#x;``, ``&LT;``).

4. ASCII upper case (0x41 to 0x5A) is folded to lower case, last, so
   ``&#65;`` gives ``a`` and ``%2541`` with PCT_NESTED gives ``a``.

The steps apply to a run as it ends, whatever ends it. A sequence that the
run's end cuts short is decoded as far as the rules allow, and its other
bytes stay literal: ``%25%34`` at the end of a run gives ``%4`` with
PCT_NESTED, ``&#65`` gives ``a`` with HTML_ENTITY, and ``&#x``, ``&am`` or
``\xE0\x81`` stay as they are. Because DROP bytes are removed first, an
escape, an entity or a token split by chunk framing joins up again.
Sequences split across beats and segments of a flow decode as if the bytes
were contiguous, whatever other flows send in between.

A request is flagged ENCODED when a second-level escape, an overlong
sequence or a character reference was decoded anywhere in it.

Decoding only removes bytes, but a sequence cut by a segment end is carried
into the flow's next segment, so a segment can leave the normalizer with
up to 17 bytes more than it brought, and one beat more. In a cycle in which
that leaves more than two beats to send, the normalizer holds its input
for a cycle. These cycles are a full-rate exception, counted in
``SLOW_NORMALIZER``.

Changing the setting. Like every configuration write, a write to
``NORM_CTRL`` takes effect between two beats, and its order against the
beats in flight is free. Each sequence is decoded wholly under the old or
wholly under the new setting, and no byte is lost or duplicated: every
byte of a run leaves either as itself or inside exactly one decoded
sequence. A request that spans the change may therefore have some
sequences decoded under each setting. Software changes ``NORM_CTRL``
between requests when it needs an exact result, together with loading a
dictionary image built under the same setting, because an image built for
one normalization scores badly under another.

Tokenization
------------

Tokens are found in each request's normalized bytes. A byte is a delimiter
when it is SEP, or when bit ``s`` of ``DELIM_CLASS[b]`` is set, where b is
the byte value and s the section's column (LINE 0, URI 1, QUERY 2, HDR 3,
BODY 4, HOST 5). A token is a maximal run of non-delimiter bytes of one
section, so a change of section between two bytes (after DROP removal) and
the end of the request always end a token. A token is kept when its
section's bit in ``SECTION_MASK`` is set (the HDR bit for a HOST token) and
its length is at least ``MIN_TOKEN_LEN``. Its
length is the byte count saturated at 65,535, and that saturated length is
used for the minimum-length check and in the hash. Kept tokens are the
request's tokens: each is counted and scored once, in the request that
holds it.

The reset value of ``DELIM_CLASS[b]`` is given by this table. In bits 4:0,
the bytes 0x00 to 0x20, 0x7F and the 23 characters
``"&'()*+,/:;<=>?[\]^`{|}`` are delimiters in every section, and letters,
digits, ``!#$%-.@_~`` and bytes 0x80 to 0xFF are token bytes. Bit 5, the
HOST column, makes every byte a delimiter except those that can appear in a
host name.

=========================================================== =====
Bytes                                                       Reset
=========================================================== =====
0x00 to 0x20, 0x7F, and ``"&'()*+,/:;<=>?\^`{|}``           0x3F
``[`` and ``]``                                             0x1F
ASCII letters, digits, ``.``, ``-`` and ``_``               0x00
``!``, ``#``, ``$``, ``%``, ``@``, ``~`` and 0x80 to 0xFF   0x20
=========================================================== =====

Hashing and lookup
------------------

For a kept token with bytes t and saturated length L, let
``m = t + bytes([L & 0xFF, L >> 8])``. Then ``h1 = zlib.crc32(m)`` (IEEE
CRC-32) and ``h2`` is CRC-32C (Castagnoli, reflected, initial and final
value 0xFFFFFFFF) of m. Partition i (0, 1, 2) is read at index
``((h1 + i * h2) mod 2^32) mod 2^DICT_ADDR_WIDTH``, XORed with the salt of
the request's vhost (zero for vhost 0, see Virtual hosts).

A token of a NO_DICT request reads nothing and adds nothing. Otherwise the
three words of the request's image are read from one lane's copy and decoded
(see Dictionary ECC and scrubbing). A corrected word is used with its error
corrected, so the result is exact. An uncorrectable word counts as all zeros
and flags the request DICT_ERROR. The three words are ANDed.
For each vector v, the vector hits when any of bits 8v to 8v + 7 is set, and
its level is the highest such l. When idf misses, the token adds nothing.
Otherwise, for each class c whose vector hits, the token adds
``cb[0][level0] * cb[1 + c][level(1 + c)]`` to class c's score, where cb is
the request's image's codebook.

Term bigrams
------------

A bigram is a term made of two kept tokens that follow each other in a
request, such as ``union select`` or ``etc passwd``. Attack strings are
phrases more often than single words, so an image can hold bigrams beside
its tokens. The dictionary builder ranks both kinds together for the image's
terms, and a bigram is looked up and scored exactly like a token, in the
request's image.

Options. Each image has an option word (offset 0x18048 of its range). Bits
4:0 are the bigram section mask, in the order of ``SECTION_MASK``, and bits
15:8 are the bigram minimum length, where any value below 2 counts as 2. A
word of zero means no bigrams, which is the release 1.3 behaviour, so an
image built without bigrams scores exactly as before. A request uses the
option word of the image it holds, and a NO_DICT request forms no bigrams.

Rule. Two kept tokens A then B of one request form the bigram (A, B) when
all of these hold:

- B is the next kept token after A,
- both are in the same section and no SEP byte lies between them,
- that section's bit is set in the bigram section mask, and
- both are at least the bigram minimum length long (saturated lengths, as
  for ``MIN_TOKEN_LEN``).

A token that is not kept (its section's bit clear in ``SECTION_MASK``, or shorter
than ``MIN_TOKEN_LEN``) neither forms a pair nor breaks one. A kept token
shorter than the bigram minimum forms no pair, but it is still the next
kept token after A, so it breaks the chain. The chain is also broken by a
request end, a SEP byte, a change of section and the start of a flow. A
check marker of the early verdict breaks nothing, and neither do segment
ends, held normalizer tails or other flows' traffic. DROP bytes are removed
before tokenizing, so a pair forms across a chunk boundary as it would
without the chunking. Each token is A of at most one bigram and B of at
most one, so a run of n paired tokens gives n - 1 bigrams.

Hash. For A and B with hashes (h1A, h2A) and (h1B, h2B) as in Hashing and
lookup, the bigram's hashes are::

   h1 = zlib.crc32(h1A.to_bytes(4, "little") + h1B.to_bytes(4, "little") + b"\xff\xff")
   h2 = crc32c(h2A.to_bytes(4, "little") + h2B.to_bytes(4, "little") + b"\xff\xff")

with CRC-32C as for a token, and partition i is read at index
``((h1 + i * h2) mod 2^32) mod 2^DICT_ADDR_WIDTH``.

Charging. A bigram is charged once, to the request that holds B (which
holds A too), and it scores by the rules of Hashing and lookup. An
uncorrectable word read for it sets DICT_ERROR, and it takes part in
saturation like a token. It is not counted in the verdict's ``tokens`` field
nor in ``TOKENS``, and ``BIGRAMS`` counts it. At a check of the early
verdict, a bigram counts when B's end was found before the segment's end,
exactly as B does.

Option word writes. The option word is written by the loader under the
rules of any other image beat (Acceptance), so it cannot change while a
request holds its image. It is cleared to zero by reset, and also when the
first burst to its image after that image's last commit is accepted,
before any beat of that burst is written. So a file in the release 1.3
format loads with bigrams off whatever the image held before, and a file
with the option word sets it. Until an image has been committed, bursts to
it do not clear its option word. A commit switches bigrams on or off
together with the image, so every request is scored wholly under the
options of its own image.

Examples, with the default delimiters, ``SECTION_MASK`` = 0x1F,
``MIN_TOKEN_LEN`` = 1 and an image whose option word is 0x0214 (QUERY and
BODY, minimum length 2):

- ``GET /a?id=1+union+select+pass HTTP/1.1`` and a blank line: the QUERY
  tokens are ``id``, ``1``, ``union``, ``select`` and ``pass``. ``1`` is
  shorter than 2, so it forms no pair and breaks the chain after ``id``. The
  bigrams are (``union``, ``select``) and (``select``, ``pass``). The URI
  token ``a`` and the LINE tokens ``get``, ``http`` and ``1.1`` form none,
  because their sections are not in the mask. The verdict counts 9 tokens,
  and ``BIGRAMS`` counts 2.
- A form body ``user=admin&pwd=secret`` split across two segments of one
  flow after ``adm``, with other flows' segments in between: ``admin`` ends
  in the second segment, and the bigrams are (``user``, ``admin``),
  (``admin``, ``pwd``) and (``pwd``, ``secret``), as without the split.
- With ``EARLY_CTRL`` nonzero, the first segment ends with ``user=admin&`` and
  the second begins ``pwd=...``: the check at the first segment's end counts
  (``user``, ``admin``), and (``admin``, ``pwd``) counts at the next check or
  at the end.
- ``GET /x?a=select HTTP/1.1`` followed by ``Host: union`` on the next line:
  the SEP bytes between the request line and the header break the chain,
  and ``select`` and ``union`` are in different sections anyway.
- Two pipelined requests, the first's body ending ``...union`` and the
  second's request line ``GET /?select``: the request end breaks the chain,
  so no bigram joins them.
- A chunked body ``5\r\nunion\r\n7\r\n select\r\n0\r\n\r\n`` with the space
  as a BODY delimiter: the chunk lines are DROP, so the body is
  ``union select`` and forms (``union``, ``select``).

Throughput. A paired token costs two lookups against ``LANES`` lanes, so a
load near the first throughput target's bound of 8 token ends per beat, all
paired, needs two lane groups per beat and runs at about half the line rate
under an image with bigrams. One-character tokens never pair, so the
one-character target is not affected. The extra cycles are the tokenizer's
and the lane scheduler's full-rate exceptions, counted in
``SLOW_TOKENIZER`` and ``SLOW_LANES``.

Virtual hosts
-------------

One port usually carries several web sites, and their valid traffic differs
far more than their attacks do. A dictionary image can therefore hold up to
16 dictionaries, one per virtual host (vhost). Vhost 0 is the default
dictionary and vhosts 1 to 15 are named. Each request is scored with the
dictionary of one vhost, which it takes from its flow when it starts. A flow
gets its vhost from a binding that software writes before the connection
starts, or learns it from the ``Host`` header of its previous request.
``VHOST_CTRL.ENABLE`` turns the feature on. It resets to 0, and while it is 0
the block behaves as release 1.4: there are no HOST bytes, every request
uses vhost 0 and its verdict's vhost fields and flags are zero.

Storage
~~~~~~~

The vhosts of an image share its three partitions. A term of vhost v is
stored at the indices of Hashing and lookup XORed with a salt::

   index_i = (((h1 + i * h2) mod 2^32) mod 2^DICT_ADDR_WIDTH) XOR salt(v, i)

where ``salt(v, i) = (v * K_i) mod 2048``, taken to its low
``DICT_ADDR_WIDTH`` bits, with ``K_0 = 0x5A3``, ``K_1 = 0x3B9`` and
``K_2 = 0x6D7``. Each K is odd, so the salts of one partition are distinct
and nonzero for v = 1 to 15 at any width, and ``salt(0, i) = 0``, so vhost 0
looks up exactly as in release 1.4. Bigrams are salted like tokens. The
table at ``DICT_ADDR_WIDTH`` = 11 (at 9, take the low nine bits):

== ======= ======= ======= == ======= ======= =======
v  i = 0   i = 1   i = 2   v  i = 0   i = 1   i = 2
== ======= ======= ======= == ======= ======= =======
1  0x5A3   0x3B9   0x6D7   9  0x2BB   0x181   0x58F
2  0x346   0x772   0x5AE   10 0x05E   0x53A   0x466
3  0x0E9   0x32B   0x485   11 0x601   0x0F3   0x33D
4  0x68C   0x6E4   0x35C   12 0x3A4   0x4AC   0x214
5  0x42F   0x29D   0x233   13 0x147   0x065   0x0EB
6  0x1D2   0x656   0x10A   14 0x6EA   0x41E   0x7C2
7  0x775   0x20F   0x7E1   15 0x48D   0x7D7   0x699
8  0x518   0x5C8   0x6B8
== ======= ======= ======= == ======= ======= =======

Codebooks, thresholds, bigram options and every other setting belong to the
image or are global, and all vhosts of an image share them. The dictionary
builder (``tjw_dict.py --vhost V=DIR``, once per named vhost) gives every
vhost of the image an equal share of its ``--terms`` budget, vhost 0 taking
the remainder. Each named vhost is trained on its own corpus, and vhost 0 on
the union of the ``--train`` corpus and every named vhost's corpus. Half of
each share goes to tokens and half to bigrams, each kind ranked alone, and
an odd term is a token. A kind with fewer terms than its half leaves the
rest to the other, so an image without bigrams fills every share with
tokens. With 4,096 terms and vhosts 0 to 3, for example, each vhost keeps
512 tokens and 512 bigrams. The vectors of all vhosts are then quantized
onto the image's one codebook.

Each image has a second option word at offset 0x18050 of its range. Bits
15:1 are the mask of vhosts present in the image, bit 0 reads as set
whatever is written, and bits 63:16 are ignored. It is cleared and written
under the rules of the first option word (see Term bigrams): reset clears
it, and so does the first accepted burst to its image after that image's
last commit. A file in the release 1.4 format ends at 0x1804F and loads with
only vhost 0 present. A request whose vhost is not in its image's mask is
scored as vhost 0 and flagged VHOST_ABSENT, so a lookup never reads another
vhost's terms by mistake.

Host key
~~~~~~~~

With ``ENABLE`` set, the framer gives the value of every ``Host`` header
field line its own section, HOST. The field name is matched
case-insensitively and exactly, as for the other interpreted headers. Every
byte after the line's first colon is HOST, up to the line ending, whose CR
and LF bytes stay SEP. Trailer lines are never HOST. Bytes that are muted or
discarded (see HTTP framing) are never HOST either.

HOST bytes are normalized as HDR bytes are. A change between HDR and HOST
is a change of section, so it ends a percent-decoding run, a token and a
bigram chain. HOST has its own delimiter column, bit 5 of ``DELIM_CLASS``
(see Tokenization), whose reset value delimits at ``:`` and at every byte
that cannot appear in a host name. A host name without its port is
therefore one token, and an attack string in a Host value still splits into
its words (``x<script>alert(1)`` gives ``x``, ``script``, ``alert`` and
``1``). HOST tokens are kept under the HDR bit of ``SECTION_MASK`` and
``MIN_TOKEN_LEN``, are counted and scored like any token, and pair under the
HDR bit of the image's bigram section mask. With the feature on, a Host
value thus tokenizes under the HOST column instead of the HDR column, and an
image for such traffic is built the same way.

The request's key is the h1 of its first HOST token (CRC-32 of the
normalized bytes and the 16-bit length, as in Hashing and lookup), taken
whatever ``SECTION_MASK`` and ``MIN_TOKEN_LEN`` say. When the first Host
line holds no token (an empty value), the first token of a later Host line
is the key. A request with a second Host field line is flagged
HOST_DUPLICATE, and its first key stands. A key that is not a kept token is
looked up in no dictionary and is not counted as a token.

The alias table has 32 entries, each a 32-bit key (``ALIAS_KEY[n]``) with a
valid bit and a vhost (``ALIAS_VHOST[n]``). A key matches an entry when the
entry is valid and its key is equal. The lowest matching entry wins, and
its vhost is the vhost that the Host names. A key that matches no entry
names vhost 0.

Selection
~~~~~~~~~

Every flow holds a vhost and a bound bit. A request uses the vhost that its
flow holds when the request starts (after the flow's previous request has
ended), and keeps it to its end, whatever is written meanwhile. When
``ENABLE`` is clear at that moment, the request uses vhost 0. A request
whose vhost is missing from its image's mask uses vhost 0 instead, with
VHOST_ABSENT. A NO_DICT request has no image, so it keeps its flow's vhost
and is never VHOST_ABSENT.

- Start of a flow. A segment that opens the flow (explicitly, implicitly or
  by an open on an open flow, see Payload segments) consumes the flow's
  pending binding if it has one: the flow holds the binding's vhost and is
  bound. Without a pending binding the flow holds vhost 0 and is unbound.
- Learning. At the end of every request of an unbound flow that had a key,
  the flow takes the vhost that the key named, so the flow's next request
  uses it. This holds whatever ended the request, and also when the next
  request starts in the same beat as the key or the end. A request without
  a key leaves its flow's vhost as it was, and so does a request whose Host
  bytes were muted or discarded, because they are no HOST bytes. A check of
  the early verdict teaches nothing.
- Bound flows. A bound flow keeps its vhost until its next start, whatever
  its Host fields name.

Learning is exact for the second and later requests of a keep-alive
connection. The first request of an unbound connection uses vhost 0,
because its Host line follows its request line. Binding makes the first
request exact where software knows the site before the payload arrives.

Binding
~~~~~~~

``FLOW_BIND`` takes a flow ID, a vhost, an HTTP/2 bit (see HTTP/2, Mode)
and a bit that binds or cancels. A flow has at most one pending binding. A bind makes the binding pending,
replacing any earlier one, and a cancel removes it. The write is answered
on ``s_axil`` only after the binding is stored, and the binding then applies
to the flow's next segment that starts the flow and is accepted on
``s_axis_seg`` after the answer, however long earlier segments take to
drain. A segment accepted before the write never takes it, and for a
segment accepted between the write and its answer the order is free.
Bindings are consumed in the order in which segments are accepted, and each
one consumed counts in ``BINDINGS``. Software writes the binding after
handing over the previous connection's close and before the new
connection's first segment. A binding write can hold the payload input for
one cycle, counted in ``SLOW_INGRESS``. Reset removes every pending binding. Bindings
are stored and consumed whatever ``ENABLE`` says, so a flow bound while the
feature is off uses its vhost once the feature is on.

Verdict
~~~~~~~

Every verdict reports the vhost it used and what its own Host named, in
bits 46:37 (see Verdict record). ``host_seen`` is set when the request had a
key, ``host_match`` when the key matched an alias, and ``host_vhost`` is the
vhost the key named (0 without a key). VHOST_MISMATCH is set when the
request had a key that named another vhost than the one it used. A request
that used vhost 0 with a key that matched no entry is therefore not flagged.
An early verdict reports these fields and HOST_DUPLICATE as far as the
request's bytes had been seen at its check, like its scores.

``HOST_MATCHED`` and ``HOST_UNMATCHED`` count verdicts with a key that
matched an entry and with one that matched none. Each of the three flags
has its own counter.

Examples
~~~~~~~~

The examples use the reset delimiters, ``SECTION_MASK`` = 0x1F,
``MIN_TOKEN_LEN`` = 1, ``VHOST_CTRL`` = 1, an image whose vhost mask word is
0x000E (vhosts 1 to 3 present), and two aliases: entry 0 is the key of
``shop.example.com`` (0xC6040A0E) with vhost 1, entry 1 the key of
``api.example.com`` (0xBD2F2613) with vhost 2.

- Keep-alive learning. Flow 0x2A1 opens without a binding and sends three
  requests, each with ``Host: Shop.Example.com:8080``. The normalized HOST
  bytes are ``shop.example.com:8080``, the first token is
  ``shop.example.com`` and matches entry 0. Request 0 uses vhost 0 and is
  flagged VHOST_MISMATCH (``vhost`` 0, ``host_seen``, ``host_match``,
  ``host_vhost`` 1). Requests 1 and 2 use vhost 1 without the flag.
- Key, end and next request in one beat. A beat holds
  ``ple.com\r\n\r\nGET /v1 HTTP/1.1``, the end of a request's
  ``Host: api.example.com`` line, its blank line and the next request line,
  on a flow whose previous request named vhost 1. The key ends, then the
  request ends at the blank line, then the next request starts. The request that ends uses
  the vhost its flow held when it started and names vhost 2, so the next
  request's tokens ``get`` and ``v1`` already use vhost 2.
- Bound flow. ``FLOW_BIND`` binds flow 0x010 to vhost 3 and the flow opens.
  Its requests carry ``Host: shop.example.com``. Every request uses vhost 3
  and is flagged VHOST_MISMATCH with ``host_vhost`` 1, and the flow never
  learns vhost 1.
- HDR masked. With ``SECTION_MASK`` = 0x17 (no HDR), HOST tokens are not
  kept. ``shop.example.com`` is still the key, so the next request learns
  vhost 1, but it is looked up in no dictionary and not counted as a token.
- IPv6 literal. ``Host: [2001:db8::1]:8080`` with the reset column gives
  the key token ``[2001``, because ``:`` delimits and ``[`` does not. With
  ``:`` cleared from the column (``DELIM_CLASS[0x3A]`` = 0x1F) the whole value
  ``[2001:db8::1]:8080`` is one token and the key, port included.
- Attack string. ``Host: x<script>alert(1)`` gives the HOST tokens ``x``,
  ``script``, ``alert`` and ``1``, scored under HDR. ``x`` is the key, which
  matches no entry, so the request names vhost 0. The HDR token ``host``
  and ``x`` are in different sections and form no bigram.
- Expiry before the Host line. An unbound flow at vhost 1 has sent only the
  request line of request 4 when a release sweep expires it. The rest of the
  request, its Host line included, is muted, so request 4 (TRUNCATED and
  EXPIRED, vhost 1, no key) teaches nothing and request 5 uses vhost 1 too.
- Absent vhost. A flow bound to vhost 5 sends a request while the active
  image's mask is 0x000E. The request uses vhost 0 and is flagged
  VHOST_ABSENT, and ``vhost`` reads 0.

Changing the settings. ``VHOST_CTRL``, ``ALIAS_KEY``, ``ALIAS_VHOST`` and
``SECTION_MASK`` follow the configuration rule: a write takes effect between
two beats, and its order against the traffic in flight is free. A request
in flight may have its Host bytes tagged under either ``ENABLE`` setting and
its key compared against the old or the new table, but it uses one vhost
from its start to its end. Software writes these registers between requests
when it needs an exact result.

Latency and throughput. HOST tokens are ordinary tokens. A key that is not
a kept token takes one of the 16 lookup slots of a beat without a lookup, at
most once per request, so the throughput and latency targets hold with the
feature on. The block resolves at most two keys in one beat. It counts the
first HOST token after each request end in a beat as a possible key, and a
beat with a second or fourth such token takes one extra tokenizer cycle
before it (``SLOW_TOKENIZER``). That needs two request ends and a further
request's Host value within 32 normalized bytes, which only requests with a
request line of a few bytes can give.

HTTP/2
------

With ``H2_CTRL.ENABLE`` set, a flow can carry HTTP/2 instead of HTTP/1.1:
the client's half of a connection of "HTTP/2" (RFC 9113), with header blocks
compressed by "HPACK: Header Compression for HTTP/2" (RFC 7541). We decode
each request's header block and body into the same sections that an
HTTP/1.1 request of the same content gets, and everything from
normalization on treats both versions alike. So an HTTP/2 request scores
exactly as the request text given below would score as HTTP/1.1 bytes. Only
the client-to-server direction is seen. The server's frames, including its
SETTINGS, are never seen, so the block needs the integrator to configure
the protected server as stated under Table copies.

Mode
~~~~

``H2_CTRL`` resets to 0, and then every flow is HTTP/1.1 as in release 1.5.
With ``ENABLE`` set, the mode of a flow is decided when a segment starts the
flow (``ctx_init``, explicit or implicit open):

- A flow that takes a binding at this start (see Virtual hosts, Binding) is
  HTTP/2 when the binding's ``HTTP2`` bit is set, and HTTP/1.1 otherwise.
- An unbound flow is HTTP/2 when the first four valid bytes of the
  segment's first beat are ``PRI`` and SP (0x50 0x52 0x49 0x20). A first beat
  with fewer than four valid bytes leaves the flow HTTP/1.1.

The mode holds until the flow's next start. A flow that upgrades with
``Upgrade: h2c`` stays HTTP/1.1 (its preface is framed as a request line),
and so does a flow whose first beat is too short. A binding avoids both. An
``H2_CTRL`` write takes effect between beats, at the next flow start. A flow
whose new start changes its mode from that of its previous life may be held
at ``s_axis_seg`` until the previous life's last segment has left the front
units, counted in ``SLOW_INGRESS``. The held cycles are the only effect, and
verdicts of the two lives leave in order.

Connection and frames
~~~~~~~~~~~~~~~~~~~~~

An HTTP/2 flow starts with the 24-byte client preface
``PRI * HTTP/2.0`` CR LF CR LF ``SM`` CR LF CR LF, followed by frames. Any
other byte in the preface is a connection error (bad preface). A frame is a
9-byte header (24-bit length, 8-bit type, 8-bit flags, a reserved bit and a
31-bit stream ID, all big-endian) and ``length`` payload bytes. Frame
headers, payloads, HPACK integers and strings may be split anywhere across
beats and segments, and a beat may hold any number of frames.

============= ====== ======================================================================
Type          Code   Handling
============= ====== ======================================================================
DATA          0x0    Flags END_STREAM (0x1), PADDED (0x8). The payload, without the pad
                     length byte and the padding, is the body of the stream's request
                     (BODY). Stream 0: connection error. A stream that is not listed:
                     payload skipped, counted in ``H2_SKIPPED_DATA``
HEADERS       0x1    Flags END_STREAM, END_HEADERS (0x4), PADDED, PRIORITY (0x20). Opens a
                     header block, see Requests. The pad length byte, the 5 priority bytes
                     and the padding are removed. Stream 0: connection error
PRIORITY      0x2    Length must be 5. Ignored
RST_STREAM    0x3    Length must be 4. Ends the stream's request if it is listed, see
                     Requests. Stream 0: connection error
SETTINGS      0x4    Length must be a multiple of 6 and the stream 0. Ignored
PUSH_PROMISE  0x5    Connection error, because a client never sends it
PING          0x6    Length must be 8 and the stream 0. Ignored
GOAWAY        0x7    Length must be at least 8 and the stream 0. Ignored
WINDOW_UPDATE 0x8    Length must be 4. Ignored
CONTINUATION  0x9    Continues the open header block, see Header blocks
Other         0xA-FF Skipped
============= ====== ======================================================================

A frame acts when its last byte, padding included, has been taken: the
END_STREAM of a DATA frame, the end of a header block and an RST_STREAM.
Every frame whose header completes is counted in ``H2_FRAMES``. A bad
preface or a frame error is a connection error that also stops the
connection's framing and its ``H2_FRAMES`` count until its next start. The
frame that has the error is still counted. The frame errors are:

- a length above ``H2_MAX_FRAME`` (reset 16,384)
- a length or stream ID that breaks its type's rule in the table (stream 0
  on DATA, HEADERS or RST_STREAM, a nonzero stream on SETTINGS, PING or
  GOAWAY)
- a DATA or HEADERS payload shorter than its pad length byte and priority
  bytes
- with PADDED, a pad length that is not below the payload length (after the
  priority bytes of a HEADERS frame)
- PUSH_PROMISE
- a CONTINUATION out of place, or any other frame inside an open header
  block (see Header blocks)

Any other connection error is found in a header block or by the rules of
Streams below. After one of these the connection's frames are still framed
and counted until its next start or a frame error, although nothing else of
them is used.

Header blocks. A HEADERS frame without END_HEADERS must be followed by
CONTINUATION frames of the same stream until one carries END_HEADERS. Any
other frame in between (unknown types included), a CONTINUATION of another
stream, and a CONTINUATION when no header block is open are connection
errors. So one header block at a time is open per connection. Frames of
different streams may otherwise be interleaved freely.

Streams. A client stream ID is odd. A HEADERS frame on a stream above the
connection's last opened stream opens a request on it, and that stream
becomes the last. A HEADERS frame on a listed stream carries its trailers
(see Requests). A HEADERS frame with END_STREAM on a stream that is not
listed and is not above the last carries the trailers of a stream that was
never inspected: its header block is decoded without output. Any other
HEADERS frame (an even stream, or a stream at or below the last that is not
listed, without END_STREAM) is a connection error.

Contexts
~~~~~~~~

Every request is decoded and scored in a context, which holds the per-request
state of the normalizer, tokenizer, hash engine and scoring unit. There are
2^FLOW_ID_WIDTH connection contexts, one per flow ID, which HTTP/1.1 flows
use as in release 1.5, ``STREAM_CONTEXTS`` stream contexts shared by all
HTTP/2 connections, and one spare context. A context holds one request at a
time, and a request keeps its context from its HEADERS frame to its end.
Reusing a context never carries state from its previous request.

An HTTP/2 request takes its connection's own context when no other request
of the connection holds it, and otherwise a free stream context. Which
stream context it gets is not visible at the ports. A request that finds
no free context is decoded without output and gets an UNINSPECTED verdict,
see Requests. So a connection with one request at a time never needs a stream
context, and stream contexts serve concurrent requests.

A connection lists up to four streams whose requests stay open after their
header block (a request without END_STREAM on its header block). Each entry
holds the stream ID, the request's context, image and form bit.

Requests
~~~~~~~~

A request opens with its HEADERS frame. Its image is sampled, and its
reference taken, when the byte that completes that frame's 9-byte header is
framed, as the framer samples an HTTP/1.1 request's image at its first byte
(see Commit). No earlier byte can be used, because the type and the stream ID
come last, so where the frame header is split across segments the image is
the one active at its last byte. A request that opens while no image is
active is NO_DICT. The connection's vhost state at that moment gives the
request's vhost (see Virtual hosts), as for an HTTP/1.1 request at its first
byte.

Request ends. A request ends:

- at the end of its header block when the HEADERS frame had END_STREAM;
- with the END_STREAM of a DATA frame, or at the end of its trailers' header
  block (a HEADERS frame with END_STREAM on a listed stream);
- with RST_STREAM on its stream (TRUNCATED and ABORTED);
- at a request error (H2_ERROR, see Limits and errors) or a connection
  error (H2_ERROR and TRUNCATED);
- with the connection's close (TRUNCATED), abort (TRUNCATED and ABORTED),
  reopen (TRUNCATED), or a release sweep when it holds the inactive image
  (TRUNCATED and EXPIRED).

A request whose HEADERS frame has no END_STREAM is entered in the stream
list at its header block's end. When the list already holds four streams,
the request ends there instead, flagged UNINSPECTED, and its later DATA and
trailers are handled as for a stream that is not listed. A request that got
no context has its header block decoded without output and ends at its
header block's end with UNINSPECTED, zero scores and zero tokens. Its verdict
is made in the spare context, which starts afresh for each such verdict. Its
later frames are handled as for a stream that is not listed. The counter
``H2_NO_CONTEXT`` counts both kinds of UNINSPECTED request. A request without
a context samples its image and takes its vhost like any other, and its one
verdict is UNINSPECTED whatever ends it (with HPACK_UNRESOLVED when its block
had an unresolved reference).

A request that ends by END_STREAM, RST_STREAM or the connection's end
leaves the stream list and frees its context. A request that ends by a
request error keeps its entry and its context until its stream ends in one
of those ways: the rest of its header block is decoded without output, its
later DATA is skipped (counted) and its later trailers are decoded without
output. The same holds for a request ended by a field over 8,192 bytes or a
header list over the limit. A trailers block on a listed stream without END_STREAM ends the
request at its HEADERS frame with H2_ERROR, and the block is decoded without
output.

Order and numbering. The requests of one connection have no order of their
own, because streams interleave, so a connection's request order is the
order in which its requests end (or fire an early verdict) on
``s_axis_seg``. A verdict of an HTTP/2 request carries its connection's flow
ID, the ``h2`` bit and the 31-bit stream ID. Its ``request`` field is the
connection's verdict number: 0 for the first verdict after the connection's
start, counting up by one per verdict (an early verdict takes a number, and
the end after it takes none), modulo 2^16. Verdicts of one connection leave
in that order.

Connection ends. A close, abort or reopen of an HTTP/2 flow ends every
listed request and the request of an open header block, oldest list entry
first, then the open header block's. Each gets its
verdict (TRUNCATED, with ABORTED on abort). The connection's contexts and
table slot are freed. A release sweep's expire beat ends every request of
the connection that holds the inactive image, in the same order, with
TRUNCATED and EXPIRED. Such a stream leaves the list, so its later frames
are skipped as for any stream that is not listed.

Early verdicts. A check (see Early verdict) is made at the end of every
context run that leaves its request open. A context run is a maximal run of
decoded output of one request within one input segment: the bytes of one
request's header block, DATA or trailers between two points where the
output moves to another request or the input segment ends. For example, one
segment holding DATA of stream 1, DATA of stream 3 and DATA of stream 1
again gives three context runs, and a check after each one whose request is
still open. A run can be empty (a request that opens at a segment's end with
no field decoded yet, or a DATA frame whose payload starts in the next
segment). A run ends where the output moves to another request, an end of
another request included (RST_STREAM, a request error, the verdict of a
request without a context), or at the segment's end. The ends that a close,
abort, reopen, connection error or release sweep makes are not checks.

Request text
~~~~~~~~~~~~

Each request is emitted as the bytes below, in the order of its fields in the
header block, followed by its DATA payload and its trailers. Decoded names
and values are emitted as decoded (before case folding, which the normalizer
does). The added bytes are those in the table.

=========================== ============================================================
Field                       Bytes and sections
=========================== ============================================================
``:method``                 The value (LINE), then SP (SEP)
``:path``                   The value up to its first ``?`` (URI), that ``?`` (SEP), the
                            rest (QUERY), then SP (SEP)
``:authority``              ``host:`` and SP (HDR, 6 bytes), the value (HOST with
                            ``VHOST_CTRL.ENABLE`` set, else HDR), then LF (SEP)
``:scheme``, ``:protocol``  Nothing
Any other field, trailers   The name, ``:`` and SP (HDR), the value (HDR), then LF (SEP);
                            a ``host`` field's value is HOST as for ``:authority``
DATA payload                BODY; with plus-to-space when the request's ``content-type``
                            is a form (see below)
=========================== ============================================================

A ``:authority`` field and a ``host`` field are both Host field lines, so the
virtual-host rules apply to them as written (key, aliases, learning and
HOST_DUPLICATE for a second one). Each ``cookie`` field is emitted as its own
field. The ``content-type`` rule of HTTP framing decides whether the body is
a form. A ``content-length`` field is emitted like any field and not
interpreted, because DATA frames delimit the body. An empty value emits no
value byte.

Example. The header block of RFC 7541 Appendix C.3.3 (``:method GET``,
``:scheme https``, ``:path /index.html``, ``:authority www.example.com``,
``custom-key custom-value``) with ``VHOST_CTRL`` 0 emits::

    GET           LINE
    SP            SEP
    /index.html   URI
    SP            SEP
    host: SP      HDR
    www.example.com HDR
    LF            SEP
    custom-key: SP custom-value HDR
    LF            SEP

Header fields are checked as they are decoded. A faulty byte is never
emitted, and the request ends right after the bytes emitted before it.

- A name byte must be a lower-case letter, a digit or one of
  ``!#$%&'*+-.^_`|~``, except a ``:`` as the first byte of a pseudo-field.
- A value must not hold CR, LF or NUL.
- A pseudo-field must be one of the five above, at most once each, and come
  before every regular field of its block, and trailers hold none.
- ``connection``, ``keep-alive``, ``proxy-connection``, ``transfer-encoding``
  and ``upgrade`` are connection-specific and not allowed. This fault is
  found at the end of the name, so the name's bytes have been emitted.
- A request's first header block must hold ``:method`` and ``:path``. This is
  checked at the block's end.

Every such fault is a request error with H2_ERROR. A pseudo-field's name
emits nothing, so a faulty pseudo-field ends the request before any of its
bytes. A ``:`` that starts a name after a regular field, or in trailers,
fails at that byte, and an unknown or repeated pseudo-field at the end of its
name. A connection-specific name has emitted its name bytes but not ``:``
and SP. A field with an unresolved name is neither a pseudo-field nor a
regular field for the order rule, and an empty name is no fault. A Host
field line counts for HOST_DUPLICATE at the end of its name, with
``VHOST_CTRL.ENABLE`` set, and a ``host`` field in trailers stays HDR
because trailer lines are never HOST. Huffman symbols are emitted as they
complete, so the bytes before an EOS or bad padding are scored before the
connection error ends the request.

HPACK decoding
~~~~~~~~~~~~~~

Each header block is decoded as RFC 7541 states, with these representations:
indexed field (``1xxxxxxx``), literal with incremental indexing
(``01xxxxxx``), literal without indexing (``0000xxxx``), literal never indexed
(``0001xxxx``) and dynamic table size update (``001xxxxx``). Index 1 to 61 is
the static table of RFC 7541 Appendix A, and 62 up is the dynamic table,
newest entry first. Strings with the H bit are Huffman-coded with the code of
RFC 7541 Appendix B. HPACK errors are connection errors:

- index 0;
- an integer above 2^32 - 1, or with more than five continuation bytes;
- a Huffman string that holds EOS, more than 7 bits of padding, or padding
  that is not all one bits;
- a size update after a field of its block, or above ``H2_TABLE_LIMIT``
  (reset 4,096);
- a block that ends inside a field.

Table copies. A connection cannot keep a full copy of the client's dynamic
table, so each connection with a slot keeps a copy of its newest part. The
table pool holds 2^``POOL_WIDTH`` bytes of entries (512 KB at full size) cut
into slots of ``HPACK_SLOT`` bytes (256 to 4,096, a power of two, reset
4,096). A connection takes a free slot when its preface completes, and frees
it at its close, abort or reopen, also after a connection error. A connection that finds
no free slot has none for its life, is counted in ``H2_NO_SLOT``, and all its
dynamic references are unresolved. Writing ``HPACK_SLOT`` while any slot is
held, or with a value that is not a power of two from 256 to 4,096, answers
SLVERR, changes nothing, and is counted in ``REG_ERRORS`` and raises
``IRQ_REG_ERROR`` like an unmapped access.

The copy follows the encoder with a smaller limit. An entry's size is its
name and value lengths plus 32. The encoder's maximum is 4,096 at the
connection's start and then the value of its last size update. The copy's
limit is the smaller of that maximum and ``HPACK_SLOT``. An insertion first
evicts the oldest entries until the new entry fits within the limit, then
inserts it as the newest. An entry larger than the limit empties the copy
and is not inserted. A size update evicts the oldest entries until the copy
fits the new limit. So the copy always holds the encoder's newest entries.

A reference to dynamic index 61 + i is resolved when i is at most the copy's
entry count. Otherwise it is unresolved: an indexed field emits nothing, and
a literal with an unresolved name emits its value as a field with no name
(``:`` and SP, the value and LF). An insertion whose name is unresolved
empties the copy, because the entry's size cannot be known, and inserts
nothing. Each unresolved reference is counted in ``HPACK_UNRESOLVED`` and
flags its request HPACK_UNRESOLVED. The integrator configures the protected
server to announce ``SETTINGS_HEADER_TABLE_SIZE`` no larger than
``HPACK_SLOT``, so a client that acknowledges it keeps its table within the
slot and every reference resolves. Insertions are made for every header
block of the connection, of muted, uninspected and ended requests too, until
a connection error.

A reference is resolved against the copy as it stands at that field, so an
entry inserted by an earlier field of the same block can be referenced.

Limits and errors
~~~~~~~~~~~~~~~~~

=============================================== ==================================================
Case                                            Effect
=============================================== ==================================================
A field's decoded name and value over 8,192     The request ends before the 8,193rd byte with
bytes                                           MALFORMED_LINE; the rest of its header block is
                                                decoded without output, its DATA skipped
A header list over ``H2_LIST_LIMIT`` (reset     As above, with H2_ERROR as well. The list's size
65,536)                                         is 32 per field started plus the decoded name and
                                                value bytes so far, checked at each field start
                                                and each byte. At one byte the field limit is
                                                checked first. An unresolved name adds nothing
A malformed request (see Request text)          The request ends with H2_ERROR; the rest of its
                                                block is decoded without output, its DATA skipped
Trailers without END_STREAM                     As above, at the trailers' HEADERS frame
Connection error: bad preface, a frame over     Every open request of the connection ends with
``H2_MAX_FRAME`` or against its type's rules,   H2_ERROR and TRUNCATED, in the order of
a stream rule broken, a CONTINUATION out of     Connection ends; the flow's later bytes are
place, bad padding, PUSH_PROMISE, an HPACK      discarded until its next start (not counted in
error                                           ``DISCARDED_BYTES``)
No table slot                                   All dynamic references unresolved
No context, or the stream list full             UNINSPECTED, see Requests
DATA on a stream that is not listed             Skipped, counted in ``H2_SKIPPED_DATA``
=============================================== ==================================================

Errors are counted by reason: ``H2_ERR_PREFACE``, ``H2_ERR_FRAME`` (frame
lengths, stream IDs and rules, CONTINUATION, padding, PUSH_PROMISE),
``H2_ERR_HPACK``, ``H2_ERR_REQUEST`` (malformed requests and trailers) and
``H2_ERR_LIST``. A field over 8,192 bytes counts in ``FLAG_MALFORMED_LINE``
as usual.

Throughput
~~~~~~~~~~

An HTTP/2 flow takes one input beat per cycle when the beat holds at most two
frame headers, starts at most one header field per cycle, and sends up to 32
decoded bytes per cycle from the static table, the table copy, raw literals
and DATA. A Huffman string decodes at 64 coded bits per cycle or more (8 or
more bytes per cycle for text of 5-bit to 8-bit codes, down to 2 for 30-bit
codes). Extra cycles are counted in ``SLOW_H2``: a third frame header in a
beat, a second field start in a cycle, each cycle of a Huffman string beyond
the first, a table read that meets a table write, and each end injected at
a connection's close, abort, reopen or connection error. HPACK expands a
header block many times over (a one-byte index can name a 4,000-byte
entry), so under a header-heavy load the classifier's 32 decoded bytes per
cycle are the limit and ``s_axis_seg`` waits for it. ``H2_DECODED_BYTES``
counts the request bytes sent on.

Examples
~~~~~~~~

The requests of RFC 7541 Appendix C.3 sent as three HEADERS frames with
END_STREAM and END_HEADERS on streams 1, 3 and 5 of one connection, with
``HPACK_SLOT`` 4,096 and ``VHOST_CTRL`` 0. The copy after each (newest first,
size) is the table that the RFC gives.

======= ============================================== =====================================
Stream  Emitted text (sections as in the table above)  Copy after the request
======= ============================================== =====================================
1       ``GET`` SP ``/`` SP ``host: www.example.com``  [1] ``:authority: www.example.com``,
        LF                                             size 57
3       ``GET`` SP ``/`` SP ``host: www.example.com``  [1] ``cache-control: no-cache``,
        LF ``cache-control: no-cache`` LF              [2] ``:authority``, size 110
5       ``GET`` SP ``/index.html`` SP ``host:          [1] ``custom-key: custom-value``,
        www.example.com`` LF ``custom-key:             [2] ``cache-control``, [3]
        custom-value`` LF                              ``:authority``, size 164
======= ============================================== =====================================

The three verdicts carry request numbers 0, 1 and 2, the ``h2`` bit and
stream IDs 1, 3 and 5. Appendix C.4 sends the same requests with Huffman
strings. On a second connection they give the same text, copies and
verdicts. With ``HPACK_SLOT`` 256 the copies hold the same entries, because
no copy exceeds 164 bytes. With ``:authority`` evicted from a smaller copy
(not possible at 256, shown here for the rule), the third request's
``:authority`` reference (index 63) would emit nothing and flag
HPACK_UNRESOLVED.

An upload on stream 1 (HEADERS without END_STREAM, ``content-type:
application/x-www-form-urlencoded``), then a GET on stream 3 with END_STREAM,
then DATA ``a=1+2`` with END_STREAM on stream 1, all in one segment: stream 1
takes the connection's context, stream 3 a stream context. The GET's verdict
leaves first with request number 0, and the upload's follows with request
number 1 and the body ``a=1 2`` scored as BODY.

A fifth concurrent upload (four already listed): its header block is scored,
and its verdict leaves at the block's end with UNINSPECTED. Its DATA is
skipped and counted, and its trailers (HEADERS with END_STREAM) are decoded
without output, so the copy stays in step and no error follows.

Dictionary ECC and scrubbing
----------------------------

Every 72-bit dictionary word is stored as an 80-bit codeword of a Hsiao
single-error-correcting, double-error-detecting code. Codeword bits 71:0 are
the data bits, unchanged, and bit 72 + j is check bit j (j = 0 to 7). Each
codeword bit has a column of the H matrix, an 8-bit value: data bit i has the
column given in the table below, and check bit j has the column ``1 << j``.
Every data column has three or five bits set, and every check bit covers 31
data bits.

Encoding. Check bit j is the XOR of the data bits whose column has bit j set.

Decoding. The syndrome of a stored codeword is the XOR of the columns of all
its set bits, which is zero for a codeword as encoded. A zero syndrome is
clean. A syndrome equal to the column of codeword bit k is a corrected word:
bit k is flipped back (when k is a check bit, the data are unchanged). Any
other syndrome, which includes every double error, is uncorrectable, and the
word's data count as all zeros.

.. include:: ecc_columns.rst

The column of data bit i, as a hex value, so data bit 0 is covered by check
bits 0, 1 and 2. For example the word with only data bit 0 set is stored with
check bits 0, 1 and 2 set, as codeword ``0x07 << 72 | 1``. A stored copy with
data bit 0 and check bit 3 flipped has the syndrome ``0x07 ^ 0x08 = 0x0F``,
which is no column, so it is uncorrectable.

Lanes and copies. Each of the ``LANES`` lookup lanes holds a copy of both
images, and a token or bigram is looked up in the copy of one lane. A lane
group fills lanes from lane 0 upward in stream order, a bigram right after
its second token, so a request with one kept token, sent while the block is
idle, is looked up in lane 0. Otherwise which lane reads a lookup is free. A lookup reads three words (one per partition) and
each is decoded on its own.

Injection. While ``ECC_INJECT.ENABLE`` is set, every partition word that the
loader writes is stored in the lanes of ``ECC_INJECT.LANES`` (bit n for lane
n) with codeword bit ``FIRST`` flipped, and with bit ``SECOND`` flipped too
when ``DOUBLE`` is set. Other lanes get the codeword as encoded. A position of
80 or more flips nothing, and two equal positions cancel. Codebook writes are
not affected.

Scrubbing
~~~~~~~~~

The scrubber reads every word of every valid image in the background,
repairs copies that are not clean from a lane whose copy decodes, and
reports what it finds. Its walk goes through the addresses 0 to
2^DICT_ADDR_WIDTH - 1, and at each address through image 0 then image 1,
skipping an image whose valid bit is clear at that moment. Each step of the
walk is a visit to one address of one image, in all lanes and all three
partitions at once. A visit to the last address of the last valid image
completes a pass (``SCRUB_PASSES``), and the walk starts again at address 0.
While no image is valid, or ``SCRUB_CTRL.ENABLE`` is clear, the scrubber
makes no visit. ``SCRUB_STATUS`` gives the address and image of the visit in
progress, or of the next one.

Slots. A scrub access (read or write) takes one slot: a cycle in which the
dictionary memories serve no lane group. The scrubber becomes due
``INTERVAL`` cycles after its previous slot, or after the last cycle of
reset, or after the write that set ``ENABLE`` (an ``INTERVAL`` of 0 acts as
1). On an idle block its reads are therefore ``INTERVAL`` cycles apart, but
at least three, because a visit starts once the previous visit's read
results are back. While only image 1 is valid they are at least four apart,
because the walk spends a cycle passing over image 0. The first read after
reset reaches the memories ``INTERVAL`` + 1 cycles after the last cycle of
reset, because a read reaches them one cycle after the cycle that claims
it. A due scrubber takes the next cycle without a lane group. If none comes
within 64 cycles, it holds the lane scheduler for one cycle, which issues no
lane group in that cycle, and takes the slot that this makes
(``SCRUB_HOLDS`` counts the hold cycles). A due scrubber therefore always
gets its slot within 65 cycles, and a hold costs at most one cycle per
interval. Scrub reads never reach scoring or the verdicts.

Visit. The visit's first slot reads the address in every lane and decodes
every copy. For each partition, the reference is the codeword of the lowest
lane whose copy decodes (clean, or corrected with its bit flipped back).

1. A partition in which no lane's copy decodes is uncorrectable. It is counted
   once in ``SCRUB_UNCORR`` and logged, and left as it is, because only
   software can repair it by reloading the image.
2. Every copy that is not clean, in a partition that has a reference, is
   logged as corrected. When there is no such copy, the visit ends after its
   first slot.
3. Otherwise, in a second slot, the reference codeword is written into every
   lane whose copy was not clean, each in its partition, and each copy
   written is counted in ``SCRUB_WRITTEN``.
4. In a third slot the address is read again. Every copy written in the
   second slot that is still not clean is a persistent fault (a stuck bit,
   for example). It is counted in ``SCRUB_PERSIST`` and logged, and the visit
   ends.

The second and third slots each wait until the scrubber is due again, like
any other slot. When a loader write to the visit's image reaches the
memories after the first read and before the third, the rest of the visit
is dropped (no write, no re-read, nothing counted or logged for them),
because the word may have been rewritten, and the walk moves on. The next
pass finds the word again if it is still bad.

Loader writes and scrub slots never meet on a memory: a loader write to an
image that a scrub slot uses in the same cycle is delayed by one cycle, and
``s_axi_dict`` can back-pressure for it. Lookups never meet scrub slots,
because a slot holds no lane group. A write-back writes a word's correct
value, so it is safe on the active image, on an inactive one and during a
commit.

Error log
~~~~~~~~~

``ECC_LOG`` holds one error, from a lookup or from the scrubber. Each cycle,
the errors of that cycle are ordered by kind (uncorrectable first, then
persistent, then corrected), then by source (lookup first), then by lane,
then by partition, and the first is the candidate. An error of a lookup is
one word of one lane that is corrected or uncorrectable. An error of the
scrubber is one copy logged as corrected or persistent, or one uncorrectable
partition (reported as lane 0, with lane 0's syndrome).

- When the entry is empty (``VALID`` clear), the candidate is written into
  it, and ``OVERFLOW`` is set when the cycle had more than one error.
- When the entry holds a corrected or persistent error and the candidate is
  uncorrectable, the candidate replaces it and ``OVERFLOW`` is set.
- Otherwise the entry is kept and ``OVERFLOW`` is set.

Writing ECC_LOG with bit 0 set clears the whole entry, ``OVERFLOW``
included. An error in the same cycle as the clear is logged into the
cleared entry. A read in the cycle in which the entry changes returns the
old or the new entry, never a mix of the two.

===== ============ ==================================================
Bits  Field        Meaning
===== ============ ==================================================
0     ``VALID``    The entry holds an error
1     ``OVERFLOW`` An error was not logged, or replaced the entry
3:2   ``KIND``     1 corrected, 2 persistent, 3 uncorrectable
4     ``SOURCE``   0 lookup, 1 scrubber
7:5   ``LANE``     Lane of the copy
8     ``IMAGE``    Image
10:9  ``PART``     Partition, 0 to 2
21:11 ``ADDRESS``  Word index in the partition
29:22 ``SYNDROME`` Syndrome of the copy (of the re-read for a persistent
                   fault)
31:30 reserved     Zero
===== ============ ==================================================

Counting. ``ECC_CORRECTED`` and ``ECC_UNCORR`` count words, not tokens: a
token whose words are corrected in two partitions adds 2. ``IRQ_ECC_UNCORR``
is raised in the cycle of any uncorrectable error and ``IRQ_ECC_CORR`` in the
cycle of any corrected or persistent one, whatever the log does.

An image must be written in full before its first commit, as the dictionary
builder does, because a word never written since power-up may read as
uncorrectable.

Scoring and decision
--------------------

Each of the eight class scores is a 32-bit sum that saturates at
2^32 - 1. A request in which any score saturated is flagged SATURATED. The
token count is the number of the request's kept tokens, saturating at
65,535.

The effective score of class c is its score when the score is at least
``THRESH[c]``, and zero otherwise. The winning class is the lowest class
with the largest effective score, so a request whose effective scores are
all zero is class 0. ATTACK is set when the winner is not class 0. The
classes are 0 valid, 1 XSS, 2 SQL injection, 3 LDAP injection, 4 XPath
injection, 5 path traversal, 6 command execution and 7 SSI, as in the
reference paper, section 2.2.

Early verdict
-------------

A long request (a large form body, a long header block, a slow client) can
be judged before its last byte arrives. At the end of a segment that leaves
a request open, the block judges the request on the tokens counted so far,
by the rule of Scoring and decision. When the winning class is enabled in
``EARLY_CTRL``, the request's verdict leaves at once, flagged EARLY, and the
request's end later sends none. The host acts on a flow between its
segments, so one check per segment gives it the verdict as early as it can
use it, and the outcome does not depend on timing.

``EARLY_CTRL`` has one enable bit for each attack class, bit c for class c
(1 to 7). Bit 0 is read-only 0, because class 0 (valid) is never final
before a request ends, so a write of 0x01 leaves the register at 0. It
resets to 0, and while it is 0 no check is made and the block behaves as in
release 1.2.

Checks. While ``EARLY_CTRL`` is nonzero, a check is made at the end of
every segment after which a request of the flow is open. The end of a
segment is its beat with ``last``, or the empty beat with which a framing
repair closes it. An expire beat of the release sweep that ends no request
is a segment of its own, so it has a check too. There is no check when no
request is open after the segment: between requests, after a close or an
abort (the request ends with TRUNCATED instead), in a muted request (the
rest of a request cut as MALFORMED_LINE or ended by the sweep) and in a
discarded flow. A check on a request that already had its early verdict
sends nothing.

What a check counts. The request's scores, token count and flags at a check
are those of its tokens that ended before the segment end, which are
exactly the tokens whose end the normalized bytes sent so far already show.
A token is still open, and is counted later, when

- its last byte is the last normalized byte of the segment, so the byte
  that ends it (a delimiter, a section change or the request's end) is yet
  to come, or
- the byte that ends it is held back by the normalizer at the segment end,
  because the flow's next bytes could still change it. A byte is held
  exactly while later bytes of its run could still decode it differently:
  an incomplete percent escape (``%`` or ``%4``), with ``PCT_NESTED`` an
  escape whose second level is still open (``%25`` or ``%25%3``), with
  ``UTF8_OVERLONG`` an incomplete overlong form (``\xC0``, ``\xE0\x80``),
  and with ``HTML_ENTITY`` an incomplete reference (``&``, ``&l``, ``&#``,
  ``&#6``, ``&#x2``, up to seven decimal or six hex digits). A byte leaves
  as soon as nothing later in its run can change it. Held bytes join the
  flow's next segment, so a request's final scores are the same with or
  without checks.

The scores, ``DICT_ERROR`` and ``SATURATED`` at a check cover exactly these
tokens, the token count counts them, and ``ENCODED`` is set when a sequence
of the request has been decoded by the segment end, even when the byte it
gave is still held (``%2526`` with ``PCT_NESTED`` and ``HTML_ENTITY`` gives a
held ``&``, and the check has ``ENCODED``). ``NO_DICT`` is as for the request,
and a NO_DICT request scores zero, so it never gets an early verdict.

Early verdict record. When a check's winning class c has its bit set in
``EARLY_CTRL``, the request gets its verdict now: the usual record with the
flow, request number, class c, ATTACK, the image, the token count and
scores of the check, its flags as above, and flag 10, EARLY. Flags that
only an end can set (TRUNCATED to MALFORMED_LENGTH) are never set in an
early verdict. A check whose winner is class 0 or a class whose bit is
clear sends nothing, and a later check of the same request may still fire.

After an early verdict. The request goes on as before: its later tokens are
looked up and counted toward its scores, and it keeps its image reference,
because its lookups go on in that image. Its end, whatever ends it (its
last byte, a close, an abort, a reopen, the release sweep or a line cut as
MALFORMED_LINE), sends no verdict, releases the image reference and counts
in ``EARLY_ENDED``. The end's flags (TRUNCATED or MALFORMED_LINE, for
example) appear in no verdict, so they count in no flag counter and raise
no interrupt. Every request still gets exactly one verdict, and the
verdicts of a flow still leave in request order, because a check only ever
judges the flow's open request, whose earlier requests have all ended.

Examples, with ``EARLY_CTRL`` = 0x04 (SQL injection) and default
delimiters:

- Request 7 of flow 0x2A1 is a form POST with a 1,500-byte body sent as
  segment S1 (1,460 bytes, with ``q=1%27+union+select+password`` near its
  start) and segment S2 (the last 40 bytes). At the end of S1 the request
  scores class 2, so its verdict leaves then: request 7, class 2, ATTACK,
  EARLY, with the tokens of S1. At the end of S2 nothing leaves and
  ``EARLY_ENDED`` counts 1. Request 8 of the flow gets its own verdict as
  usual.
- S1 ends with ``...&user=admin``. The token ``admin`` is still open at the
  check, because its delimiter may be in S2. If S2 starts with ``&``, the
  token ends at S2's first byte and is counted at S2's check or end.
- S1 ends with ``id=x%2`` and S2 starts with ``7or+1=1``. The escape is held,
  so ``x`` is still open at S1's check. In S2, ``%27`` decodes to ``'``,
  which ends ``x``.
- With ``HTML_ENTITY`` set, S1 ends with ``name=joe&``. The ``&`` could start
  a reference, so it is held and ``joe`` is still open at the check. With
  ``HTML_ENTITY`` clear, ``&`` is sent and, being a delimiter, ends ``joe``,
  which is counted at the check.
- S1 scores class 0, or class 5 with bit 5 clear: S1's check sends nothing.
  S2 ends the request, which gets its verdict at the end as usual, even when
  its final winner is class 2.
- S1's check fires, then the flow is closed with an empty beat before S2's
  bytes arrive. The close ends the request with TRUNCATED, which sends no
  verdict, and counts in ``EARLY_ENDED``.

Changing the setting. ``EARLY_CTRL`` and ``THRESH`` writes take effect
between two beats, like every configuration write, and their order against
the checks and ends in flight is free. A segment that ends around an
``EARLY_CTRL`` write may be checked or not, and each check or end is judged
wholly under the old or wholly under the new setting. Whatever the timing,
no verdict is lost or sent twice, and every request still gets exactly one.
Software changes these registers between requests when it needs an exact
result.

Latency and throughput. With ``m_axis_verdict_tready`` held high and the
input within the first throughput target's load, an early verdict leaves
within 48 cycles of the cycle in which its segment's last beat was accepted
(checks at injected repair and expire beats are not timed). A check adds at
most one step per segment. In a beat that would hold more than four
request ends and checks the framer takes its usual extra cycle
(``SLOW_FRAMER``), and the lane scheduler takes one where more than two
would meet in one lane group (``SLOW_LANES``).

Verdict record
--------------

Every request gets exactly one verdict (muted requests at their cut, and
a request with an early verdict at the segment end that sent it), and the
verdicts of one flow leave in request order. Verdicts of different
flows leave in the order in which their requests ended on ``s_axis_seg``,
except that the order between a verdict of an HTTP/1.1 flow and one of an
HTTP/2 flow is free, because the two are framed side by side.
With ``m_axis_verdict_tready`` held high and the input within the first
throughput target's load, a verdict leaves within 48 cycles of the cycle in
which the request's last byte (or its close or expire beat) was accepted.

======= =============== ===============================================
Bits    Field           Meaning
======= =============== ===============================================
15:0    ``flow``        Flow ID, zero-extended
31:16   ``request``     Request number within the flow
34:32   ``class``       Winning class
35      ``attack``      Winner is not class 0
36      ``image``       Image the request held (0 when NO_DICT)
40:37   ``vhost``       Vhost used (see Virtual hosts)
41      ``host_seen``   The request had a Host key
42      ``host_match``  The key matched an alias
46:43   ``host_vhost``  Vhost the key named, 0 without a key
47      reserved        Zero
63:48   ``tokens``      Kept tokens, saturating
80:64   ``flags``       See below
81      ``h2``          The request came on an HTTP/2 connection
112:82  ``stream``      HTTP/2 stream ID, 0 for HTTP/1.1
127:113 reserved        Zero
383:128 ``scores``      Score of class c in bits 128 + 32c + 31 : 128 + 32c
======= =============== ===============================================

==== ================ ============================================
Flag Name             Set when
==== ================ ============================================
0    TRUNCATED        Ended by close, abort or release sweep
1    ABORTED          Ended by abort
2    EXPIRED          Ended by the release sweep
3    MALFORMED_LINE   A line was longer than 8,192 bytes
4    MALFORMED_CHUNK  A chunk-size line or chunk ending was bad
5    MALFORMED_LENGTH The body length was bad
6    DICT_ERROR       A dictionary word read for it was uncorrectable
7    SATURATED        A class score saturated
8    NO_DICT          No image was active at its first byte
9    ENCODED          A second-level escape, an overlong sequence or
                      a character reference was decoded in it
10   EARLY            Sent at a segment end, before the request
                      ended (see Early verdict)
11   VHOST_MISMATCH   Its Host key named another vhost than the one
                      it used
12   HOST_DUPLICATE   It had a second Host field line
13   VHOST_ABSENT     Its vhost was not in its image's vhost mask,
                      so it used vhost 0
14   H2_ERROR         HTTP/2 request or connection error (see HTTP/2)
15   HPACK_UNRESOLVED A dynamic table reference was not resolved
16   UNINSPECTED      No context or no stream list entry, so its
                      header block or body was not scored
==== ================ ============================================

Registers
---------

``s_axil`` addresses are byte addresses of 32-bit registers. Byte strobes
are ignored: a write sets the whole register. Writes to read-only registers
and counters are ignored and answer OKAY. An address not listed answers
SLVERR on read or write, is counted in ``REG_ERRORS`` and raises
``IRQ_REG_ERROR``. Reads of write-only registers return 0. Bits outside a
register's fields read as 0, and writes to them are ignored. A configuration
write takes effect between two beats of the payload stream, and its order
against beats already accepted is free. Software changes ``DELIM_CLASS``,
``SECTION_MASK``, ``MIN_TOKEN_LEN``, ``NORM_CTRL``, ``EARLY_CTRL``,
``THRESH``, ``VHOST_CTRL`` and the alias registers between requests when it
needs an exact result. ``H2_CTRL`` acts at flow starts, and
``H2_TABLE_LIMIT``, ``H2_MAX_FRAME`` and ``H2_LIST_LIMIT`` are sampled when a
size update, a frame header or a field is checked, so software changes them
while no HTTP/2 connection is open when it needs an exact result.

======== ================== ====== ========== ==========================================
Address  Name               Access Reset      Fields
======== ================== ====== ========== ==========================================
0x000    ``ID``             RO     0x544A5707 Block identifier and version
0x004    ``CONTROL``        RW     0          Bit 1 COUNTER_CLEAR (write 1 to clear all
                                              counters, reads 0); bit 0 reserved
0x008    ``STATUS``         RO     0          Bit 0 COMMIT_PENDING, bit 1 RELEASE_BUSY,
                                              bit 2 LOADER_BUSY
0x010    ``DICT_COMMIT``    WO     --         Bit 0 image to commit
0x014    ``DICT_ACTIVE``    RO     0x80000000 Active image number, or 0x80000000 (none)
0x018    ``DICT_RELEASE``   WO     --         Bit 0 = 1 starts a release sweep
0x01C    ``DICT_VALID``     RO     0          Bit i: image i valid
0x020    ``DICT_REFCOUNT0`` RO     0          Requests holding image 0 (16 bits)
0x024    ``DICT_REFCOUNT1`` RO     0          Requests holding image 1 (16 bits)
0x030    ``IRQ_STATUS``     RW1C   0          Interrupt causes, write 1 to clear
0x034    ``IRQ_ENABLE``     RW     0          Interrupt enables
0x040    ``SECTION_MASK``   RW     0x1F       Bit per section: LINE 0, URI 1, QUERY 2,
                                              HDR 3, BODY 4
0x044    ``MIN_TOKEN_LEN``  RW     1          Bits 15:0
0x048    ``NORM_CTRL``      RW     0          Bit 0 PCT_NESTED, bit 1 UTF8_OVERLONG,
                                              bit 2 HTML_ENTITY (see Normalization)
0x04C    ``EARLY_CTRL``     RW     0          Bits 7:1 enable class c's early verdict,
                                              bit 0 reads 0 (see Early verdict)
0x050    ``SCRUB_CTRL``     RW     0x10000001 Bit 0 ENABLE, bits 31:16 INTERVAL (cycles)
0x054    ``SCRUB_STATUS``   RO     0          Bits 10:0 ADDRESS, bit 16 IMAGE, bit 17
                                              VISIT (a visit is in progress)
0x058    ``ECC_INJECT``     RW     0          Bits 6:0 FIRST, bits 14:8 SECOND, bit 15
                                              DOUBLE, bits 23:16 LANES, bit 31 ENABLE
0x05C    ``ECC_LOG``        RW1C   0          Error log entry, see below; write 1 to bit 0
                                              to clear it
0x060    ``VHOST_CTRL``     RW     0          Bit 0 ENABLE (see Virtual hosts)
0x064    ``FLOW_BIND``      WO     --         Bits 11:0 flow (bits from FLOW_ID_WIDTH up
                                              ignored), bits 19:16 vhost, bit 30 HTTP2,
                                              bit 31 BIND (1 binds, 0 cancels); answered
                                              once stored
0x080+4c ``THRESH[c]``      RW     0          Class c threshold, c = 0 to 7
0x0C0    ``H2_CTRL``        RW     0          Bit 0 ENABLE (see HTTP/2)
0x0C4    ``HPACK_SLOT``     RW     4096       Table slot bytes: 256, 512, 1024, 2048 or
                                              4096; SLVERR while a slot is held
0x0C8    ``H2_TABLE_LIMIT`` RW     4096       Largest dynamic table size update accepted,
                                              bits 31:0
0x0CC    ``H2_MAX_FRAME``   RW     16384      Largest frame payload, bits 23:0
0x0D0    ``H2_LIST_LIMIT``  RW     65536      Largest header list, bits 31:0
0x100+8n ``ALIAS_KEY[n]``   RW     0          Alias n's 32-bit key, n = 0 to 31
0x104+8n ``ALIAS_VHOST[n]`` RW     0          Bit 31 VALID, bits 3:0 VHOST
0x400+4b ``DELIM_CLASS[b]`` RW     table      Bits 5:0, b = 0 to 255 (see Tokenization)
0x800+8k ``COUNTER[k]``     RO     0          Low word; reading it latches the high word
0x804+8k ``COUNTER[k]`` hi  RO     0          High word latched by the last low read
======== ================== ====== ========== ==========================================

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. Each
cause sets its status bit in the cycle the event happens, whatever the
enable.

=== ==================== ===========================================
Bit Cause                Event
=== ==================== ===========================================
0   ``IRQ_FRAMING``      A segment framing error was repaired
1   ``IRQ_DICT_REFUSED`` A dictionary burst was refused or malformed
2   ``IRQ_REG_ERROR``    An unmapped register address was accessed
3   ``IRQ_ECC_UNCORR``   A lookup read an uncorrectable word, or the
                         scrubber found a word that no lane can decode
4   ``IRQ_SATURATED``    A verdict with SATURATED left
5   ``IRQ_MALFORMED``    A verdict with a MALFORMED flag left
6   ``IRQ_COMMIT_DONE``  A commit took effect
7   ``IRQ_RELEASE_DONE`` A release sweep finished
8   ``IRQ_ECC_CORR``     A lookup corrected a word, or the scrubber found
                         a copy to repair or a persistent fault
=== ==================== ===========================================

Counters are 64 bits and never wrap in practice. Verdict counters count as
a verdict leaves on ``m_axis_verdict``, early verdicts included.

==== ========================== =====================================================
k    Counter                    Counts
==== ========================== =====================================================
0-7  ``VERDICTS[c]``            Verdicts whose winning class is c
8-16 ``FLAG[f]``                Verdicts with flag f (f = 0 to 8; flags 9 to 16 are
                                counters 39, 41, 47 to 49 and 63 to 65)
17   ``IMPLICIT_OPENS``         Segments that opened a flow without ``open``
18   ``FRAMING_REPAIRS``        Repaired segment framing errors
19   ``DISCARDED_BYTES``        Muted and discarded bytes
20   ``DICT_REFUSED``           Refused or malformed dictionary bursts
21   ``REG_ERRORS``             Unmapped register accesses
22   ``BYTES``                  Payload bytes accepted (``tkeep`` bits set)
23   ``REQUESTS``               Verdicts
24   ``TOKENS``                 Kept tokens, NO_DICT requests' included (bigrams not
                                included)
25   ``INPUT_STALLS``           Cycles with ``s_axis_seg_tvalid`` high and ready low
26   ``SLOW_FRAMER``            Extra framer cycles (full-rate exceptions)
27   ``SLOW_TOKENIZER``         Extra tokenizer cycles
28   ``SLOW_LANES``             Extra lane scheduler cycles
29   ``SLOW_INGRESS``           Cycles spent injecting repair, reopen or expire beats,
                                or storing a flow binding
30   ``SLICE_WAITS``            Cycles a stage waited for its context write-back
31   ``ATTACKS``                Verdicts with ATTACK
32   ``ECC_CORRECTED``          Corrected words read by lookups
33   ``ECC_UNCORR``             Uncorrectable words read by lookups
34   ``SCRUB_WRITTEN``          Copies written back by the scrubber
35   ``SCRUB_PERSIST``          Persistent faults found by the scrubber
36   ``SCRUB_UNCORR``           Partition words that no lane could decode, found by the
                                scrubber
37   ``SCRUB_PASSES``           Completed scrub passes
38   ``SCRUB_HOLDS``            Cycles in which the scrubber held the lane scheduler
39   ``FLAG_ENCODED``           Verdicts with flag 9, ENCODED
40   ``SLOW_NORMALIZER``        Cycles in which the normalizer held its input because
                                carried sequences left it more than two beats to send
41   ``FLAG_EARLY``             Verdicts with flag 10, EARLY
42   ``EARLY_ENDED``            Ends of requests that had an early verdict (no verdict
                                sent)
43   ``BIGRAMS``                Bigrams sent to lookup
44   ``HOST_MATCHED``           Verdicts whose Host key matched an alias
45   ``HOST_UNMATCHED``         Verdicts with a Host key that matched no alias
46   ``BINDINGS``               Flow bindings consumed by a flow start
47   ``FLAG_VHOST_MISMATCH``    Verdicts with flag 11, VHOST_MISMATCH
48   ``FLAG_HOST_DUPLICATE``    Verdicts with flag 12, HOST_DUPLICATE
49   ``FLAG_VHOST_ABSENT``      Verdicts with flag 13, VHOST_ABSENT
50   ``H2_CONNECTIONS``         Flow starts that took the HTTP/2 path
51   ``H2_FRAMES``              HTTP/2 frame headers completed
52   ``H2_DECODED_BYTES``       Request bytes sent on from HTTP/2 connections
53   ``H2_SKIPPED_DATA``        Data bytes of skipped DATA frames, without the pad
                                length byte and padding
54   ``HPACK_UNRESOLVED``       Unresolved dynamic table references
55   ``H2_NO_SLOT``             Connections that found no free table slot
56   ``H2_NO_CONTEXT``          UNINSPECTED requests (no context, or the stream list
                                full)
57   ``H2_ERR_PREFACE``         Connection errors: bad preface
58   ``H2_ERR_FRAME``           Connection errors: frame length, type, stream or
                                padding rules
59   ``H2_ERR_HPACK``           Connection errors: HPACK decoding
60   ``H2_ERR_REQUEST``         Request errors: malformed fields and trailers
61   ``H2_ERR_LIST``            Request errors: header list over ``H2_LIST_LIMIT``
62   ``SLOW_H2``                Extra HTTP/2 cycles (full-rate exceptions)
63   ``FLAG_H2_ERROR``          Verdicts with flag 14, H2_ERROR
64   ``FLAG_HPACK_UNRESOLVED``  Verdicts with flag 15, HPACK_UNRESOLVED
65   ``FLAG_UNINSPECTED``       Verdicts with flag 16, UNINSPECTED
==== ========================== =====================================================

Where operations meet
---------------------

================================================ ================================================
Case                                             Outcome
================================================ ================================================
Commit while requests are open                   Open requests keep their image; see Commit
Release sweep and a new segment of the same flow The sweep acts only between segments; a request
                                                 that starts after the sweep passed is untouched
Dictionary write to an image in use              Refused with SLVERR, nothing written
Dictionary write and commit                      See Commit; bursts answered before the commit
                                                 write are included
Configuration write and traffic                  Takes effect between beats; order free
Two commits                                      The second is ignored while the first is pending
Counter read and increment in one cycle          The increment is counted; whether the read sees
                                                 it is free
Several requests ending in one beat              One verdict each, in request order
Verdict port stalled                             Nothing is lost; the stall reaches
                                                 ``s_axis_seg_tready``
Loader write and a scrub slot on one image       The loader write waits one cycle
Loader write after a visit's first read          The rest of the visit is dropped
Commit during a pass                             The walk visits the newly valid image from its
                                                 next address on; the rest of it in the next pass
``DICT_RELEASE`` during a pass                   No effect on the scrubber
``SCRUB_CTRL`` write during a pass               ``ENABLE`` clear drops a visit in progress and
                                                 keeps the walk's place. With ``ENABLE`` kept
                                                 set, the slot already awaited keeps the old
                                                 ``INTERVAL`` and the waits after it use the
                                                 new one
``ECC_INJECT`` write during a burst              Applies to words written after it; a word in
                                                 flight may get either setting
Errors in several lanes, or from lookups and     One candidate per cycle, see Error log; the
the scrubber in one cycle                        counters count every error
``ECC_LOG`` read in the cycle it changes         Old or new entry, never a mix
``ECC_LOG`` clear and a new error in one cycle   The new error is logged
Reset during a visit                             The visit and its write-back are dropped; the
                                                 walk restarts at address 0, image 0; memories
                                                 keep their contents
Escape, overlong sequence or reference split at  Decoded as if contiguous, across beats and
any byte                                         across segments of one flow, whatever other
                                                 flows send in between
Chunk framing inside a sequence                  DROP bytes are removed first; the sequence
                                                 joins up and decodes
Section change or request end inside a sequence  The run ends; the sequence is decoded as far
                                                 as the rules allow (``%25%34`` gives ``%4``,
                                                 ``&#65`` gives ``a``) ahead of the verdict
Close, abort, reopen or MALFORMED_LINE cut       As a request end: the cut sequence is decoded
inside a sequence                                as far as the rules allow, then the verdict
Release sweep reaches a flow that holds a cut    Its request holds the active image, or none is
sequence and ends no request                     open: the sequence is kept and joins the flow's
                                                 next segment
Release sweep ends a request that holds a cut    The sequence is decoded as far as the rules
sequence                                         allow, ahead of the TRUNCATED and EXPIRED
                                                 verdict
``NORM_CTRL`` write while sequences are held     Each sequence decoded wholly under the old or
or in flight                                     the new setting, which one is free; no byte
                                                 lost or duplicated
A check that fires and the request's end in the  The end sends no verdict and counts in
flow's next segment, back to back at full rate   ``EARLY_ENDED``; a check that does not fire
                                                 leaves the end its verdict. One verdict either
                                                 way, in request order
An expire, close, abort, reopen or repair beat   As any end after an early verdict: no verdict,
right after a segment whose check fires          the reference released, ``EARLY_ENDED``
                                                 counted. An expire that ends no request makes
                                                 a check that sends nothing
Two checks of one request in a row (a segment    The first that fires sends the verdict; later
and an expire beat, or short segments)           checks send nothing
``EARLY_CTRL`` or ``THRESH`` written with checks Each check and end judged wholly under the old
and ends in flight                               or the new setting, which one is free; never
                                                 a verdict lost or sent twice; exact between
                                                 requests
Commit, then a release sweep, with early-        The sweep ends them with no verdict and counts
verdicted requests holding the inactive image    them in ``EARLY_ENDED``; the image's reference
                                                 count drains to zero and it can be reloaded
A check with normalizer tails held and a token   The check counts neither; both join the next
open across the segment end                      segment and count there
A commit between two requests of one flow,       Each request scored wholly under the options
switching between an image with bigrams and one  of the image it holds; no bigram joins the two
without                                          requests
A release 1.3 file loaded into an image that     The first accepted burst after the image's
held a bigram image, then committed              commit clears the option word, so the new
                                                 image forms no bigrams
A check between A and B of a bigram              The check counts neither B nor the bigram;
                                                 both count at the next check or the end
A close or abort with B open                     B ends and is charged to the truncated request,
                                                 with its bigram
Option word write and traffic                    Refused while the image is in use, like any
                                                 image write
``FLOW_BIND`` answered while an earlier segment  The binding goes to the flow's next starting
of the flow is still in the pipeline             segment accepted after the answer; segments
                                                 already accepted never take it
``FLOW_BIND`` for a flow that is open            Pending until the flow's next start (an open,
                                                 an implicit open after a close, or an open on
                                                 the open flow)
Two ``FLOW_BIND`` writes for one flow            The second replaces the first; a cancel
                                                 removes it
``FLOW_BIND`` write and the segment that starts  Order free: the segment takes the old or the
the flow accepted between the write and its      new binding
answer
Close, abort or framing repair with a binding    The binding stays pending; only a start
pending                                          consumes it
Reset with bindings pending                      Every pending binding is removed
A commit between two requests of one flow,       Each request scored with the mask of the image
switching between images with different vhost    it holds; a vhost absent from that mask is
masks                                            scored as vhost 0 with VHOST_ABSENT
A release 1.4 file loaded into an image that     The first accepted burst after the image's
held vhosts, then committed                      commit clears the second option word, so only
                                                 vhost 0 is present
``ALIAS_KEY``, ``ALIAS_VHOST`` or ``VHOST_CTRL`` The key of a request in flight is compared
written while requests are in flight             with the old or new table, its Host bytes
                                                 tagged under the old or new ``ENABLE``; every
                                                 request uses one vhost from start to end
Key, request end and the next request's first    The next request uses the vhost that the key
token in one beat                                named (unbound flow)
Release sweep expires a request before its Host  No key: the flow keeps its vhost, and the
line                                             next request uses it
A check before the request's Host line           The early verdict reports no key; the key
                                                 still teaches the flow at the request's end
A flow's new start changes its mode (HTTP/2      The new start may be held at ``s_axis_seg``
to HTTP/1.1 or back) while its previous life's   until the old life's segments have left the
segments are still in the pipeline               front units; both lives' verdicts leave in
                                                 order
A commit between the segments of a split         The request takes the image active when the
HEADERS frame header                             header's last byte is accepted, whatever the
                                                 split; it never mixes images
RST_STREAM after the request's early verdict     The end sends no verdict and counts in
                                                 ``EARLY_ENDED``
Close, abort or reopen with four listed streams  Five verdicts with TRUNCATED (and ABORTED),
and an open header block                         oldest list entry first, then the block's
                                                 request; contexts and slot freed
``HPACK_SLOT`` written while a slot is held      SLVERR; the slot size stays
Reset in the middle of a header block            Every connection, context, slot and copy is
                                                 dropped; no verdict for the open requests
A reference to an entry that the same block      Resolved: the entry was inserted before the
inserted                                         reference is decoded
``H2_CTRL`` cleared while HTTP/2 connections are Open connections stay HTTP/2 until their next
open                                             start
================================================ ================================================
