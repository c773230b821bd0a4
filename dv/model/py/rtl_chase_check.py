#!/usr/bin/env python3
"""Brute-force Chase check of the soft results that the top-level testbench saw at the ports."""

import argparse
import os
import sys

os.environ.setdefault("NUMBA_NUM_THREADS", "1")

try:
    import galois
except ImportError:
    print("galois is not installed: pip install galois")
    print("0 passed, 1 failed")
    sys.exit(1)

from chase_check import AGREEMENT_MIN, Decoder, metrics, test_vectors

OUTCOME_CORRECTED = 1
REASON_SOFT_FAILED = 5
REASON_NAMES = ["NONE", "LENGTH", "PROFILE", "ERASURES", "NOT_ADMITTED", "SOFT_FAILED",
                "INTEGRITY", "EXPIRED"]


def read_words(path):
    """Words as dictionaries, and the count the simulation wrote at the end."""
    words = []
    written = None
    with open(path, encoding="ascii") as handle:
        lines = [line.split() for line in handle if line.strip()]
    index = 0
    while index < len(lines):
        fields = lines[index]
        if fields[0] == "end":
            written = int(fields[1])
            break
        if fields[0] != "word" or index + 2 >= len(lines):
            raise ValueError(f"{path}: malformed record at line {index + 1}")
        header = {fields[j]: int(fields[j + 1]) for j in range(0, len(fields), 2)}
        llr_line = lines[index + 1]
        result_line = lines[index + 2]
        if llr_line[0] != "llr" or result_line[0] != "result":
            raise ValueError(f"{path}: malformed record at line {index + 1}")
        header["llr"] = [int(v) for v in llr_line[1:]]
        header["result"] = [int(v) for v in result_line[1:]]
        words.append(header)
        index += 3
    return words, written


def check_word(gf, decoders, word):
    """Compare one RTL result with the brute-force decode; returns (agree, problems)."""
    n, k, eta, thresh = word["n"], word["k"], word["eta"], word["thresh"]
    if (n, k) not in decoders:
        decoders[(n, k)] = Decoder(gf, n, k)
    decoder = decoders[(n, k)]
    hard, rel, weak, erased = metrics(n, thresh, word["llr"])
    vectors = list(test_vectors(n, k, eta, hard, rel, weak, erased))
    index, result = decoder.first_decodable(vectors, erased)

    problems = []
    corrected = word["soft"] == 1 and word["outcome"] == OUTCOME_CORRECTED
    if corrected:
        tv = word["tv"]
        if not 0 <= tv < len(vectors):
            problems.append(f"chosen index {tv} outside {len(vectors)} test vectors")
        elif not decoder.within_radius(vectors[tv][1], erased, word["result"]):
            problems.append(f"result is not a codeword within the radius of vector {tv}")
        agree = index >= 0 and tv == index and word["result"] == result
    elif word["soft"] == 1 and word["reason"] == REASON_SOFT_FAILED:
        agree = index < 0
    else:
        agree = False
    return agree, index, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--words", required=True, help="file written by the chase test")
    args = parser.parse_args()

    print(f"rtl_chase_check: reading {args.words}")
    if not os.path.exists(args.words):
        print(f"FAIL: {args.words} does not exist; run the top_chase simulation first")
        print("0 passed, 1 failed")
        return 1
    words, written = read_words(args.words)
    if written is None or written != len(words):
        print(f"FAIL: the simulation did not finish the file ({len(words)} words, end line"
              f" {written})")
        print("0 passed, 1 failed")
        return 1

    gf = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
    decoders = {}
    agree = 0
    broken = 0
    misses = []
    for count, word in enumerate(words, 1):
        same, index, problems = check_word(gf, decoders, word)
        for problem in problems:
            broken += 1
            print(f"FAIL: word {word['word']} ({word['n']},{word['k']}): {problem}")
        if same:
            agree += 1
        else:
            reason = REASON_NAMES[word["reason"]] if 0 <= word["reason"] < 8 else word["reason"]
            misses.append(f"word {word['word']} ({word['n']},{word['k']}) eta {word['eta']}:"
                          f" brute force index {index}, RTL soft {word['soft']} outcome"
                          f" {word['outcome']} reason {reason} index {word['tv']}")
        if count % 20 == 0:
            print(f"  {count} of {len(words)} words checked, {agree} agree")

    for miss in misses:
        print(f"MISS: {miss}")
    ratio = agree / len(words) if words else 0.0
    print(f"agreement {100.0 * ratio:.1f}% over {len(words)} words")
    if not words or ratio < AGREEMENT_MIN:
        print(f"FAIL: agreement below {100.0 * AGREEMENT_MIN:.0f}%")
        broken += 1
    print(f"{len(words) + 1 - broken} passed, {broken} failed")
    return 0 if broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
