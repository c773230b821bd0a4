#!/usr/bin/env python3
"""Brute-force Chase check of the soft results that the top-level testbench saw at the ports."""

import argparse
import itertools
import multiprocessing
import os
import sys
import time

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
REASON_EXPIRED = 7
REASON_NAMES = ["NONE", "LENGTH", "PROFILE", "ERASURES", "NOT_ADMITTED", "SOFT_FAILED",
                "INTEGRITY", "EXPIRED"]
CHANNEL_NAMES = {0: "AWGN", 1: "burst"}

# Field and decoders of this process, which the workers inherit when they fork
FIELD = None
DECODERS = {}


def read_words(path):
    """Words as dictionaries, the count the simulation wrote at the end, and the profiles."""
    words = []
    written = None
    profiles = []
    profile = None
    with open(path, encoding="ascii") as handle:
        lines = [line.split() for line in handle if line.strip()]
    index = 0
    while index < len(lines):
        fields = lines[index]
        if fields[0] == "end":
            written = int(fields[1])
            break
        if fields[0] == "profile":
            profile = {"name": fields[1]}
            profile.update({fields[j]: int(fields[j + 1]) for j in range(2, len(fields) - 1, 2)})
            profiles.append(profile)
            index += 1
            continue
        if fields[0] != "word" or index + 2 >= len(lines):
            raise ValueError(f"{path}: malformed record at line {index + 1}")
        header = {fields[j]: int(fields[j + 1]) for j in range(0, len(fields), 2)}
        llr_line = lines[index + 1]
        result_line = lines[index + 2]
        if llr_line[0] != "llr" or result_line[0] != "result":
            raise ValueError(f"{path}: malformed record at line {index + 1}")
        header["llr"] = [int(v) for v in llr_line[1:]]
        header["result"] = [int(v) for v in result_line[1:]]
        if profile is not None:
            header["profile"] = profile["name"]
        else:
            header["profile"] = f"({header['n']},{header['k']}) eta {header['eta']}"
        words.append(header)
        index += 3
    return words, written, profiles


def eta_job_of(word, erased):
    return max(0, min(word["eta"], word["n"] - word["k"] - sum(erased)))


def rtl_corrected(word):
    return word["soft"] == 1 and word["outcome"] == OUTCOME_CORRECTED


def decoder_of(n, k):
    if (n, k) not in DECODERS:
        DECODERS[(n, k)] = Decoder(FIELD, n, k)
    return DECODERS[(n, k)]


def brute_force(job):
    """First test vector that galois decodes within the radius, and checks of the RTL result."""
    number, word = job
    started = time.process_time()
    n, k = word["n"], word["k"]
    decoder = decoder_of(n, k)
    hard, rel, weak, erased = metrics(n, word["thresh"], word["llr"])
    vectors = test_vectors(n, k, word["eta"], hard, rel, weak, erased)
    index, result = decoder.first_decodable(vectors, erased)
    count = 1 << eta_job_of(word, erased)

    # An RTL result must be a codeword within the radius of its chosen vector
    problems = []
    if rtl_corrected(word):
        tv = word["tv"]
        if not 0 <= tv < count:
            problems.append(f"chosen index {tv} outside {count} test vectors")
        else:
            _, vector = next(itertools.islice(
                test_vectors(n, k, word["eta"], hard, rel, weak, erased), tv, None))
            if not decoder.within_radius(vector, erased, word["result"]):
                problems.append(f"result is not a codeword within the radius of vector {tv}")
    return {
        "number": number,
        "index": index,
        "result": result,
        "vectors": count if index < 0 else index + 1,
        "count": count,
        "rho": sum(erased),
        "problems": problems,
        "seconds": time.process_time() - started,
    }


def expected_cost(word):
    """Vectors the search will decode, so that the longest searches start first."""
    if rtl_corrected(word):
        return word["tv"] + 1
    return 1 << word["eta"]


def rtl_text(word):
    reason = word["reason"]
    name = REASON_NAMES[reason] if 0 <= reason < len(REASON_NAMES) else str(reason)
    if word["soft"] != 1:
        return f"not admitted (reason {name})"
    if rtl_corrected(word):
        return f"corrected with vector {word['tv']}"
    if reason == REASON_SOFT_FAILED:
        return "soft failed"
    return f"reason {name}"


def classify(word, check):
    """Agreement class of one word and, for a miss, its cause."""
    index, result, tv = check["index"], check["result"], word["tv"]
    if word["soft"] != 1:
        return "refused", "the word was not admitted, so there is no soft result to compare"
    if word["reason"] == REASON_EXPIRED:
        return "expired", "the soft job expired, so there is no soft result to compare"
    if rtl_corrected(word):
        if index == tv and result == word["result"]:
            return "agree", ""
        if index == tv:
            differ = sum(1 for a, b in zip(result, word["result"]) if a != b)
            return "miss", (f"the RTL's word differs from the decoded vector {tv} in {differ}"
                            " positions")
        if index < 0:
            return "miss", f"no test vector decodes, yet the RTL corrected with vector {tv}"
        if index < tv:
            return "miss", f"vector {index} decodes, yet the RTL chose the later vector {tv}"
        return "miss", (f"the RTL chose vector {tv}, which does not decode; the first that does"
                        f" is {index}")
    if word["reason"] == REASON_SOFT_FAILED:
        if index < 0:
            return "agree", ""
        return "miss", f"vector {index} decodes, yet the RTL found no passing vector"
    return "miss", f"the soft job left with {rtl_text(word)}"


def selection_text(word, indices):
    """Polynomial selection of the reference model at the given vectors."""
    try:
        import ctypes
        import brc_model
    except (ImportError, OSError) as error:
        return f"model selection not available ({error})"
    texts = []
    llr = (ctypes.c_int * brc_model.LLR_LEN)(*word["llr"])
    for index in sorted(set(indices)):
        q0 = brc_model.PolyArray()
        q1 = brc_model.PolyArray()
        roots = ctypes.c_int()
        passed = brc_model._lib.brc_model_interp_vector(
            word["n"], word["k"], word["eta"], word["thresh"], llr, index, q0, q1,
            ctypes.byref(roots))
        degree = max((j for j in range(len(q1)) if q1[j] != 0), default=-1)
        texts.append(f"vector {index}: deg q1 {degree}, {roots.value} roots,"
                     f" {'passes' if passed == 1 else 'fails'} selection")
    return "; ".join(texts)


def attribution(word, check):
    """Whether the reference model's LCC decoder makes the RTL's decision."""
    if "model_rc" not in word:
        return "the reference model's decision was not recorded"
    rtl = (1, word["tv"]) if rtl_corrected(word) else (0, -1)
    model = (1, word["model_tv"]) if word["model_rc"] == 1 else (0, -1)
    model_text = (f"corrected with vector {model[1]}" if model[0] == 1 else "soft failed")
    if rtl != model:
        return f"the reference model {model_text}, so the RTL differs from the model"
    indices = [i for i in (check["index"], word["tv"]) if 0 <= i < check["count"]]
    return (f"the reference model also {model_text}, so the LCC rule differs from"
            f" bounded-distance decoding here ({selection_text(word, indices)})")


def describe(word, check):
    channel = CHANNEL_NAMES.get(word.get("kind"), "")
    seed = f" seed {word['seed']}" if "seed" in word else ""
    return (f"{word['profile']}{seed} word {word['word']} ({word['n']},{word['k']}) eta"
            f" {word['eta']} rho {check['rho']}{' ' + channel if channel else ''}")


def run_checks(words, jobs):
    """Brute-force results of every word, in the order of the words."""
    order = sorted(range(len(words)), key=lambda i: -expected_cost(words[i]))
    work = [(i, words[i]) for i in order]
    checks = [None] * len(words)
    step = max(1, len(words) // 20)
    started = time.time()
    if jobs > 1:
        pool = multiprocessing.get_context("fork").Pool(jobs)
        results = pool.imap_unordered(brute_force, work, chunksize=1)
    else:
        pool = None
        results = map(brute_force, work)
    vectors = 0
    for done, check in enumerate(results, 1):
        checks[check["number"]] = check
        vectors += check["vectors"]
        if done % step == 0 or done == len(words):
            print(f"  {done} of {len(words)} words searched, {vectors} vectors decoded,"
                  f" {time.time() - started:.0f} s", flush=True)
    if pool is not None:
        pool.close()
        pool.join()
    return checks


def parse_expect(items):
    expect = {}
    for item in items:
        name, _, count = item.partition("=")
        expect[name] = int(count)
    return expect


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--words", required=True, nargs="+", help="files written by the chase"
                        " scenarios")
    parser.add_argument("--jobs", type=int, default=1, help="processes for the search")
    parser.add_argument("--per-profile", action="store_true",
                        help="apply the agreement minimum to each profile, and fail on any word"
                        " that was not admitted or expired")
    parser.add_argument("--expect", nargs="*", default=[], metavar="PROFILE=WORDS",
                        help="least number of words of a profile")
    args = parser.parse_args()
    started = time.time()

    # Read every file, failing on one that the simulation did not finish
    words = []
    profiles = []
    broken = 0
    for path in args.words:
        print(f"rtl_chase_check: reading {path}")
        if not os.path.exists(path):
            print(f"FAIL: {path} does not exist; run the simulation first")
            broken += 1
            continue
        file_words, written, file_profiles = read_words(path)
        if written is None or written != len(file_words):
            print(f"FAIL: the simulation did not finish {path} ({len(file_words)} words, end"
                  f" line {written})")
            broken += 1
        words += file_words
        profiles += file_profiles
    if broken:
        print(f"0 passed, {broken} failed")
        return 1

    # Compile the decoder once before the workers fork
    global FIELD
    FIELD = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
    for n, k in sorted({(w["n"], w["k"]) for w in words}):
        decoder_of(n, k).first_decodable([(0, [0] * n)], [0] * n)
    print(f"rtl_chase_check: {len(words)} words, {args.jobs} processes")
    checks = run_checks(words, args.jobs)

    # Compare, profile by profile
    names = list(dict.fromkeys(w["profile"] for w in words))
    tally = {name: {"words": 0, "agree": 0, "miss": 0, "refused": 0, "expired": 0,
                    "corrected": 0, "failed": 0, "decodes": 0} for name in names}
    misses = []
    for word, check in zip(words, checks):
        for problem in check["problems"]:
            broken += 1
            print(f"FAIL: {describe(word, check)}: {problem}")
        counts = tally[word["profile"]]
        counts["words"] += 1
        counts["corrected"] += rtl_corrected(word)
        counts["failed"] += word["soft"] == 1 and word["reason"] == REASON_SOFT_FAILED
        counts["decodes"] += check["index"] >= 0
        kind, cause = classify(word, check)
        counts[kind] += 1
        if kind != "agree":
            expects = (f"corrected with vector {check['index']}" if check["index"] >= 0 else
                       f"no vector of {check['count']} decodes")
            misses.append(f"{describe(word, check)}: RTL {rtl_text(word)}, check expects"
                          f" {expects}; {cause}; {attribution(word, check)}")

    for miss in misses:
        print(f"MISS: {miss}")

    # Agreement of each profile and of all words
    expect = parse_expect(args.expect)
    for name in names:
        counts = tally[name]
        ratio = counts["agree"] / counts["words"]
        seeds = sorted({p["seed"] for p in profiles if p["name"] == name and "seed" in p})
        seed_text = f", seeds {' '.join(str(s) for s in seeds)}" if seeds else ""
        print(f"profile {name}: agreement {100.0 * ratio:.2f}% ({counts['agree']} of"
              f" {counts['words']} words{seed_text}); RTL corrected {counts['corrected']}, soft"
              f" failed {counts['failed']}; brute force decodes {counts['decodes']}; misses"
              f" {counts['miss']}, not admitted {counts['refused']}, expired"
              f" {counts['expired']}")
        if args.per_profile and ratio < AGREEMENT_MIN:
            print(f"FAIL: profile {name} agreement below {100.0 * AGREEMENT_MIN:.0f}%")
            broken += 1
        if args.per_profile and counts["refused"] + counts["expired"] > 0:
            print(f"FAIL: profile {name} has words without a soft result")
            broken += 1
    for name, count in expect.items():
        have = tally[name]["words"] if name in tally else 0
        if have < count:
            print(f"FAIL: profile {name} has {have} words, at least {count} required")
            broken += 1

    agree = sum(counts["agree"] for counts in tally.values())
    ratio = agree / len(words) if words else 0.0
    print(f"agreement {100.0 * ratio:.1f}% over {len(words)} words")
    if not words or ratio < AGREEMENT_MIN:
        print(f"FAIL: agreement below {100.0 * AGREEMENT_MIN:.0f}%")
        broken += 1
    cpu = sum(check["seconds"] for check in checks)
    print(f"rtl_chase_check: {time.time() - started:.0f} s, search CPU time {cpu:.0f} s")
    print(f"{len(words) + 1 - broken} passed, {broken} failed")
    return 0 if broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
