#!/usr/bin/env python3
"""Brute-force Chase check of the model's soft decoder."""

import argparse
import os
import random
import sys

import numpy as np

# Run galois's compiled decoder on one thread, which is several times faster for small batches
os.environ.setdefault("NUMBA_NUM_THREADS", "1")

try:
    import galois
except ImportError:
    print("galois is not installed: pip install galois")
    print("0 passed, 1 failed")
    sys.exit(1)

import brc_model

LLR_MAG_MAX = 15
SYM_BITS = 10
AGREEMENT_MIN = 0.99

# (n, k, eta, snr in centi-dB, channel kind, words that fail hard decoding)
RUNS = [
    (458, 410, 6, 600, 0, 20),
    (458, 410, 5, 620, 1, 10),
    (200, 152, 7, 550, 0, 12),
    (60, 44, 6, 550, 0, 100),
]


def metrics(n, thresh, llr):
    """Hard decision, reliability, least reliable bit and erasure flag per symbol."""
    hard, rel, weak, erased = [], [], [], []
    for i in range(n):
        bits = llr[SYM_BITS * i:SYM_BITS * (i + 1)]
        mags = [min(abs(v), LLR_MAG_MAX) for v in bits]
        hard.append(sum(1 << b for b, v in enumerate(bits) if v < 0))
        rel.append(min(mags))
        weak.append(mags.index(min(mags)))
        erased.append(1 if sum(1 for m in mags if m < thresh) >= 2 else 0)
    return hard, rel, weak, erased


def test_vectors(n, k, eta, hard, rel, weak, erased):
    """Yield (index, word) in index order; mask bit j flips the rank-j weak bit."""
    order = sorted(range(n), key=lambda i: (0 if erased[i] else 1, rel[i], i))
    unreliable = order[:n - k]
    rho = sum(erased)
    eta_job = max(0, min(eta, n - k - rho))
    ranked = [i for i in unreliable if not erased[i]][:eta_job]
    for index in range(1 << eta_job):
        mask = index ^ (index >> 1)
        word = list(hard)
        for rank, pos in enumerate(ranked):
            if (mask >> rank) & 1:
                word[pos] ^= 1 << weak[pos]
        yield index, word


class Decoder:
    """Bounded-distance errors-and-erasures decoding with galois."""

    def __init__(self, gf, n, k):
        self.gf = gf
        self.n = n
        self.k = k
        self.rs = galois.ReedSolomon(1023, 1023 - (n - k), field=gf, alpha=gf.primitive_element,
                                     c=1)
        self.points = gf.primitive_element ** np.arange(1, n - k + 1)

    def within_radius(self, word, erased, result):
        poly = galois.Poly(result[::-1], field=self.gf)
        if np.any(poly(self.points) != 0):
            return False
        errors = sum(1 for i in range(self.n) if not erased[i] and result[i] != word[i])
        return 2 * errors + sum(erased) <= self.n - self.k

    def first_decodable(self, vectors, erased):
        """Lowest index whose vector decodes, with the decoded word; vectors in index order."""
        if sum(erased) > self.n - self.k:
            return -1, None
        mask = np.array([erased[::-1]], dtype=bool)

        # Decode one vector a call, because galois's cost is per vector and the first vector
        # that decodes ends the search
        for index, word in vectors:
            received = self.gf(np.array([word[::-1]]))
            decoded, counts = self.rs.decode(received, erasures=mask, output="codeword",
                                             errors=True)
            if counts[0] < 0:
                continue
            result = [int(v) for v in decoded[0].tolist()[::-1]]
            if self.within_radius(word, erased, result):
                return index, result
        return -1, None


def run(gf, rng, n, k, eta, snr, kind, wanted, thresh, seed):
    decoder = Decoder(gf, n, k)
    agree = 0
    broken = 0
    misses = []
    words = 0
    tried = 0
    while words < wanted and tried < 200 * wanted:
        tried += 1
        msg = [rng.randrange(1024) for _ in range(k)]
        cw = [int(v) for v in decoder.rs.encode(gf(msg[::-1])).tolist()[::-1]]
        _, llr = brc_model.channel(seed * 100003 + tried, kind, snr, 150, n, k, cw)
        hard, rel, weak, erased = metrics(n, thresh, llr)
        vectors = list(test_vectors(n, k, eta, hard, rel, weak, erased))

        # Keep only words that the hard decoder fails
        index, _ = decoder.first_decodable(vectors[:1], erased)
        if index == 0:
            continue
        words += 1

        index, result = decoder.first_decodable(vectors, erased)
        rc, out, tv_index, _, _ = brc_model.soft_decode(n, k, eta, thresh, llr)

        # Check the model's result against its own chosen vector
        if rc == 1 and not (0 <= tv_index < len(vectors) and
                            decoder.within_radius(vectors[tv_index][1], erased, out)):
            broken += 1
            print(f"FAIL: ({n},{k}) word {tried}: soft result is not within the radius of"
                  f" vector {tv_index}")

        if index < 0:
            same = rc == 0
        else:
            same = rc == 1 and tv_index == index and out == result
        if same:
            agree += 1
        else:
            misses.append(f"({n},{k}) eta {eta} word {tried}: erasures {sum(erased)},"
                          f" brute force index {index}, model rc {rc} index {tv_index}")
    print(f"  ({n},{k}) eta {eta} {'awgn' if kind == 0 else 'burst'} {snr / 100:.2f} dB:"
          f" {agree} of {words} agree")
    return agree, words, broken, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--thresh", type=int, default=2)
    parser.add_argument("--scale", type=float, default=1.0, help="scale the word counts")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    gf = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
    print(f"chase_check: seed {args.seed}, erasure threshold {args.thresh}")

    agree = 0
    words = 0
    broken = 0
    misses = []
    for n, k, eta, snr, kind, wanted in RUNS:
        count = max(1, int(wanted * args.scale))
        run_agree, run_words, run_broken, run_misses = run(gf, rng, n, k, eta, snr, kind, count,
                                                           args.thresh, args.seed)
        agree += run_agree
        words += run_words
        broken += run_broken
        misses += run_misses

    for miss in misses:
        print(f"MISS: {miss}")
    ratio = agree / words if words else 0.0
    print(f"agreement {100.0 * ratio:.1f}% over {words} words")
    if words == 0 or ratio < AGREEMENT_MIN:
        print(f"FAIL: agreement below {100.0 * AGREEMENT_MIN:.0f}%")
        broken += 1

    # Count the per-word result checks and the agreement check
    print(f"{words + 1 - broken} passed, {broken} failed")
    return 0 if broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
