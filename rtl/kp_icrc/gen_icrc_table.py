#!/usr/bin/env python3
"""Write kp_icrc_table.vh, the constant matrices of the ICRC datapath.

The CRC is CRC-32 as in zlib (reflected, polynomial 0x04C11DB7). Every table
is a linear map over GF(2) on the 32-bit CRC register, written as one mask per
result bit: result bit i is the XOR of the source bits selected by row i.

  KP_ICRC_START   register after the 8 bytes of 0xFF, moved back by the 14,
                  18 or 22 zero bytes that stand in front of the IP header
  KP_ICRC_DATA    contribution of a 64-byte cell, from a zero register
  KP_ICRC_ADV     register moved on by 64 zero bytes
  KP_ICRC_BACK8   register moved back by 8*a zero bytes, a = 0..7
  KP_ICRC_BACK1   register moved back by b zero bytes, b = 0..7

Run from anywhere; the include is written beside this script.
"""

import os
import random
import zlib

POLY_REFLECTED = 0xEDB88320
WIDTH = 32
CELL_BYTES = 64
START_OFFSETS = (14, 18, 22)
INCLUDE = "kp_icrc_table.vh"


def crc_bytes(state, data):
    """Advance the reflected CRC register over data, with no init or final xor."""
    for byte in data:
        state ^= byte
        for _ in range(8):
            state = (state >> 1) ^ (POLY_REFLECTED if state & 1 else 0)
    return state


def matrix_of(function, in_bits):
    """Columns of a linear map given as a function of an integer."""
    return [function(1 << bit) for bit in range(in_bits)]


def apply(columns, value):
    result = 0
    for bit, column in enumerate(columns):
        if (value >> bit) & 1:
            result ^= column
    return result


def compose(outer, inner):
    return [apply(outer, column) for column in inner]


def identity():
    return [1 << bit for bit in range(WIDTH)]


def invert(columns):
    """Inverse of a 32x32 map over GF(2) by Gauss-Jordan elimination."""
    rows = []
    for out_bit in range(WIDTH):
        row = 0
        for in_bit, column in enumerate(columns):
            if (column >> out_bit) & 1:
                row |= 1 << in_bit
        rows.append([row, 1 << out_bit])
    for col in range(WIDTH):
        pivot = next(r for r in range(col, WIDTH) if (rows[r][0] >> col) & 1)
        rows[col], rows[pivot] = rows[pivot], rows[col]
        for r in range(WIDTH):
            if r != col and (rows[r][0] >> col) & 1:
                rows[r][0] ^= rows[col][0]
                rows[r][1] ^= rows[col][1]
    # rows now read: out_bit of x = parity(rows[out_bit][1] & y)
    inverse_rows = [rows[bit][1] for bit in range(WIDTH)]
    return [sum(((inverse_rows[out] >> in_bit) & 1) << out for out in range(WIDTH))
            for in_bit in range(WIDTH)]


def power(columns, count):
    result = identity()
    for _ in range(count):
        result = compose(columns, result)
    return result


def rows_of(columns, in_bits):
    """Row masks: row i selects the source bits that reach result bit i."""
    rows = []
    for out_bit in range(WIDTH):
        row = 0
        for in_bit in range(in_bits):
            if (columns[in_bit] >> out_bit) & 1:
                row |= 1 << in_bit
        rows.append(row)
    return rows


def pack(rows, row_bits):
    value = 0
    for index, row in enumerate(rows):
        value |= row << (index * row_bits)
    return value


def hex_literal(value, bits):
    return "%d'h%0*X" % (bits, bits // 4, value)


def build():
    zero_byte = matrix_of(lambda s: crc_bytes(s, b"\x00"), WIDTH)
    back_byte = invert(zero_byte)
    advance = power(zero_byte, CELL_BYTES)
    data = matrix_of(lambda d: crc_bytes(0, d.to_bytes(CELL_BYTES, "little")), CELL_BYTES * 8)
    after_ff = crc_bytes(0xFFFFFFFF, b"\xff" * 8)
    start = [apply(power(back_byte, offset), after_ff) for offset in START_OFFSETS]
    back8 = [power(back_byte, 8 * step) for step in range(8)]
    back1 = [power(back_byte, step) for step in range(8)]
    return start, data, advance, back8, back1


def check(start, data, advance, back8, back1):
    """Run the datapath algorithm in Python against zlib."""
    rng = random.Random(1)
    for _ in range(200):
        offset_index = rng.randrange(3)
        l3off = START_OFFSETS[offset_index]
        end = rng.randrange(l3off + 1, 300)
        frame = bytes(rng.randrange(256) for _ in range(end + 70))
        expect = zlib.crc32(b"\xff" * 8 + frame[l3off:end])
        state = start[offset_index]
        cell = 0
        while True:
            block = bytearray(frame[cell * CELL_BYTES:(cell + 1) * CELL_BYTES])
            for index in range(CELL_BYTES):
                position = cell * CELL_BYTES + index
                if position < l3off or position >= end:
                    block[index] = 0
            state = apply(advance, state) ^ apply(data, int.from_bytes(block, "little"))
            if (end - 1) // CELL_BYTES == cell:
                shift = CELL_BYTES - (end - cell * CELL_BYTES)
                state = apply(back1[shift % 8], apply(back8[shift // 8], state))
                break
            cell += 1
        assert state ^ 0xFFFFFFFF == expect, "datapath model disagrees with zlib"


def render():
    """Text of the include, after checking the tables against zlib."""
    start, data, advance, back8, back1 = build()
    check(start, data, advance, back8, back1)
    lines = [
        "// generated by rtl/kp_icrc/gen_icrc_table.py, do not edit",
        "",
        "// register after 8 bytes of 0xff, moved back by 14, 18 and 22 zero bytes",
        "localparam [3*32-1:0] KP_ICRC_START = %s;" % hex_literal(pack(start, 32), 96),
        "",
        "// 64-byte cell contribution, row i at [i*512 +: 512]",
        "localparam [32*512-1:0] KP_ICRC_DATA = %s;"
        % hex_literal(pack(rows_of(data, CELL_BYTES * 8), CELL_BYTES * 8), 32 * 512),
        "",
        "// advance by 64 zero bytes, row i at [i*32 +: 32]",
        "localparam [32*32-1:0] KP_ICRC_ADV = %s;" % hex_literal(pack(rows_of(advance, 32), 32), 1024),
        "",
        "// back by 8*a zero bytes, matrix a at [a*1024 +: 1024]",
        "localparam [8*32*32-1:0] KP_ICRC_BACK8 = %s;"
        % hex_literal(pack([pack(rows_of(m, 32), 32) for m in back8], 1024), 8192),
        "",
        "// back by b zero bytes, matrix b at [b*1024 +: 1024]",
        "localparam [8*32*32-1:0] KP_ICRC_BACK1 = %s;"
        % hex_literal(pack([pack(rows_of(m, 32), 32) for m in back1], 1024), 8192),
    ]
    return "\n".join(lines) + "\n"


def include_path():
    return os.path.join(os.path.dirname(os.path.abspath(__file__)), INCLUDE)


def main():
    with open(include_path(), "w") as handle:
        handle.write(render())


if __name__ == "__main__":
    main()
