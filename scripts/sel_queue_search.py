#!/usr/bin/env python3
"""Selector record queue search"""

import argparse
import sys
import time

# Timing facts of the model and where they come from:
# - A word's verdict reaches the selector one cycle before its pass-2 row 0, and row r follows
#   at +1+r with no gap (brc_hdd_pass2: verdict_valid_o with stage c, p2_valid_o registered).
# - Pass 2 starts exactly L = P + ceil(R/2) + 6 cycles after the eop row (brc_hdd_pkg
#   hdd_verdict_latency), so the spacing rules of brc_hdd_spacing and brc_hdd_core (word open,
#   BM free, Chien slot max(ceil(R/2), 4), pass 2 after the last one) give the earliest pass-2
#   start of a word from the word before it alone. The ring, pending and error-pattern rules and
#   input stalls only delay words, and any delay may be chosen here. Every word is a candidate,
#   because a word that the selector ignores lets no later word start earlier.
# - The admission decision comes 2 to 8 cycles after the verdict, in order, one a cycle (the
#   selection table of the soft-path design). Every word is admitted 8 cycles after its verdict,
#   because an earlier decision or a refusal only shortens or drops a record and frees its copy
#   no later, and the writer starts records in order, so no start and no array move comes
#   later. Aborts only drop records and are left out for the same reason.
# - Rows enter the input stage one cycle later, the array of a word is pending from the cycle
#   after its eop row is taken, and the load, queue, writer, spare-copy and commit rules are those
#   of brc_sel, brc_sel_hold and brc_sel_store, stepped once a cycle below.

BANKS = 4
STAGE_ROWS = 24
CAPACITY = 48
CANDS = 8
SPARES = 2
LONG_ROWS = 13
CHIEN_MAX = 64
# Spacing summary clamps, below which a term can hold back no later word
CLAMP = (0, -CHIEN_MAX, -(48 + CHIEN_MAX), -(128 + 48 + CHIEN_MAX))
WAIT = (1 << 20, 0, 0, 0)
EMPTY = ((), None, False, None, None, (), SPARES)


def chien(rows):
    return (rows + 1) // 2


def short_codes():
    """Every (rows, parity) of n <= 48, 2 <= n - k and k >= n - k"""
    return sorted({((n + 3) // 4, p) for n in range(4, 49) for p in range(2, n // 2 + 1)})


def step(state, stage_cap, verdict, row_in, decision):
    """One clock of the selector

    verdict is the parity of a new candidate, row_in (sop, eop, row, index) its pass-2 row and
    decision True, False or None. Returns the next state, whether a word found the array busy,
    whether the candidate queue overflowed, and whether the head was retired.
    """
    (cands, s0, active, pend, busy, stage, free) = state
    cands = [list(c) for c in cands]

    def drop(i):
        return cands[i][0] and not cands[i][1]

    # Writer
    if busy is not None:
        idx, limit_q, row_q = busy
        limit = cands[idx][2] if cands[idx][0] else limit_q
        finish = drop(idx) or row_q + BANKS >= limit
    else:
        finish = False
    writer_free = busy is None or finish
    alloc_ready = free > 0
    staged = len(stage) > 0
    head_drop = staged and drop(stage[0][0])
    from_stage = staged and not head_drop and writer_free and alloc_ready
    pop = from_stage or head_drop

    # Finished array
    load = discard = False
    if pend is not None:
        pidx, last_row = pend
        load_limit = min(2 * (last_row + 1), CAPACITY)
        fits = load_limit <= STAGE_ROWS
        load_ready = (not staged and writer_free and alloc_ready) or (
            fits and (len(stage) != stage_cap or pop))
        discard = drop(pidx)
        load = not discard and load_ready
    direct = load and not staged and writer_free and alloc_ready
    push = load and not direct
    move = load or discard
    accept = pend is None or move
    take = lost = False
    if s0 is not None:
        sop, eop, row, sidx = s0
        take = accept if sop else active
        lost = sop and not accept

    # Head of the candidate queue
    commit = bool(cands) and cands[0][0] and cands[0][3]
    freed = commit and (cands[0][1] and not cands[0][5] or cands[0][4])
    start = direct or from_stage
    start_idx = pend[0] if direct else (stage[0][0] if from_stage else None)
    new_free = free - int(start) + int(freed)
    overflow = verdict is not None and len(cands) >= CANDS and not commit

    # Candidate flags
    if decision is not None:
        d = next(i for i, c in enumerate(cands) if not c[0])
        cands[d][0] = True
        cands[d][1] = decision
        cands[d][6] = 0
    if lost:
        cands[sidx][5] = True
    if s0 is not None and eop and not take:
        cands[sidx][3] = True
    if discard:
        cands[pend[0]][3] = True
    if start:
        cands[start_idx][4] = True
    if finish:
        cands[busy[0]][3] = True
    if head_drop:
        cands[stage[0][0]][3] = True

    # Queue and writer
    new_stage = list(stage[1:] if pop else stage)
    if push:
        new_stage.append((pend[0], load_limit))
    new_busy = (busy[0], busy[1], busy[2] + BANKS) if busy is not None and not finish else None
    if direct:
        new_busy = (pend[0], load_limit, 0)
    if from_stage:
        new_busy = (stage[0][0], stage[0][1], 0)

    # Array and input stage
    new_pend = None if move else pend
    new_active = active
    if s0 is not None:
        new_active = take and not eop
        if take and eop:
            new_pend = (sidx, row)

    # Age the undecided candidates and queue a new one. The writer compares whole cycles of
    # four rows, so the parity is kept rounded up to four, and zero once the record is done.
    for c in cands:
        if not c[0]:
            c[6] += 1
        if c[3]:
            c[2] = 0
    if verdict is not None:
        cands.append([False, False, -(-verdict // BANKS) * BANKS, False, False, False, 1])

    # Retire the head and renumber
    shift = int(commit)
    if commit:
        cands.pop(0)
    new_stage = tuple((i - shift, lim) for (i, lim) in new_stage)
    if new_busy is not None:
        new_busy = (new_busy[0] - shift,) + new_busy[1:]
    if new_pend is not None:
        new_pend = (new_pend[0] - shift, new_pend[1])
    new_s0 = None if row_in is None else row_in[:3] + (row_in[3] - shift,)
    new_cands = tuple(tuple(c) for c in cands)
    return ((new_cands, new_s0, new_active, new_pend, new_busy, new_stage, new_free), lost,
            overflow, shift)


def row_of(stream):
    """Pass-2 row that a stream (index, row, rows, last, parity) presents"""
    idx, row, rows, last, parity = stream
    # A long word is placed as its 24th row on its last, which gives the full-size limit
    return (row == 0, last, 23 if rows == 0 and last else row, idx)


def next_streams(stream):
    """Streams of the next cycle; a long word may end on any row from its 13th"""
    if stream is None or stream[3]:
        return [None]
    idx, row, rows, last, parity = stream
    if rows:
        return [(idx, row + 1, rows, row + 2 == rows, parity)]
    nrow = min(row + 1, LONG_ROWS - 1)
    if nrow < LONG_ROWS - 1:
        return [(idx, nrow, 0, False, parity)]
    return [(idx, nrow, 0, False, parity), (idx, nrow, 0, True, parity)]


def spacing_after(rows, parity):
    """Spacing summary in the cycle after a short word's verdict"""
    c = chien(rows)
    return (rows - 1, max(c, 4) - c - 1, -c - 1, -parity - c - 1)


def spacing_long_end(parity):
    """Spacing summary on a long word's last row, taken as the longest word's, which lets every
    later word start at least as early as any real word of 13 rows or more does"""
    rows = 128
    c = chien(rows)
    summary = (0, max(c, 4) - c - rows, -c - rows, -parity - c - rows)
    return tuple(max(v, lo) for v, lo in zip(summary, CLAMP))


def age_spacing(s):
    # A long word's spacing is only set on its last row
    if s == WAIT:
        return s
    return tuple(max(v - 1, lo) for v, lo in zip(s, CLAMP))


def allowed(s, rows, parity):
    c = chien(rows)
    return (s[0] <= 0 and s[1] + c <= 0 and s[2] + parity + c <= 0
            and s[3] + rows + parity + c <= 0)


def search(stage_cap, verbose=True):
    # Words that differ only in parity within four rows give the selector the same record, and
    # the larger parity spaces the next word no later, so each group offers its largest parity
    groups = {}
    for rows, parity in short_codes():
        groups.setdefault((rows, -(-parity // BANKS)), []).append(parity)
    for parity in range(2, 49):
        groups.setdefault((0, -(-parity // BANKS)), []).append(parity)
    groups = [(rows, sorted(ps, reverse=True)) for (rows, _), ps in sorted(groups.items())]

    start = (EMPTY, None, CLAMP)
    seen = {(EMPTY, None): [CLAMP]}
    frontier = [start]
    parent = {}
    deepest = 0
    deepest_node = None
    losses = 0
    overflows = 0
    states = 1
    cycle = 0
    t0 = time.time()
    while frontier:
        cycle += 1
        nxt = []
        for node in frontier:
            state, stream, spacing = node
            cands = state[0]

            # Admit every word at the latest decision
            und = [c for c in cands if not c[0]]
            decisions = [True] if und and und[0][6] >= 8 else [None]

            # Verdicts: none, or any word that the spacing allows
            verdicts = [None]
            for rows, parities in groups:
                for parity in parities:
                    if allowed(spacing, rows or LONG_ROWS, parity):
                        verdicts.append((rows, parity))
                        break

            row_in = row_of(stream) if stream is not None else None
            for v in verdicts:
                if v is not None:
                    follow = [(len(cands), 0, v[0], v[0] == 1, v[1])]
                    nsp = spacing_after(*v) if v[0] else WAIT
                else:
                    follow = next_streams(stream)
                    nsp = age_spacing(spacing)
                for d in decisions:
                    ns, lost, over, shift = step(state, stage_cap, None if v is None else v[1],
                                                 row_in, d)
                    if lost or over:
                        losses += int(lost)
                        overflows += int(over)
                        continue
                    for nstream in follow:
                        if nstream is not None:
                            nstream = (nstream[0] - shift,) + nstream[1:]
                        sp = nsp
                        if nstream is not None and nstream[2] == 0 and nstream[3]:
                            sp = spacing_long_end(nstream[4])

                        # Keep a state only if none seen has the same selector and looser spacing
                        key = (ns, nstream)
                        known = seen.setdefault(key, [])
                        if any(all(a <= b for a, b in zip(k, sp)) for k in known):
                            continue
                        known.append(sp)
                        states += 1
                        nn = (ns, nstream, sp)
                        parent[nn] = (node, v, d)
                        nxt.append(nn)
                        if len(ns[5]) > deepest:
                            deepest = len(ns[5])
                            deepest_node = nn
        frontier = nxt
        if verbose and cycle % 20 == 0:
            print(f"  cycle {cycle}: {states} states, {len(frontier)} new, deepest queue "
                  f"{deepest}, {time.time() - t0:.0f} s", flush=True)
    return deepest, losses, overflows, states, deepest_node, parent


def trace(node, parent):
    steps = []
    while node in parent:
        prev, v, d = parent[node]
        steps.append((v, d))
        node = prev
    return steps[::-1]


def replay(path, stage_cap):
    """Run the events that the selector testbench printed and compare the queue depth"""
    words = {}
    admits = {}
    depth_sim = {}
    for line in open(path):
        if "queue_trace:" not in line:
            continue
        f = line.split("queue_trace:")[1].split()
        if f[0] == "W":
            words[int(f[1])] = (int(f[2]), int(f[3]), int(f[4]))
        elif f[0] == "A":
            admits[int(f[1])] = f[2] == "1"
        elif f[0] == "Q":
            depth_sim[int(f[1])] = int(f[2])
    rows_at = {}
    for number, (verdict, (sop, rows, parity)) in enumerate(sorted(words.items())):
        for r in range(rows):
            rows_at[sop + r] = (r == 0, r + 1 == rows, r, number)
    last = max(list(rows_at) + list(admits)) + 200
    state = EMPTY
    retired = 0
    sim = 0
    deepest = 0
    mismatches = 0
    for cycle in range(last):
        row_in = rows_at.get(cycle)
        if row_in is not None:
            row_in = row_in[:3] + (row_in[3] - retired,)
        verdict = words[cycle][2] if cycle in words else None
        state, lost, over, shift = step(state, stage_cap, verdict, row_in, admits.get(cycle))
        retired += shift
        if lost or over:
            print(f"  cycle {cycle}: {'array busy' if lost else 'candidate overflow'}")

        # The testbench samples the queue once the cycle's inputs are taken
        sim = depth_sim.get(cycle, sim)
        deepest = max(deepest, len(state[5]))
        if len(state[5]) != sim:
            mismatches += 1
    return deepest, max(depth_sim.values(), default=0), mismatches, last


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stage", type=int, default=8, help="queue slots in the model")
    parser.add_argument("--replay", help="selector testbench log run with +queue_trace")
    args = parser.parse_args()
    if args.replay:
        model, sim, mismatches, cycles = replay(args.replay, args.stage)
        print(f"sel_queue_search: replay of {args.replay}: model queues at most {model}, "
              f"simulation {sim}, {mismatches} of {cycles} cycles differ")
        return 1 if mismatches else 0

    print(f"sel_queue_search: every word sequence, queue of {args.stage} in the model",
          flush=True)
    t0 = time.time()
    deepest, losses, overflows, states, node, parent = search(args.stage)
    print(f"sel_queue_search: {states} states in {time.time() - t0:.0f} s")
    print(f"sel_queue_search: at most {deepest} records waiting, {losses} words finding the "
          f"array busy, {overflows} candidate queue overflows")
    if node is not None:
        # A long word here is the model's stand-in, streamed for as few rows as the search chose
        # and spaced as the longest word, so it need not be a code of that many rows
        print(f"sel_queue_search: a sequence that queues {deepest} records "
              "(cycle, verdict (rows or 0 for long, parity), admission)")
        for cyc, (v, d) in enumerate(trace(node, parent)):
            if v is not None or d is not None:
                print(f"  {cyc} {v} {d}")
    bad = deepest > 3 or losses > 0 or overflows > 0
    print("sel_queue_search: FAIL" if bad else "sel_queue_search: PASS")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
