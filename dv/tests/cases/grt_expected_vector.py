#!/usr/bin/env python3
"""Expected results of the vector cases"""

import struct
from fractions import Fraction

from grt_expected import MASK, xorshift


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def word_checksum(values):
    """Sum in the low half and XOR in the high half, both of 32-bit words."""
    total = parity = 0
    for value in values:
        total = (total + value) & 0xffffffff
        parity ^= value & 0xffffffff
    return parity << 32 | total


def vaxpy_case():
    count = 240
    stream = xorshift(0x3c6ef372fe94f82b)
    xs, ys = [], []
    for _ in range(count):
        xs.append((next(stream) & 0xffff) - 0x8000)
        ys.append(next(stream) & 0xff)
    dx = [Fraction(index % 17, 4) - 2 for index in range(count)]
    dy = [Fraction(index % 7, 2) for index in range(count)]
    for round_number in range(16):
        ys = [signed(y + (3 + 2 * round_number) * x, 32) for x, y in zip(xs, ys)]
        dy = [y + (Fraction(round_number, 2) + Fraction(1, 4)) * x for x, y in zip(dx, dy)]
    zs = [signed(signed(min(signed((y << 3) - 1000, 32), 0x40000) ^ 0x5a5a, 32) * 7 - y, 32) for y in ys]
    dz = [max(y * Fraction(3, 2) - 4, Fraction(-20)) - x for x, y in zip(dx, dy)]
    print(f"vaxpy EXPECTED_YS 0x{word_checksum(ys):016x}ULL")
    print(f"vaxpy EXPECTED_ZS 0x{word_checksum(zs):016x}ULL")
    print(f"vaxpy EXPECTED_DY {float(sum(dy))}")
    print(f"vaxpy EXPECTED_DZ {float(sum(dz))}")


def weigh_words(words):
    return sum((index + 1) * (word & 0xffffffff) for index, word in enumerate(words)) & MASK


def split_doublewords(values):
    return [half for value in values for half in (value & 0xffffffff, (value >> 32) & 0xffffffff)]


def vgather_case():
    rows, columns, count = 16, 12, 128
    stream = xorshift(0xa54ff53a5f1d36f1)
    matrix = [[next(stream) & 0xffffffff for _ in range(columns)] for _ in range(rows)]
    table, keys = [], []
    for _ in range(count):
        table.append(next(stream))
        keys.append(next(stream) & 0x3ff)
    values = [index * 3 - 200 for index in range(count)]
    flags = [(index * 7) % 5 - 2 for index in range(count)]
    order = list(range(count))
    for index in range(count - 1, 0, -1):
        other = next(stream) % (index + 1)
        order[index], order[other] = order[other], order[index]

    transposed = [matrix[row][column] for column in range(columns) for row in range(rows)]
    gathered = [table[order[index]] for index in range(count)]
    selected = [value if key < 0x180 else 0 for key, value in zip(keys, values)]
    blended = [value + 0x100 if flag > 0 else key for flag, key, value in zip(flags, keys, values)]
    keys = [value + 0x100 if flag > 0 else key for flag, key, value in zip(flags, keys, values)]
    print(f"vgather EXPECTED_MATRIX 0x{weigh_words([word for row in matrix for word in row]):016x}ULL")
    print(f"vgather EXPECTED_TABLE 0x{weigh_words(split_doublewords(table)):016x}ULL")
    print(f"vgather EXPECTED_TRANSPOSED 0x{weigh_words(transposed):016x}ULL")
    print(f"vgather EXPECTED_GATHERED 0x{weigh_words(split_doublewords(gathered)):016x}ULL")
    print(f"vgather EXPECTED_SELECTED 0x{weigh_words(selected):016x}ULL")
    print(f"vgather EXPECTED_BLENDED 0x{(weigh_words(blended) + weigh_words(keys)) & MASK:016x}ULL")


def vmask_case():
    count, rounds, limit = 200, 5, 3000
    stream = xorshift(0x510e527fade682d1)
    data, bonus, marks, weights = [], [], [], []
    for _ in range(count):
        draw = next(stream)
        data.append((draw & 0x3fff) - 0x2000)
        bonus.append((draw >> 20 & 0x7ff) - 0x400)
        marks.append((draw >> 40 & 3) - 1)
        weights.append(Fraction(draw >> 50 & 0xff, 4) - 24)

    negatives = 0
    first_clipped = -1
    for round_number in range(rounds):
        bound = limit - 200 * round_number
        for index, value in enumerate(data):
            negative = value < 0
            negatives += negative
            if (value > bound or value < -bound) and first_clipped < 0:
                first_clipped = index
            value = max(min(value, bound), -bound)
            if value & 1:
                value += 1 if negative else -1
            if marks[index] > 0:
                value += bonus[index]
            elif marks[index] < 0:
                value -= 3 * bonus[index]
            data[index] = signed(value, 32)
        for index, weight in enumerate(weights):
            if marks[index] > 0:
                weight /= 2
            elif marks[index] < 0:
                weight *= 3
            weights[index] = -weight if weight < 0 else weight - 1

    print(f"vmask EXPECTED_DATA 0x{weigh_words(data):016x}ULL")
    print(f"vmask EXPECTED_NEGATIVES {negatives}")
    print(f"vmask EXPECTED_CLIPPED {first_clipped}")
    print(f"vmask EXPECTED_WEIGHTS {float(sum(weights))}")


def double_bits(value):
    return struct.unpack("<Q", struct.pack("<d", float(value)))[0]


def vscalar_case():
    stream = xorshift(0x1f83d9abfb41bd6b)
    coefficients = [3, -1, 4, 2]
    window, lanes, mixed = [0] * 4, [0] * 4, [0] * 4
    maximum = -0x80000000
    sums = 0
    float_window, float_lanes = [Fraction(0)] * 2, [Fraction(0)] * 2
    total = float_maximum = float_minimum = Fraction(0)
    for _ in range(300):
        sample = signed(next(stream), 16)
        window = window[1:] + [sample]
        lanes = [signed(lane + coefficient * value, 32)
                 for lane, coefficient, value in zip(lanes, coefficients, window)]
        window_sum = signed(sum(window), 32)
        sums += window_sum
        maximum = max([maximum] + window)
        moved = [window_sum, 0, 0, 0]
        mixed = [signed((lane + move) ^ value, 32) for lane, move, value in zip(mixed, moved, window)]

        quarter = Fraction(sample, 4)
        float_window = float_window[1:] + [quarter]
        float_lanes = [lane + Fraction(3, 4) * value for lane, value in zip(float_lanes, float_window)]
        total += quarter + sum(float_window)
        float_maximum = max([float_maximum] + float_window)
        float_minimum = min([float_minimum] + float_window)

    parity = 0
    for value in mixed:
        parity ^= value
    results = [sums, maximum, parity, signed(sum(lanes), 32), lanes[1]]
    results = [value & MASK for value in results]
    results += [double_bits(value) for value in (total, float_maximum, float_minimum, sum(float_lanes))]
    for value in results:
        print(f"vscalar .dword 0x{value:016x}")


def vflight_case():
    stream = xorshift(0x6a09e667bb67ae85)
    state = [next(stream) for _ in range(16)]
    constant, golden, shift = 0x5bd1e995, 0x9e3779b97f4a7c15, 13
    for counter in range(120, 0, -1):
        # Seven registers of two words, each lane on its own
        for lane in range(2):
            v = [None] + [state[2 * register + lane] for register in range(7)]
            results = [
                v[1] + v[2], v[2] - v[3], v[3] ^ v[4], v[4] & v[5], v[5] | v[6], v[6] * v[7],
                v[7] + counter, v[1] ^ constant, v[2] << 3, v[3] >> 5, max(v[4], v[1]),
                min(v[5], v[2]), golden - v[6], (v[7] * v[3]) >> 64, signed(v[1], 64) >> 7,
                v[2] - 9, v[3] ^ v[5], v[4] - v[6], v[5] * counter, v[6] | constant, v[7] & golden,
                v[1] + v[7], v[2] >> shift, max(signed(v[3], 64), signed(v[6], 64))]
            r = [None] * 8 + [value & MASK for value in results]
            folded = [r[8] + r[9], r[10] + r[11], r[12] + r[13], r[14] + r[15], r[16] + r[17],
                      r[18] + r[19], r[20] + r[21]]
            folded = [value ^ r[22 + index] for index, value in enumerate(folded)]
            folded[0] -= r[29]
            folded[1] -= r[30]
            folded[2] -= r[31]
            for register in range(7):
                state[2 * register + lane] = folded[register] & MASK

        # Groups of four over eight words each
        low, high = state[:8], state[8:]
        first = [(a + b) ^ (a ^ b) for a, b in zip(low, high)]
        second = [a * b + (b - counter) for a, b in zip(low, high)]
        third = [(a >> 11) - (b | constant) for a, b in zip(low, high)]
        low = [(a + b) & MASK for a, b in zip(first, second)]
        high = [(a & MASK) ^ b for a, b in zip(third, low)]
        state = low + high

        # One group of eight over all sixteen words
        state = [(((word + golden) ^ (word ^ counter)) + word * constant) & MASK for word in state]
    for word in state:
        print(f"vflight .dword 0x{word:016x}")


if __name__ == "__main__":
    vaxpy_case()
    vgather_case()
    vmask_case()
    vscalar_case()
    vflight_case()
