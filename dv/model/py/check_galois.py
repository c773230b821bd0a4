#!/usr/bin/env python3
"""Model encoder and hard decoder against galois."""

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

CODES = [(458, 410), (200, 152), (512, 464), (60, 44), (64, 32), (6, 3)]


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL: {what}")


def field():
    return galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")


def code_for(gf, n, k):
    # Shortened codes come from the full-length code by passing k message symbols.
    return galois.ReedSolomon(1023, 1023 - (n - k), field=gf, alpha=gf.primitive_element, c=1)


def to_galois(word):
    """Model order (index = position) to galois order (highest degree first)."""
    return list(reversed(word))


def from_galois(array):
    return [int(v) for v in reversed(array.tolist())]


def syndromes(gf, n, k, word):
    poly = galois.Poly(to_galois(word), field=gf)
    points = gf.primitive_element ** np.arange(1, n - k + 1)
    return [int(v) for v in poly(points)]


def galois_decode(gf, rs, n, k, word, erased):
    """Bounded-distance errors-and-erasures decoding; None when it fails."""
    received = gf(to_galois(word))
    erasures = np.array(to_galois([bool(e) for e in erased]))
    if sum(erased) > n - k:
        return None
    decoded, count = rs.decode(received, erasures=erasures, output="codeword", errors=True)
    if count < 0:
        return None
    result = from_galois(decoded)

    # Accept only a codeword within the decoding radius
    if any(syndromes(gf, n, k, result)):
        return None
    errors = sum(1 for i in range(n) if not erased[i] and result[i] != word[i])
    if 2 * errors + sum(erased) > n - k:
        return None
    return result


def check_encoding(checker, gf, rng, n, k, trials):
    rs = code_for(gf, n, k)
    for _ in range(trials):
        msg = [rng.randrange(1024) for _ in range(k)]
        rc, cw = brc_model.encode(n, k, msg)
        expected = from_galois(rs.encode(gf(list(reversed(msg)))))
        checker.check(rc == 0 and cw == expected, f"encode ({n},{k})")
        rc, syn = brc_model.syndromes(n, k, cw)
        checker.check(rc == 1 and not any(syn), f"codeword syndromes ({n},{k})")

        # Compare syndromes of a corrupted word
        word = list(cw)
        for _ in range(3):
            word[rng.randrange(n)] ^= rng.randrange(1, 1024)
        rc, syn = brc_model.syndromes(n, k, word)
        checker.check(syn == syndromes(gf, n, k, word), f"syndromes ({n},{k})")


def corrupt(rng, n, cw, erasures, errors):
    word = list(cw)
    erased = [0] * n
    positions = rng.sample(range(n), erasures + errors)
    for pos in positions[:erasures]:
        erased[pos] = 1
        if rng.random() < 0.5:
            word[pos] ^= rng.randrange(1, 1024)
    for pos in positions[erasures:]:
        word[pos] ^= rng.randrange(1, 1024)
    return word, erased


def check_hard(checker, gf, rng, n, k, trials, with_erasures):
    rs = code_for(gf, n, k)
    par = n - k
    stats = {"corrected": 0, "failed": 0, "erasures": 0}
    for _ in range(trials):
        msg = [rng.randrange(1024) for _ in range(k)]
        _, cw = brc_model.encode(n, k, msg)
        erasures = rng.randrange(par + 3) if with_erasures else 0
        erasures = min(erasures, n)
        radius = max(0, (par - erasures) // 2)
        errors = min(rng.randrange(radius + 3), n - erasures)
        word, erased = corrupt(rng, n, cw, erasures, errors)

        rc, out, err_count, rho = brc_model.hard_decode(n, k, word, erased)
        expected = galois_decode(gf, rs, n, k, word, erased)
        what = f"({n},{k}) {errors} errors {erasures} erasures: model {rc}"
        checker.check(rho == erasures, what + " erasure count")
        if erasures > par:
            checker.check(rc == brc_model.TOO_MANY_ERASURES and out == word, what)
            stats["erasures"] += 1
        elif expected is None:
            checker.check(rc == brc_model.FAILED and out == word and err_count == 0,
                          what + ", galois failed")
            stats["failed"] += 1
        else:
            changed = sum(1 for i in range(n) if expected[i] != word[i])
            ok_rc = rc == (brc_model.CLEAN if changed == 0 else brc_model.CORRECTED)
            checker.check(ok_rc and out == expected and err_count == changed,
                          what + f", galois corrected {changed}")
            if 2 * errors + erasures <= par:
                checker.check(out == cw, what + " within the radius")
            stats["corrected"] += 1
    return stats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=40)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    gf = field()
    checker = Checker()
    print(f"check_galois: seed {args.seed}, {gf.name} with {gf.irreducible_poly}")

    for n, k in CODES:
        check_encoding(checker, gf, rng, n, k, args.trials // 4)
        print(f"  ({n},{k}) encoding and syndromes checked")
        for with_erasures in (False, True):
            stats = check_hard(checker, gf, rng, n, k, args.trials, with_erasures)
            kind = "errors and erasures" if with_erasures else "errors only"
            print(f"  ({n},{k}) {kind}: {stats['corrected']} corrected, {stats['failed']} failed,"
                  f" {stats['erasures']} over the erasure limit")

    print(f"{checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
