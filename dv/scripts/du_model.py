"""Distinct-user counter hash and estimator"""

import math
from decimal import ROUND_FLOOR, Decimal, localcontext
from fractions import Fraction

import numpy as np

MASK64 = (1 << 64) - 1
ESTIMATE_MAX = (1 << 32) - 1
FLAG_SATURATED = 1
FLAG_LINEAR = 2

# Stated constants, checked against the computation below
STATED_A = {8: 0x16FC16CE33D64D257D1, 4: 0x159F956BC7F6E91B05}
STATED_LC = {1: 1420, 255: 1}
STATED_HASHES = ((0, 0x181EAB2319C67A5C, 24, 4), (0x123456789ABCDEF0, 0xD555341F7368454F, 213, 2))
TIE_MARGIN = Decimal("0.004")

MULTIPLIERS = (1 + (1 << 3) + (1 << 8), 1 + (1 << 2) + (1 << 4), 1 + (1 << 31), 1 + (1 << 7) + (1 << 26))
SHIFTS = (24, 14, 28, 31, 33)


def round_half_up(value):
    return math.floor(value + Fraction(1, 2))


class Estimator:
    """Constants and estimate of one sketch size."""

    def __init__(self, index_bits=8):
        self.index_bits = index_bits
        self.m = 1 << index_bits
        self.rank_max = 65 - index_bits
        self.linear_limit = 5 * self.m // 2
        alpha = Fraction(7213, 10000) / (1 + Fraction(1079, 1000) / self.m)
        self.a = round_half_up(alpha * self.m * self.m * (1 << self.rank_max))
        self.lc, self.tie_distance = linear_counting(self.m)

    def estimate(self, zeros, z):
        """Estimate and flags of one sketch from its zero count and its exact Z."""
        e = self.a // z
        if zeros >= 1 and e <= self.linear_limit:
            return self.lc[zeros], FLAG_LINEAR
        if e > ESTIMATE_MAX:
            return ESTIMATE_MAX, FLAG_SATURATED
        return e, 0

    def summary(self, registers):
        """Zero counts and exact Z of sketches given as rows of registers."""
        registers = np.asarray(registers).reshape(-1, self.m)
        zeros = (registers == 0).sum(axis=1)
        bins = self.rank_max + 1
        rows = np.repeat(np.arange(len(registers)), self.m)
        histogram = np.bincount(rows * bins + registers.ravel().astype(np.int64), minlength=len(registers) * bins)
        histogram = histogram.reshape(len(registers), bins)
        weights = np.array([1 << (self.rank_max - rank) for rank in range(self.rank_max + 1)], dtype=object)
        return zeros.astype(np.int64), [int(value) for value in histogram.astype(object) @ weights]

    def registers(self, sketch, index, rank, sketches):
        """Registers of sketches from the sketch number, index and rank of every user."""
        registers = np.zeros(sketches * self.m, dtype=np.uint8)
        np.maximum.at(registers, np.asarray(sketch, dtype=np.int64) * self.m + index, rank.astype(np.uint8))
        return registers.reshape(sketches, self.m)


def linear_counting(m):
    """LC[V] = round(m ln(m / V)) for V from 1 to m - 1, and the nearest distance to a tie."""
    table, nearest = [0] * m, Decimal(1)
    with localcontext() as context:
        context.prec = 50
        for zeros in range(1, m):
            value = Decimal(m) * (Decimal(m) / Decimal(zeros)).ln()
            table[zeros] = int((value + Decimal("0.5")).to_integral_value(rounding=ROUND_FLOOR))
            nearest = min(nearest, abs(value - value.to_integral_value(rounding=ROUND_FLOOR) - Decimal("0.5")))
    return table, nearest


def hash_users(users):
    """The user hash of an array of 64-bit user IDs, with wrapping arithmetic."""
    u = np.asarray(users, dtype=np.uint64)
    x = ~u + (u << np.uint64(21))
    x ^= x >> np.uint64(24)
    x = x + (x << np.uint64(3)) + (x << np.uint64(8))
    x ^= x >> np.uint64(14)
    x = x + (x << np.uint64(2)) + (x << np.uint64(4))
    x ^= x >> np.uint64(28)
    x = x + (x << np.uint64(31))
    x ^= x >> np.uint64(31)
    x = x + (x << np.uint64(7)) + (x << np.uint64(26))
    return x ^ (x >> np.uint64(33))


def hash_user(user):
    """The same hash on one Python integer."""
    x = (~user + (user << 21)) & MASK64
    for multiplier, shift in zip((None,) + MULTIPLIERS, SHIFTS):
        if multiplier is not None:
            x = (x * multiplier) & MASK64
        x ^= x >> shift
    return x


def unhash_user(value):
    """The user ID whose hash is value, which exists because every step is invertible."""
    x = value
    for multiplier, shift in list(zip((None,) + MULTIPLIERS, SHIFTS))[::-1]:
        y = x
        for _ in range(64 // shift + 1):
            x = y ^ (x >> shift)
        if multiplier is not None:
            x = (x * pow(multiplier, -1, 1 << 64)) & MASK64
    return ((x + 1) * pow((1 << 21) - 1, -1, 1 << 64)) & MASK64


def bit_length(values):
    values = np.asarray(values, dtype=np.uint64).copy()
    length = np.zeros(values.shape, dtype=np.int64)
    for step in (32, 16, 8, 4, 2, 1):
        high = values >> np.uint64(step)
        above = high != 0
        length += np.where(above, step, 0)
        values = np.where(above, high, values)
    return length + (values != 0)


def index_rank(hashes, index_bits=8):
    """Register index and rank of every hash."""
    hashes = np.asarray(hashes, dtype=np.uint64)
    rest_bits = 64 - index_bits
    index = (hashes >> np.uint64(rest_bits)).astype(np.int64)
    rest = hashes & np.uint64((1 << rest_bits) - 1)
    return index, (rest_bits + 1 - bit_length(rest)).astype(np.int64)


def user_for(index, rank, low=0, index_bits=8):
    """A user ID that lands in register index with the given rank, low choosing among them."""
    rest_bits = 64 - index_bits
    if rank > rest_bits:
        rest = 0
    else:
        below = rest_bits - rank
        rest = (1 << below) | (low & ((1 << below) - 1))
    return unhash_user(index << rest_bits | rest)


def check_constants():
    """Differences between the computed and the stated constants."""
    problems = []
    for index_bits, stated in STATED_A.items():
        computed = Estimator(index_bits).a
        if computed != stated:
            problems.append(f"A at {index_bits} index bits is {computed:#x}, stated {stated:#x}")
    full = FULL
    for zeros, stated in STATED_LC.items():
        if full.lc[zeros] != stated:
            problems.append(f"LC[{zeros}] is {full.lc[zeros]}, stated {stated}")
    if full.tie_distance < TIE_MARGIN:
        problems.append(f"an LC value lies {full.tie_distance:.6f} from a tie")
    for user, stated, index, rank in STATED_HASHES:
        vector = int(hash_users(np.array([user], dtype=np.uint64))[0])
        found = index_rank(np.array([vector], dtype=np.uint64))
        if vector != stated or hash_user(user) != stated or (int(found[0][0]), int(found[1][0])) != (index, rank):
            problems.append(f"user {user:#x} hashes to {vector:#x}, index {int(found[0][0])}, rank "
                            f"{int(found[1][0])}, stated {stated:#x}, {index}, {rank}")
        if unhash_user(stated) != user:
            problems.append(f"the inverse hash of {stated:#x} is not {user:#x}")
    return problems


FULL = Estimator(8)
