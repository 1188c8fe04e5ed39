#!/usr/bin/env python3
# ============================================================================
# div_vectors.py : divider operands and rounded quotients
# ============================================================================
"""Write divider test vectors with expected quotients from exact fractions.

Each line holds numerator, denominator, quotient and overflow flag in hex.
The quotient is num/den rounded to nearest with ties away from zero. A
quotient that does not fit in the quotient width, or a zero denominator,
gives overflow and a zero quotient.
"""

import argparse
import random
from fractions import Fraction

NUM_W = 66
DEN_W = 48
FREQ_NUM = 10**15 * 2**16


def rounded(num, den):
    value = Fraction(num, den)
    whole = value.numerator // value.denominator
    if value - whole >= Fraction(1, 2):
        whole += 1
    return whole


def expected(num, den, quo_w):
    if den == 0:
        return 0, 1
    quot = rounded(num, den)
    if quot >= 2**quo_w:
        return 0, 1
    return quot, 0


def operands(rng):
    cases = []
    num_max = 2**NUM_W - 1
    den_max = 2**DEN_W - 1

    # Duty cycle: high 0, high = period, high near period
    for period in (1, 2, 3, 5_000_000, 50_000_000, 2**47 - 1, den_max):
        cases.append((0, period))
        cases.append((period << 16, period))
        cases.append(((period - 1) << 16, period))
        cases.append(((period // 2) << 16, period))

    # Frequency numerator over the largest and smallest periods
    for period in (1, 2, 3, 1000, 2**17, 2**18 - 1, 2**18, 2**19, 33_333_333,
                   2_777_778, 50_000_000, 2**47 - 1, den_max):
        cases.append((FREQ_NUM, period))

    # Exact ties: 2 num = (2 k + 1) den
    for _ in range(150):
        den = 2 * rng.randrange(1, 2**(DEN_W - 1))
        bits = rng.randrange(1, 50)
        k = rng.randrange(0, 2**bits)
        num = (2 * k + 1) * (den // 2)
        if num <= num_max:
            cases.append((num, den))
    # Ties one below and one above
    for _ in range(50):
        den = 2 * rng.randrange(1, 2**20)
        k = rng.randrange(0, 2**30)
        num = (2 * k + 1) * (den // 2)
        cases.append((num - 1, den))
        cases.append((num + 1, den))

    # Quotient right at the width limits
    for quo_w in (47, 48):
        for den in (1, 3, 7, 2**24 + 1, den_max):
            for quot in (2**quo_w - 1, 2**quo_w):
                for delta in (-1, 0, 1):
                    num = quot * den + delta * (den // 2) if den > 1 else quot + delta
                    if 0 <= num <= num_max:
                        cases.append((num, den))

    # Extremes
    cases += [(0, 0), (1, 0), (num_max, 0), (num_max, 1), (num_max, den_max),
              (num_max, 2**47), (1, 1), (1, 2), (1, 3), (2, 3), (den_max, den_max)]

    # Random operands of random lengths
    for _ in range(2500):
        num = rng.getrandbits(rng.randrange(1, NUM_W + 1))
        den = rng.getrandbits(rng.randrange(1, DEN_W + 1)) or 1
        cases.append((num, den))

    # Realistic ratio operands
    for _ in range(500):
        period = rng.randrange(12 * 2_777_778, 2**46)
        high = rng.randrange(0, period + 1)
        cases.append((high << 16, period))
        cases.append((FREQ_NUM, period))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--quo-width", type=int, default=48)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    with open(args.out, "w", encoding="ascii") as handle:
        for num, den in operands(rng):
            quot, overflow = expected(num, den, args.quo_width)
            handle.write(f"{num:x} {den:x} {quot:x} {overflow}\n")


if __name__ == "__main__":
    main()
