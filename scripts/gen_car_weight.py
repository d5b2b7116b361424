#!/usr/bin/env python3
"""Print the weight table of the carrier DD phase detector for the package."""

from fractions import Fraction

LEVEL_A = (1448, 648, 316, 157, 78, 39)
WEIGHT_ONE = 256
LIMIT_FROM_ORDER = 3
LIMIT = 5
PD_MAX = (1 << 23) - 1
ERR_MAX = 32768


def limit(order):
    """Level below which the weight stops growing, the largest level below 256-QAM (a flat table)."""
    return LIMIT if order >= LIMIT_FROM_ORDER else (2 << order) - 1


def weights(order):
    """Q[m] = round(256 * N / max(m, limit)^2) for m = 1, 3, 5, ..., with N keeping the mean gain."""
    levels = range(1, 2 << order, 2)
    floor = limit(order)
    energy = sum(i * i + j * j for i in levels for j in levels)
    weighted = sum(Fraction(i * i + j * j, max(i, j, floor) ** 2) for i in levels for j in levels)
    gain = Fraction(energy) / weighted
    return [round(WEIGHT_ONE * gain / max(m, floor) ** 2) for m in levels]


def recip(order):
    """Slicer reciprocal ceil(2^16 / 2a) that turns the largest decision part into (m - 1) / 2."""
    return -(-(1 << 16) // (2 * LEVEL_A[order]))


def check(order, table):
    a = LEVEL_A[order]
    top = (2 << order) - 1
    for m in range(1, top + 1, 2):
        assert (m * a * recip(order)) >> 16 == (m - 1) // 2, f"order {order}: index of level {m}"
        error = a if m < top else ERR_MAX
        raw = (2 * error * m * a + (1 << 5)) >> 6
        assert (raw * table[(m - 1) // 2] + (1 << 7)) >> 8 <= PD_MAX, f"order {order}: pd bound at {m}"


def main():
    rows = []
    for order in range(len(LEVEL_A)):
        table = weights(order)
        check(order, table)
        rows.append(table + [0] * (32 - len(table)))
    print("  localparam int CAR_DD_WEIGHT_W = 16;")
    print("  localparam int CAR_DD_RECIP[6] = '{" + ", ".join(str(recip(o)) for o in range(6)) + "};")
    print("  localparam int CAR_DD_WEIGHT[6][32] = '{")
    for order, row in enumerate(rows):
        end = "," if order < len(rows) - 1 else ""
        print("      '{" + ", ".join(str(v) for v in row) + "}" + end)
    print("  };")


if __name__ == "__main__":
    main()
