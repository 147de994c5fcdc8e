"""Request streams, including broken ones, for the framer's own testbench."""

import tjw_http as http

CRLF = b"\r\n"


def ordinary(rng):
    """One valid request of a random form, with the usual header spellings varied."""
    roll = rng.random()
    if roll < 0.15:
        target = b"/" + http.random_word(rng) + b"?a=" + http.random_word(rng) + b"+b%20c"
        head = b"GET " + target + b" HTTP/1.1\n" + b"Host: x\n\n"
        return head
    if roll < 0.25:
        body = http.random_word(rng) + b"=" + http.random_word(rng)
        name = rng.choice([b"Content-Length", b"content-length", b"CONTENT-LENGTH"])
        head = (b"POST /f HTTP/1.1\r\n" + name + b":  " + str(len(body)).encode() +
                b" \t\r\nContent-Type: Application/X-WWW-Form-Urlencoded; charset=utf-8\r\n\r\n")
        return head + body
    if roll < 0.35:
        chunks = [bytes(rng.choice(b"abc=&+%\r\n") for _ in range(rng.randint(1, 40)))
                  for _ in range(rng.randint(1, 4))]
        body = b""
        for chunk in chunks:
            size = b"%x" % len(chunk) if rng.random() < 0.5 else b"%X" % len(chunk)
            extension = rng.choice([b"", b";name=value", b" ", b"\t;x"])
            ending = rng.choice([CRLF, b"\n"])
            body += b"00" + size + extension + ending + chunk + ending
        body += b"0" + CRLF + rng.choice([b"", b"X-Trailer: 1\r\n"]) + CRLF
        coding = rng.choice([b"chunked", b"gzip, chunked", b" CHUNKED ", b"gzip,\tchunked"])
        return (b"POST /c?q=1 HTTP/1.1\r\nTransfer-Encoding: " + coding +
                b"\r\nContent-Length: 99\r\n\r\n" + body)
    return http.random_request(rng, minimum_token=1, body_chance=0.3, chunk_chance=0.2)


def broken(rng):
    """One request that breaks a framing rule, or a valid one with odd spelling."""
    cases = [
        b"POST /a HTTP/1.1\r\nContent-Length: 12x\r\n\r\nbody",
        b"POST /a HTTP/1.1\r\nContent-Length: 4294967296\r\n\r\nbody",
        b"POST /a HTTP/1.1\r\nContent-Length: 4294967295\r\n\r\nbody",
        b"POST /a HTTP/1.1\r\nContent-Length: 3\r\nContent-Length: 4\r\n\r\nabcd",
        b"POST /a HTTP/1.1\r\nContent-Length: 4\r\ncontent-length: 0004\r\n\r\nabcd",
        b"POST /a HTTP/1.1\r\nContent-Length:\r\n\r\n",
        b"POST /a HTTP/1.1\r\nContent-Length: 1 2\r\n\r\nab",
        b"POST /a HTTP/1.1\r\nContent-Length : 2\r\n\r\nab",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked, gzip\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked,\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chun ked\r\n\r\n3\r\nabc\r\n0\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\nTransfer-Encoding: gzip\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: gzip\r\nTransfer-Encoding: chunked\r\n\r\n"
        b"2\r\nab\r\n0\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\nzz\r\nab\r\n0\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n2x\r\nab\r\n0\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n100000000\r\nab\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n0ffffffff\r\nab",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n2\r\nabX\r\n0\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n2\r\nab\rX\n0\r\n\r\n",
        b"POST /a HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n\r\n",
        b"POST /a HTTP/1.1\r\nContent-Type: application/x-www-form-urlencoded\r\n"
        b"Content-Type: text/plain\r\nContent-Length: 3\r\n\r\na+b",
        b"POST /a HTTP/1.1\r\nContent-Type: application/x-www-form-urlencoded\r;x\r\n"
        b"Content-Length: 3\r\n\r\na+b",
        b"POST /a HTTP/1.1\r\nContent-Type: \r application / x-www-form-urlencoded \r\n"
        b"Content-Length: 3\r\n\r\na+b",
        b"GET\r\n\r\n",
        b" /x\r\n\r\n",
        b"GET /a?b?c HTTP/1.1 extra  words\rX\r\n\r\n",
        b"A\n\n",
        b"GET / HTTP/1.1\r\n\r\r\n",
        b"GET / HTTP/1.1\r\nX: \r\n\r\n",
    ]
    return rng.choice(cases)


def long_line(rng):
    """A request with one line near the 8,192-byte limit."""
    length = rng.choice([8190, 8191, 8192, 8193, 8200])
    where = rng.choice(["uri", "header", "chunk", "trailer"])
    if where == "uri":
        return b"GET /" + b"u" * (length - 15) + b" HTTP/1.1\r\n\r\n"
    if where == "header":
        return b"GET / HTTP/1.1\r\nX-Long: " + b"h" * (length - 8) + b"\r\n\r\n"
    if where == "chunk":
        return (b"POST / HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n1;" + b"e" * (length - 3) +
                b"\r\nA\r\n0\r\n\r\n")
    return (b"POST / HTTP/1.1\r\nTransfer-Encoding: chunked\r\n\r\n0\r\nT: " +
            b"t" * (length - 3) + b"\r\n\r\nGET /next HTTP/1.1\r\n\r\n")


def stream(rng, count, errors=0.0, noise=0.0):
    """Pipelined requests with optional blank lines, errors and random byte damage."""
    data = b""
    for _ in range(count):
        if rng.random() < 0.2:
            data += rng.choice([CRLF, b"\n", b"\r\r\n"])
        request = broken(rng) if rng.random() < errors else ordinary(rng)
        if noise and rng.random() < noise:
            request = bytearray(request)
            for _ in range(rng.randint(1, 3)):
                request[rng.randrange(len(request))] = rng.choice(b"\r\n :;,0f\tx")
            request = bytes(request)
        data += request
    return data


def segments(data, rng, low=1, high=200):
    """Cut a flow's bytes into segments of random length."""
    cuts = []
    position = 0
    while position < len(data):
        size = rng.randint(low, high)
        cuts.append(data[position:position + size])
        position += size
    return cuts or [b""]


def beats(segment, rng, holes=0.3):
    """Cut a segment into beats, each as (tdata, tkeep, kept bytes)."""
    result = []
    position = 0
    while True:
        count = 32
        if rng.random() < holes:
            count = rng.randint(0, 32)
        chunk = segment[position:position + count]
        position += len(chunk)
        lanes = sorted(rng.sample(range(32), len(chunk)))
        tdata = bytearray(rng.randrange(256) for _ in range(32))
        tkeep = 0
        for lane, value in zip(lanes, chunk):
            tdata[lane] = value
            tkeep |= 1 << lane
        result.append((bytes(tdata), tkeep, chunk))
        if position >= len(segment):
            return result


def host_request(rng):
    """A request with Host lines in odd places and spellings, or near-misses of the name."""
    value = rng.choice([b"shop.example.com", b"Api.Example.COM:8080", b"[2001:db8::1]:443",
                        b"x<script>alert(1)", b"", b" \t", b"a\rb", b"h:o:s:t", b"host: x"])
    name = rng.choice([b"Host", b"host", b"HOST", b"hOsT", b"Host", b"Host"])
    near = rng.choice([b"Host ", b"Hos", b"Hosts", b"X-Host", b" Host", b"Ho\rst", b"\rHost"])
    host = name + b":" + rng.choice([b"", b" ", b"\t"]) + value
    agent = b"User-Agent: " + rng.choice(http.AGENTS)
    others = [b"Accept: */*", b"A: host: b", near + b": no", agent]
    lines = rng.sample(others, rng.randint(0, len(others)))
    for _ in range(rng.choice([0, 1, 1, 1, 2, 3])):
        lines.insert(rng.randint(0, len(lines)), host)
    ending = rng.choice([CRLF, b"\n"])
    head = b"GET /h?q=1 HTTP/1.1" + ending + ending.join(lines + [b""]) + ending
    roll = rng.random()
    if roll < 0.2:
        trailer = rng.choice([b"Host: trailer.example", b"host:t", b"X: 1"])
        head = (head[:-len(ending)] + b"Transfer-Encoding: chunked" + ending + ending +
                b"3" + ending + b"abc" + ending + b"0" + ending + trailer + ending + ending)
    elif roll < 0.35:
        body = b"Host: body" + CRLF + b"x"
        head = (head[:-len(ending)] + b"Content-Length: " + str(len(body)).encode() + ending +
                ending + body)
    return head


def host_stream(rng, count, errors=0.0, noise=0.0):
    """Pipelined requests, most of them with Host lines, some broken or damaged."""
    data = b""
    for _ in range(count):
        if rng.random() < 0.2:
            data += rng.choice([CRLF, b"\n", b"\r\r\n"])
        roll = rng.random()
        request = host_request(rng) if roll < 0.6 else broken(rng) if roll < 0.6 + errors \
            else ordinary(rng)
        if noise and rng.random() < noise:
            request = bytearray(request)
            for _ in range(rng.randint(1, 3)):
                request[rng.randrange(len(request))] = rng.choice(b"\r\n :;,0f\tHhx")
            request = bytes(request)
        data += request
    return data
