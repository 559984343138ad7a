#!/usr/bin/env python3
"""Symbol-level model of the search's candidate places on a repeated frame, under three pool rules."""

import argparse
import random

PLACES = 4
WAIT = 512
DECODER_DELAY = 33
BAR_SLOTS = 4


class Candidate:
    def __init__(self, phase, ok_before):
        self.phase = phase
        self.count = 0
        self.match = False
        self.ok_before = ok_before
        self.failed_before = False
        self.failed_renewal = False
        self.tested = False

    def complete(self, code):
        return self.count == code

    def known_ok(self, code, kept):
        # The search keeps a codeword through one failed payload; the rules before it kept the last
        # payload's result
        if kept:
            if self.complete(code):
                return self.match or (self.ok_before and not self.failed_before)
            return self.ok_before
        return self.match if self.complete(code) else self.ok_before


def run(windows, slot, code, enable, rule, rng, true_fail=0.0, horizon=24):
    """Decision of each symbol from the enable on. windows holds the slot phases of header-like
    windows, the true header at phase 0. Returns (first lock on the true header or None, false locks)."""
    places = [None] * PLACES
    settled_at = enable + WAIT
    crowded = 0
    crowded_seen = False
    bar_phase, bar_left = None, 0
    false_locks = 0
    locked_until = lock_phase = None
    t = enable
    while t < enable + horizon * slot:
        phase = t % slot
        if locked_until is not None:
            # A false lock ends on its fourth failure, bars its phase and restarts the wait
            if t >= locked_until:
                locked_until = None
                bar_phase, bar_left = lock_phase, BAR_SLOTS
                places = [None] * PLACES
                settled_at, crowded, crowded_seen = t + WAIT, 0, False
            t += 1
            continue
        barred = bar_left > 0 and min((phase - bar_phase) % slot, (bar_phase - phase) % slot) <= 2
        if bar_left > 0 and phase == (bar_phase + 2) % slot:
            bar_left -= 1
        hit = phase in windows and not barred

        known = [c is not None and c.known_ok(code, rule == "crowded") for c in places]
        due = [c is not None and c.phase == phase for c in places]
        released = [rule == "crowded" and due[n] and crowded > 0 and not known[n] for n in range(PLACES)]
        # Once crowded, a candidate without a codeword also waits for one still on its first payload
        pending = [rule == "crowded" and crowded_seen and c is not None and not c.tested and not c.complete(code)
                   for c in places]
        blocked = [not known[n] and any(known[m] or pending[m] for m in range(PLACES) if m != n)
                   for n in range(PLACES)]
        verify = hit and any(due[n] and not blocked[n] and not released[n] for n in range(PLACES))
        if verify and t >= settled_at:
            if phase == 0:
                return t, false_locks
            false_locks += 1
            lock_phase = phase
            locked_until = t + 4 * slot + 13 + DECODER_DELAY
            t += 1
            continue

        kept = [places[n] is not None and not due[n] for n in range(PLACES)]
        free = [n for n in range(PLACES) if not kept[n]]
        if rule != "crowded" and not free:
            # A candidate whose payload failed is replaced before it is due: once its payload has
            # completed, or ("failed") also from its renewal on
            free = [n for n in range(PLACES) if not known[n] and
                    (places[n].complete(code) or (rule == "failed" and places[n].failed_renewal))]
        new_places = [places[n] if kept[n] else None for n in range(PLACES)]
        if any(due):
            n = due.index(True)
            if hit and not released[n]:
                renewed = Candidate(phase, known[n])
                renewed.failed_renewal = not known[n]
                renewed.failed_before = places[n].complete(code) and not places[n].match
                renewed.tested = True
                new_places[n] = renewed
        elif hit and free:
            new_places[free[0]] = Candidate(phase, False)
        elif hit:
            crowded, crowded_seen = 2 * slot, True
        if crowded > 0:
            crowded -= 1

        for c in new_places:
            if c is not None and not c.complete(code):
                c.count += 1
                if c.complete(code):
                    c.match = c.phase == 0 and rng.random() >= true_fail
        places = new_places
        t += 1
    return None, false_locks


def sweep(windows, slot, code, rule, step, seeds, true_fail):
    """Worst first good result in slots after the first header, enable points over the bound, false locks."""
    worst, over, false_locks = 0.0, 0, 0
    for offset in range(0, slot, step):
        for seed in range(seeds):
            enable = slot + offset
            first_header = (enable + 12 + slot - 1) // slot * slot - 12
            found, falses = run(windows, slot, code, enable, rule, random.Random(seed * 1000 + offset), true_fail)
            false_locks += falses
            if found is None:
                worst, over = float("inf"), over + 1
                continue
            # The first frame closes at the next header and its result follows the decoder delay
            good = (found - first_header + 12 + slot + DECODER_DELAY) / slot
            worst = max(worst, good)
            over += good > 12
    return worst, over, false_locks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bpsk", action="store_true")
    parser.add_argument("--windows", default="5,6,8,10", help="counts of windows beside the true header")
    parser.add_argument("--sets", type=int, default=4, help="random window sets per count")
    parser.add_argument("--spacing", type=int, default=8, help="least distance between two windows")
    parser.add_argument("--true-fail", type=float, default=0.0, help="chance that a true payload fails the test")
    parser.add_argument("--seeds", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    slot, code, span = (269, 255, 162) if args.bpsk else (141, 128, 74)
    step = 6 if args.bpsk else 3
    rng = random.Random(args.seed)
    for count in (int(value) for value in args.windows.split(",")):
        for _ in range(args.sets):
            slack = span - args.spacing * (count - 1)
            if slack < 0:
                break
            cuts = sorted(rng.randint(0, slack) for _ in range(count))
            phases = [13 + cuts[n] + args.spacing * n for n in range(count)]
            results = []
            for rule in ("complete", "failed", "crowded"):
                worst, over, falses = sweep({0, *phases}, slot, code, rule, step, args.seeds, args.true_fail)
                results.append(f"{rule} worst {worst:5.2f}, {over} over 12, {falses} false locks")
            print(f"pool_study: {count} windows at {phases}: " + "; ".join(results))


if __name__ == "__main__":
    main()
