"""Reference (72,64) Hsiao code built from its column rule."""

from itertools import combinations

DATA_BITS = 64
CHECK_BITS = 8


def build_columns():
    weight3 = sorted(sum(1 << bit for bit in bits) for bits in combinations(range(8), 3))
    weight5 = [((0x1F << turn) | (0x1F >> (8 - turn))) & 0xFF for turn in range(8)]
    return weight3 + weight5


COLUMNS = build_columns()


def parity(value):
    return bin(value).count("1") & 1


def check_bits(data):
    check = 0
    for bit, column in enumerate(COLUMNS):
        if (data >> bit) & 1:
            check ^= column
    return check


def encode(data):
    return (check_bits(data) << DATA_BITS) | data


def decode(code):
    """Return (data, single, double)."""
    data = code & ((1 << DATA_BITS) - 1)
    syndrome = check_bits(data) ^ (code >> DATA_BITS)
    if syndrome == 0:
        return data, False, False
    if syndrome in COLUMNS:
        return data ^ (1 << COLUMNS.index(syndrome)), True, False
    if bin(syndrome).count("1") == 1:
        return data, True, False
    return data, False, True


def check_code():
    assert len(COLUMNS) == DATA_BITS
    assert len(set(COLUMNS)) == DATA_BITS
    assert all(parity(column) == 1 and bin(column).count("1") > 1 for column in COLUMNS)
    for row in range(CHECK_BITS):
        assert sum((column >> row) & 1 for column in COLUMNS) == 26
