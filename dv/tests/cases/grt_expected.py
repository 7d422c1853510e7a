#!/usr/bin/env python3
"""Expected results of the cases"""

import math
import struct
import zlib
from fractions import Fraction

MASK = (1 << 64) - 1


def xorshift(state):
    """Yield the values of the 64-bit xorshift generator in grt_cases.h."""
    while True:
        state ^= (state << 13) & MASK
        state ^= state >> 7
        state ^= (state << 17) & MASK
        yield state


def weighted(values):
    return sum((index + 1) * value for index, value in enumerate(values)) & MASK


def sort_case():
    stream = xorshift(0x9e3779b97f4a7c15)
    values = [next(stream) & 0xffffffff for _ in range(200)]
    print(f"sort EXPECTED_QUICK 0x{weighted(sorted(values)):016x}")
    print(f"sort EXPECTED_INSERTION 0x{weighted(sorted(values[:64])):016x}")


def search_case():
    stream = xorshift(0x2545f4914f6cdd1d)
    keys = []
    key = 0
    for _ in range(400):
        key += 5 + (next(stream) & 3)
        keys.append(key)
    position = {value: index for index, value in enumerate(keys)}
    found = [position.get(next(stream) % (key + 16)) for _ in range(200)]
    hits = [index for index in found if index is not None]
    start = keys[:64]
    linear = sum(next(stream) % (start[-1] + 4) in start for _ in range(40))
    print(f"search EXPECTED_HITS {len(hits)}")
    print(f"search EXPECTED_INDEX_SUM {sum(hits)}")
    print(f"search EXPECTED_LINEAR_HITS {linear}")


def crc_case():
    stream = xorshift(0x853c49e6748fea9b)
    data = bytes(next(stream) & 0xff for _ in range(512))
    fnv = 0xcbf29ce484222325
    for byte in data:
        fnv = ((fnv ^ byte) * 0x100000001b3) & MASK
    print(f"crc EXPECTED_CHECK 0x{zlib.crc32(b'123456789'):08x}u")
    print(f"crc EXPECTED_CRC 0x{zlib.crc32(data):08x}u")
    print(f"crc EXPECTED_FNV 0x{fnv:016x}ULL")


def string_case():
    numbers = [index * index * 7919 + 13 for index in range(60)]
    text = " ".join(str(number) for number in numbers)
    text_hash = 5381
    for character in text.encode():
        text_hash = (text_hash * 33 + character) & 0xffffffff
    print(f"string EXPECTED_LENGTH {len(text)}")
    print(f"string EXPECTED_SUM {sum(numbers)}ULL")
    print(f"string EXPECTED_HASH 0x{text_hash:08x}u")


def list_case():
    stream = xorshift(0xda3e39cb94b95bdb)
    order = list(range(400))
    for index in range(399, 0, -1):
        other = next(stream) % (index + 1)
        order[index], order[other] = order[other], order[index]

    def walk_hash(values):
        result = 0
        for value in values:
            result = (result * 31 + value) & MASK
        return result

    print(f"list EXPECTED_FORWARD 0x{walk_hash(order):016x}ULL")
    print(f"list EXPECTED_BACKWARD 0x{walk_hash(order[::-1]):016x}ULL")


def matmul_case():
    stream = xorshift(0x6a09e667f3bcc909)
    left = [[0] * 12 for _ in range(12)]
    right = [[0] * 12 for _ in range(12)]
    for row in range(12):
        for column in range(12):
            left[row][column] = (next(stream) & 127) - 64
            right[row][column] = (next(stream) & 127) - 64
    total = 0
    for row in range(12):
        for column in range(12):
            element = sum(left[row][k] * right[k][column] for k in range(12))
            total += (row * 12 + column + 1) * element
    print(f"matmul EXPECTED_SUM {total}LL")


def calls_case():
    steps = [
        lambda value, step: value + step,
        lambda value, step: value * (step | 1),
        lambda value, step: value ^ (step << 7),
        lambda value, step: ((value << (step & 63)) | (value >> (64 - (step & 63)))) if step & 63 else value,
    ]
    value = 1
    for step in range(200):
        value = steps[step & 3](value, step) & MASK
    total = 0
    for index in range(100):
        arguments = [index + offset for offset in range(9)] + [index * index]
        total += sum((position + 1) * argument for position, argument in enumerate(arguments))
    print(f"calls EXPECTED_TABLE 0x{value:016x}ULL")
    print(f"calls EXPECTED_WIDE {total & MASK}ULL")


def loops_case():
    stream = xorshift(0xbb67ae8584caa73b)
    words = [next(stream) for _ in range(64)]
    bits = sum(bin(word).count("1") for word in words)
    gcds = sum(math.gcd((words[index] & 0xffffffff) | 1, (words[index + 1] >> 40) | 1) for index in range(63))

    def collatz(n):
        steps = 0
        while n != 1:
            n = 3 * n + 1 if n & 1 else n >> 1
            steps += 1
        return steps

    mixed = 0
    for index in range(1500):
        mixed = mixed ^ index if index & 3 else (mixed + (index << 2)) & MASK
    print(f"loops EXPECTED_BITS {bits}")
    print(f"loops EXPECTED_GCD {gcds}")
    print(f"loops EXPECTED_COLLATZ {sum(collatz(n) for n in range(1, 41))}")
    print(f"loops EXPECTED_MIXED {mixed}ULL")


def moves_case():
    first, second = 0, 1
    rotated = [0x11, 0x22, 0x33, 0x44, 0x55]
    total = 0
    for _ in range(1000):
        step = (first + second) & MASK
        first, second = second, step
        rotated = rotated[1:] + rotated[:1]
        rotated[4] ^= step
        total = (total + step) & MASK
        total ^= rotated[0]
    for value in [second] + rotated + [total]:
        print(f"moves .dword 0x{value:016x}")


def fma_case():
    coefficients = [3, -2, 5, 1, -4, 7, -1, 2]
    polynomial = Fraction(0)
    for index in range(32):
        x = Fraction(index, 8) - 2
        value = Fraction(coefficients[0])
        for coefficient in coefficients[1:]:
            value = value * x + coefficient
        polynomial += value
    scaled = polynomial * 2 ** 21
    assert scaled.denominator == 1
    values = [Fraction(1)] * 4
    for index in range(100):
        product = Fraction(1, 2) * (index & 7)
        values = [product - values[0], -product - values[1], -product + values[2], product + values[3]]
    print(f"fma EXPECTED_POLYNOMIAL {scaled.numerator}LL")
    print("fma EXPECTED_MIXED " + ", ".join(str(float(value)) for value in values))


def convert_case():
    double_bits = single_bits = truncated = 0
    for number in range(-300, 300, 2):
        double_bits += struct.unpack("<Q", struct.pack("<d", number))[0]
        single_bits += struct.unpack("<I", struct.pack("<f", number * 0.5))[0]
        truncated += int(number * 0.75) + int(number / 7.0)
    print(f"convert EXPECTED_DOUBLE_BITS 0x{double_bits & MASK:016x}ULL")
    print(f"convert EXPECTED_SINGLE_BITS 0x{single_bits & MASK:016x}ULL")
    print(f"convert EXPECTED_TRUNCATED {truncated}LL")


if __name__ == "__main__":
    sort_case()
    search_case()
    crc_case()
    string_case()
    list_case()
    matmul_case()
    calls_case()
    loops_case()
    moves_case()
    fma_case()
    convert_case()
