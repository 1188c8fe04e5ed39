#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : decoder stimulus words and reference results
# ============================================================================
"""Write one line per word: word (64 hex digits), count, nonmono, overrun, anyset."""

import argparse

import numpy as np

TAPS = 256
WINDOW = 8


# ----------------------------------------------------------------------------
# Reference, straight from the definitions
# ----------------------------------------------------------------------------
INDEX = np.arange(TAPS)
FAR_APART = (INDEX[None, :] - INDEX[:, None]) > WINDOW


def reference(bits):
    zeros = bits == 0
    ones = bits == 1
    nonmono = bool(np.any(np.outer(zeros, ones) & FAR_APART))
    return int(bits.sum()), int(nonmono), int(bits[TAPS - 1]), int(bits.any())


# ----------------------------------------------------------------------------
# Word shapes
# ----------------------------------------------------------------------------
def thermometer(count):
    bits = np.zeros(TAPS, dtype=np.uint8)
    bits[:count] = 1
    return bits


def bubbled(rng):
    count = int(rng.integers(1, TAPS + 1))
    bits = thermometer(count)
    for _ in range(int(rng.integers(1, 5))):
        tap = count + int(rng.integers(-6, 7))
        if 0 <= tap < TAPS:
            bits[tap] ^= 1
    return bits


def window_edge(rng, distance):
    zero_tap = int(rng.integers(0, TAPS - distance))
    bits = thermometer(zero_tap + distance + 1)
    bits[zero_tap] = 0
    if rng.random() < 0.5:
        bits[zero_tap + 1:zero_tap + distance] = 0
    return bits


def isolated_one(rng):
    bits = thermometer(int(rng.integers(0, 200)))
    bits[int(rng.integers(0, TAPS))] = 1
    return bits


def random_dense(rng):
    return (rng.random(TAPS) < rng.random()).astype(np.uint8)


def overrun(rng):
    bits = bubbled(rng) if rng.random() < 0.5 else random_dense(rng)
    bits[TAPS - 1] = 1
    return bits


def word_stream(rng, total):
    fixed = [np.zeros(TAPS, dtype=np.uint8), np.ones(TAPS, dtype=np.uint8)]
    fixed += [thermometer(k) for k in (1, 2, 8, 9, 10, 128, 254, 255)]
    fixed += [window_edge(rng, 8), window_edge(rng, 9)]
    for bits in fixed:
        yield bits
    shapes = [
        (0.10, lambda: np.zeros(TAPS, dtype=np.uint8)),
        (0.20, lambda: thermometer(int(rng.integers(0, TAPS + 1)))),
        (0.20, lambda: bubbled(rng)),
        (0.10, lambda: window_edge(rng, 8)),
        (0.10, lambda: window_edge(rng, 9)),
        (0.10, lambda: isolated_one(rng)),
        (0.10, lambda: random_dense(rng)),
        (0.10, lambda: overrun(rng)),
    ]
    weights = np.array([w for w, _ in shapes])
    for _ in range(total - len(fixed)):
        choice = int(rng.choice(len(shapes), p=weights / weights.sum()))
        yield shapes[choice][1]()


def to_hex(bits):
    value = 0
    for tap in range(TAPS - 1, -1, -1):
        value = (value << 1) | int(bits[tap])
    return f"{value:064x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=4000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    with open(args.out, "w", encoding="ascii") as out:
        for bits in word_stream(rng, args.words):
            count, nonmono, over, anyset = reference(bits)
            out.write(f"{to_hex(bits)} {count:x} {nonmono:x} {over:x} {anyset:x}\n")


if __name__ == "__main__":
    main()
