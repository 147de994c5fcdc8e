"""HTTP/1.1 request builders for the testbench."""

import random

CRLF = b"\r\n"
FORM = b"application/x-www-form-urlencoded"


def _bytes(value):
    return value if isinstance(value, bytes) else value.encode()


def request_head(method, target, headers=(), version=b"HTTP/1.1"):
    lines = [_bytes(method) + b" " + _bytes(target) + b" " + version]
    for name, value in headers:
        lines.append(_bytes(name) + b": " + _bytes(value))
    return CRLF.join(lines) + CRLF + CRLF


def get(target, headers=((b"Host", b"example.com"),)):
    return request_head(b"GET", target, headers)


def post(target, body, form=True, headers=((b"Host", b"example.com"),)):
    body = _bytes(body)
    extra = [(b"Content-Length", str(len(body)).encode())]
    if form:
        extra.append((b"Content-Type", FORM))
    return request_head(b"POST", target, list(headers) + extra) + body


def chunked(target, chunks, trailers=(), form=True, headers=((b"Host", b"example.com"),)):
    extra = [(b"Transfer-Encoding", b"chunked")]
    if form:
        extra.append((b"Content-Type", FORM))
    body = b""
    for chunk in chunks:
        chunk = _bytes(chunk)
        body += b"%x" % len(chunk) + CRLF + chunk + CRLF
    body += b"0" + CRLF
    for name, value in trailers:
        body += _bytes(name) + b": " + _bytes(value) + CRLF
    body += CRLF
    return request_head(b"POST", target, list(headers) + extra) + body


# Random traffic
WORDS = [
    b"index", b"search", b"account", b"profile", b"images", b"static", b"login",
    b"catalog", b"item", b"order", b"basket", b"user", b"page", b"query", b"value",
    b"admin", b"report", b"export", b"download", b"view", b"list", b"detail",
    b"select", b"union", b"script", b"alert", b"passwd", b"etc", b"onload", b"exec",
]
AGENTS = [b"Mozilla/5.0", b"curl/8.4.0", b"python-requests/2.31", b"Wget/1.21"]


def random_word(rng, minimum=4, maximum=10):
    if rng.random() < 0.7:
        word = rng.choice(WORDS)
        if len(word) >= minimum:
            return word
    length = rng.randint(minimum, maximum)
    return bytes(rng.choice(b"abcdefghijklmnopqrstuvwxyz0123456789") for _ in range(length))


def random_request(rng, minimum_token=4, body_chance=0.3, chunk_chance=0.1):
    """Random benign-looking request whose tokens are at least minimum_token bytes."""
    words = lambda count: [random_word(rng, minimum_token) for _ in range(count)]
    path = b"/" + b"/".join(words(rng.randint(1, 3)))
    pairs = list(zip(words(3), words(3)))[: rng.randint(0, 3)]
    query = b"&".join(key + b"=" + value for key, value in pairs)
    target = path + (b"?" + query if query else b"")
    headers = [(b"Host", b"www." + random_word(rng, minimum_token) + b".test"),
               (b"Accept", b"text/html")]
    if rng.random() < 0.5:
        headers.append((b"User-Agent", rng.choice(AGENTS)))
    roll = rng.random()
    if roll < chunk_chance:
        parts = [b"&".join(key + b"=" + value for key, value in zip(words(2), words(2)))
                 for _ in range(rng.randint(1, 3))]
        return chunked(target, parts, headers=headers)
    if roll < chunk_chance + body_chance:
        body = b"&".join(key + b"=" + value for key, value in zip(words(4), words(4)))
        return post(target, body, headers=headers)
    return get(target, headers=headers)


def token_ends_per_window(data, window=32):
    """Largest number of token ends (default delimiters) in any window of the byte string."""
    ends = [i for i in range(len(data)) if not is_delimiter(data[i]) and
            (i + 1 == len(data) or is_delimiter(data[i + 1]))]
    best = 0
    start = 0
    for index, end in enumerate(ends):
        while ends[start] <= end - window:
            start += 1
        best = max(best, index - start + 1)
    return best


_DEFAULT_DELIMITERS = set(range(0x00, 0x21)) | {0x7F} | set(b"\"&'()*+,/:;<=>?[\\]^`{|}")


def is_delimiter(byte):
    return byte in _DEFAULT_DELIMITERS


def default_delim_table():
    return [0x1F if byte in _DEFAULT_DELIMITERS else 0 for byte in range(256)]


def rng_for(seed):
    return random.Random(seed)


# Awkward but legal-looking traffic, and some that is not

def _mixed_case(rng, word):
    return bytes(c ^ 0x20 if 0x61 <= c <= 0x7A and rng.random() < 0.3 else c for c in word)


# Nested escapes, references and overlong forms, whole, cut short and malformed
ENCODED_PIECES = [
    b"%2527", b"%25%32%37", b"%25%34", b"%25%3", b"%252541", b"%25%", b"%2526lt;", b"%2526%2365",
    b"&#39;", b"&#0000039", b"&#x27", b"&#X3C;", b"&#256;", b"&#00000065;", b"&#;", b"&#x;", b"&#6",
    b"&lt;", b"&LT;", b"&amp", b"&quot;", b"&apos;", b"&#x0000041;",
    b"%c0%ae", b"%C1%81", b"%e0%80%af", b"%f0%80%81%81", b"\xc0\xae", b"\xe0\x81", b"\xf0\x80",
    b"\xc0\xa6lt;", b"%26%2365%3B"]


def _escaped(rng, word, encoded=False):
    out = bytearray()
    for c in word:
        roll = rng.random()
        if roll < 0.15:
            out += b"%" + (b"%02X" if rng.random() < 0.5 else b"%02x") % c
        elif roll < 0.18:
            if encoded and rng.random() < 0.7:
                out += rng.choice(ENCODED_PIECES)
            else:
                out += rng.choice([b"%", b"%4", b"%zz", b"%%", b"+", b"%2B", b"%25", b"%e9", b"\xe9"])
        else:
            out.append(c)
    return bytes(out)


def nasty_request(rng, encoded=False):
    """A request with odd escapes, case, line endings and body framing, sometimes malformed.
    With encoded, some escapes are nested escapes, character references or overlong forms."""
    eol = b"\n" if rng.random() < 0.2 else CRLF
    method = rng.choice([b"GET", b"POST", b"post", b"PUT", b"DELETE", b"OPTIONS"])
    path = b"/" + b"/".join(_escaped(rng, _mixed_case(rng, random_word(rng, 1, 8)), encoded)
                            for _ in range(rng.randint(0, 3)))
    if rng.random() < 0.6:
        path += b"?" + b"&".join(_escaped(rng, random_word(rng, 1, 6), encoded) + b"=" +
                                 _escaped(rng, random_word(rng, 1, 12) + b" union" * rng.randint(0, 1),
                                          encoded).replace(b" ", b"+") for _ in range(rng.randint(1, 3)))
        if rng.random() < 0.2:
            path += b"?again=1"
    version = rng.choice([b" HTTP/1.1", b" HTTP/1.0", b"  HTTP/1.1", b"", b" HTTP/1.1\r"])
    lines = [method + b" " + path + version]
    bodies = [b"", b"a=1&b=%27+or+1%3D1", b"<script>alert(1)</script>", b"x" * rng.randint(1, 90),
              b"cmd=cat+%2Fetc%2Fpasswd&q=" + random_word(rng)]
    if encoded:
        bodies += [b"a=1&b=%2527+or+1%253D1", b"&#60;script&#62;alert(1)&#x3C;/script&#x3e;",
                   b"f=%c0%ae%c0%ae%c0%afetc%e0%80%afpasswd", b"q=&lt;svg&gt;&#0000065&#x4"]
    body = rng.choice(bodies)
    form = rng.random() < 0.6
    framing = rng.random()
    headers = [(b"Host", b"h" + random_word(rng, 1, 6) + b".test")]
    if rng.random() < 0.3:
        name = b"X-" + random_word(rng, 1, 5)
        headers.append((name, b"  " + _escaped(rng, random_word(rng), encoded) + b" \t"))
    if form:
        headers.append((rng.choice([b"Content-Type", b"content-type", b"CONTENT-TYPE"]),
                        rng.choice([FORM, FORM.upper() + b"; charset=utf-8", b" " + FORM + b" ;q=1",
                                    b"text/plain"])))
    chunks = None
    if framing < 0.35:
        value = str(len(body)).encode()
        headers.append((b"Content-Length", value))
        if rng.random() < 0.1:
            headers.append((b"Content-Length", rng.choice([value, value + b"0", b"1x", b"", b"99999999999"])))
    elif framing < 0.7:
        coding = rng.choice([b"chunked", b"Chunked", b"gzip, chunked", b"chunked, gzip", b"gzip", b""])
        headers.append((b"Transfer-Encoding", coding))
        if rng.random() < 0.2:
            headers.append((b"Content-Length", b"3"))
        chunks = []
        position = 0
        while position < len(body):
            size = rng.randint(1, 20)
            chunks.append(body[position:position + size])
            position += size
    elif body:
        body = b""
    for name, value in headers:
        lines.append(name + b":" + (b" " if rng.random() < 0.8 else b"") + value)
    head = eol.join(lines) + eol + eol
    if chunks is None:
        return head + body
    text = b""
    for chunk in chunks:
        size = (b"%X" if rng.random() < 0.3 else b"%x") % len(chunk)
        roll = rng.random()
        if roll < 0.1:
            size += b";ext=" + random_word(rng, 1, 4)
        elif roll < 0.13:
            size = rng.choice([b"zz", b"1 2", b"-1", b"100000000"])
        ending = eol if rng.random() < 0.97 else b"X"
        text += size + eol + chunk + ending
    text += b"0" + eol
    if rng.random() < 0.3:
        text += b"trailer: " + random_word(rng) + eol
    return head + text + eol
