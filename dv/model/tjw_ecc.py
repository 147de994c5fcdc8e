"""(80,72) Hsiao SEC-DED code of the dictionary words."""

DATA_BITS = 72
CHECK_BITS = 8
CODE_BITS = DATA_BITS + CHECK_BITS
DATA_MASK = (1 << DATA_BITS) - 1
CODE_MASK = (1 << CODE_BITS) - 1

# Decode results, numbered as the log's KIND field
CLEAN = 0
CORRECTED = 1
PERSISTENT = 2
UNCORRECTABLE = 3

# H matrix column of data bit i
DATA_COLUMNS = (
    0x07, 0x0B, 0x13, 0x23, 0x43, 0x83, 0x0D, 0x15, 0x25, 0x45, 0x85, 0x19,
    0x29, 0x49, 0x89, 0x31, 0x51, 0x91, 0x61, 0xA1, 0xC1, 0x0E, 0x16, 0x26,
    0x46, 0x86, 0x1A, 0x2A, 0x4A, 0x8A, 0x32, 0x52, 0x92, 0x62, 0xA2, 0xC2,
    0x1C, 0x2C, 0x4C, 0x8C, 0x34, 0x54, 0x94, 0x64, 0xA4, 0xC4, 0x38, 0x58,
    0x98, 0x68, 0xA8, 0xC8, 0x70, 0xB0, 0xD0, 0xE0, 0x1F, 0x2F, 0x4F, 0x8F,
    0x37, 0xCB, 0x73, 0xB3, 0xD3, 0xE3, 0x7C, 0xBC, 0xDC, 0xEC, 0xF4, 0xF8,
)

COLUMNS = DATA_COLUMNS + tuple(1 << j for j in range(CHECK_BITS))
POSITION_OF = {column: position for position, column in enumerate(COLUMNS)}


def syndrome(codeword):
    value = 0
    bits = codeword & CODE_MASK
    position = 0
    while bits:
        if bits & 1:
            value ^= COLUMNS[position]
        bits >>= 1
        position += 1
    return value


def check_bits(data):
    return syndrome(data & DATA_MASK)


def encode(data):
    data &= DATA_MASK
    return check_bits(data) << DATA_BITS | data


def decode(codeword):
    """Return (kind, syndrome, data, codeword) with a single error corrected.

    An uncorrectable word gives zero data and the stored codeword unchanged.
    """
    codeword &= CODE_MASK
    value = syndrome(codeword)
    if value == 0:
        return CLEAN, 0, codeword & DATA_MASK, codeword
    position = POSITION_OF.get(value)
    if position is None:
        return UNCORRECTABLE, value, 0, codeword
    fixed = codeword ^ (1 << position)
    return CORRECTED, value, fixed & DATA_MASK, fixed


def flip_mask(first, second=0, double=False):
    mask = 0
    if first < CODE_BITS:
        mask ^= 1 << first
    if double and second < CODE_BITS:
        mask ^= 1 << second
    return mask


def inject(codeword, first, second=0, double=False):
    return (codeword ^ flip_mask(first, second, double)) & CODE_MASK
