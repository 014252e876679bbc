#!/usr/bin/env python3
"""Scheduler timeslot records against maximum-weight matching."""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np
from scipy.optimize import linear_sum_assignment

PORTS = 9
NONE = -1

# targets of the requirements
INPUT_CELLS = 512
OCCUPANCY_RATIO = 1.5
WEIGHT_RATIO = 0.9

# saturation of the 10-bit weights
WEIGHT_MAX = 1023

# exit status when a target is missed, apart from errors
MISSED = 3

# arrival process of the testbench
LOAD = 0.9


def load_record(path):
    values = np.array(pathlib.Path(path).read_text().split(), dtype=np.int64)
    columns = 1 + 3 * PORTS + 1 + PORTS * PORTS
    if values.size == 0 or values.size % columns:
        raise ValueError(f"{path}: {values.size} values, not whole rows of {columns}")
    rows = values.reshape(-1, columns)
    start = 1
    arrival = rows[:, start:start + PORTS]
    start += PORTS
    grant = rows[:, start:start + PORTS]
    start += PORTS
    match = rows[:, start:start + PORTS]
    start += PORTS
    matched = rows[:, start]
    start += 1
    weight = rows[:, start:].reshape(-1, PORTS, PORTS)
    return rows[:, 0], arrival, grant, match, matched, weight


def max_weight(weight):
    rows, cols = linear_sum_assignment(weight, maximize=True)
    return int(weight[rows, cols].sum()), rows, cols


def check_arrivals(name, arrival, diagonal, problems):
    rate = np.mean(arrival != NONE)
    if abs(rate - LOAD) > 0.01:
        problems.append(f"{name}: arrival rate {rate:.4f}, expected {LOAD}")
    if diagonal:
        inputs = np.broadcast_to(np.arange(PORTS), arrival.shape)
        present = arrival != NONE
        own = np.mean(arrival[present] == inputs[present])
        next_port = np.mean(arrival[present] == (inputs[present] + 1) % PORTS)
        if abs(own - 1 / 3) > 0.01 or abs(next_port - 2 / 3) > 0.01:
            problems.append(f"{name}: diagonal split {own:.3f}/{next_port:.3f}")


def replay_switch(name, arrival, grant, weight, problems):
    """Occupancy of the scheduled switch, rebuilt from its grants and arrivals."""
    queue = np.zeros((PORTS, PORTS), dtype=np.int64)
    total = np.zeros(len(arrival), dtype=np.int64)
    peak = 0
    for slot in range(len(arrival)):
        # the matching of this row was made from the queues left by the previous timeslot
        if not np.array_equal(np.minimum(queue, WEIGHT_MAX), weight[slot]):
            problems.append(f"{name}: slot {slot} recorded weights differ from the rebuilt queues")
            return total, peak
        for source in range(PORTS):
            target = grant[slot, source]
            if target == NONE:
                continue
            if queue[source, target] <= 0:
                problems.append(f"{name}: slot {slot} grants empty voq ({source},{target})")
                return total, peak
            queue[source, target] -= 1
        for source in range(PORTS):
            target = arrival[slot, source]
            if target != NONE:
                queue[source, target] += 1
        total[slot] = queue.sum()
        peak = max(peak, int(queue.sum(axis=1).max()))
    return total, peak


def mwm_switch(arrival):
    """Switch that serves a maximum-weight matching of its queue lengths every slot."""
    queue = np.zeros((PORTS, PORTS), dtype=np.int64)
    total = np.zeros(len(arrival), dtype=np.int64)
    for slot in range(len(arrival)):
        if queue.any():
            _, rows, cols = max_weight(queue)
            served = queue[rows, cols] > 0
            queue[rows[served], cols[served]] -= 1
        for source in range(PORTS):
            target = arrival[slot, source]
            if target != NONE:
                queue[source, target] += 1
        total[slot] = queue.sum()
    return total


# scheduler variants replayed on the recorded arrivals, one cell per matched pair
ITERATIONS = 4
EARLIER = dict(draw="uniform", snapshot="net", merge="live", fill="offer", first="none",
               later="none", fourth="stale", tie="previous", fraction=(1, 2), bits=10)
WEIGHTED = dict(EARLIER, draw="weighted", first="random", later="merged", bits=3)
VARIANTS = {
    # uniform draws of the earlier scheduler, each adding one change
    "planned": dict(EARLIER, draw="independent", snapshot="raw", merge="cycle", fill="wavefront"),
    "uniform-draw": dict(EARLIER, snapshot="raw", merge="cycle", fill="wavefront"),
    "component": dict(EARLIER, snapshot="raw", merge="component", fill="wavefront"),
    "offer": dict(EARLIER, snapshot="raw", merge="component"),
    "net": dict(EARLIER, merge="component"),
    "uniform": EARLIER,
    "independent": dict(EARLIER, draw="independent"),
    "greedy-fill": dict(EARLIER, fill="greedy"),
    # weighted draws, by what stage a subtracts
    "weighted-grants": dict(WEIGHTED, first="none", later="none", bits=10),
    "weighted-again": dict(WEIGHTED, first="again", later="again", bits=10),
    "weighted-merged": dict(WEIGHTED, first="again", bits=10),
    "weighted-merged-3": dict(WEIGHTED, first="again"),
    "wk_sched": WEIGHTED,
    "union-estimate": dict(WEIGHTED, first="union"),
    "filled-later": dict(WEIGHTED, later="filled"),
    "filled-late": dict(WEIGHTED, later="late"),
    "fresh-fourth": dict(WEIGHTED, fourth="fresh"),
    # saturation of the stage a weights
    "bits-2": dict(WEIGHTED, bits=2),
    "bits-10": dict(WEIGHTED, bits=10),
    # retention fraction of iterations 1 to 3
    "keep-quarter-first": dict(WEIGHTED, fraction=[(1, 4), (1, 2), (1, 2)]),
    "keep-eighth-first": dict(WEIGHTED, fraction=[(1, 8), (1, 2), (1, 2)]),
    "keep-none-first": dict(WEIGHTED, fraction=[(0, 1), (1, 2), (1, 2)]),
    "keep-third": dict(WEIGHTED, fraction=(1, 3)),
    "keep-two-thirds": dict(WEIGHTED, fraction=(2, 3)),
    "keep-all": dict(WEIGHTED, fraction=(1, 1)),
    # fill and merge
    "weighted-greedy-fill": dict(WEIGHTED, fill="greedy"),
    "weighted-wavefront": dict(WEIGHTED, fill="wavefront"),
    "merge-ties-random": dict(WEIGHTED, tie="random"),
    "degree-fill": dict(WEIGHTED, fill="degree"),
    # bounds that cannot be built: no pipeline delay, and stage a seeing stage b's weights
    "unpipelined": dict(WEIGHTED, snapshot="ideal", first="none", later="none", bits=10),
    "oracle": dict(WEIGHTED, snapshot="oracle", first="none", later="none"),
}


def draw_edges(order, in_marked, out_marked, form):
    """Edges of one retention iteration, None for an input without one."""
    if form == "independent":
        return list(order)
    edges = [None] * PORTS
    inputs = [i for i in range(PORTS) if not in_marked[i]]
    outputs = [j for j in order if not out_marked[j]]
    for i, j in zip(inputs, outputs):
        edges[i] = j
    return edges


def draw_weighted(weight, order, in_marked, out_marked):
    """One request and grant round over the live edges between unmarked ports.

    Ties go to the smaller (position of j in the order - i) mod 9 on both sides,
    so a full tie draws exactly the order's matching.
    """
    position = [0] * PORTS
    for q, j in enumerate(order):
        position[j] = q

    def distance(i, j):
        return (position[j] - i) % PORTS

    request = [None] * PORTS
    for i in range(PORTS):
        if in_marked[i]:
            continue
        choices = [(weight[i][j], -distance(i, j), j) for j in range(PORTS)
                   if not out_marked[j] and weight[i][j] > 0]
        if choices:
            request[i] = max(choices)[2]
    edges = [None] * PORTS
    for j in range(PORTS):
        choices = [(weight[i][j], -distance(i, j), i) for i in range(PORTS) if request[i] == j]
        if choices:
            edges[max(choices)[2]] = j
    return edges


def retain(weights, orders, form, fraction=(1, 2)):
    """Random matching from four permutations and one weight matrix per iteration.

    Iterations 1 to 3 keep the minimal heaviest set of at least the given
    fraction of the drawn weight, iteration 4 keeps every live edge.
    """
    if isinstance(fraction[0], int):
        fraction = [fraction] * (ITERATIONS - 1)
    match = [NONE] * PORTS
    in_marked = [False] * PORTS
    out_marked = [False] * PORTS
    for k in range(ITERATIONS):
        weight = weights[k]
        if form == "weighted":
            edges = draw_weighted(weight, orders[k], in_marked, out_marked)
        else:
            edges = draw_edges(orders[k], in_marked, out_marked, form)
        edge_weight = [weight[i][edges[i]] if edges[i] is not None else 0 for i in range(PORTS)]
        live = [edges[i] is not None and edge_weight[i] > 0 and not in_marked[i]
                and not out_marked[edges[i]] for i in range(PORTS)]
        total = sum(w for w, alive in zip(edge_weight, live) if alive)
        keep = []
        for a in range(PORTS):
            if not live[a]:
                continue
            if k < ITERATIONS - 1:
                share, whole = fraction[k]
                heavier = sum(edge_weight[b] for b in range(PORTS) if live[b] and b != a and (
                    edge_weight[b] > edge_weight[a] or (edge_weight[b] == edge_weight[a] and b < a)))
                if whole * heavier >= share * total:
                    continue
            keep.append(a)
        for a in keep:
            match[a] = edges[a]
            in_marked[a] = True
            out_marked[edges[a]] = True
    return match


def complete(match):
    free = iter(j for j in range(PORTS) if j not in match)
    return [j if j != NONE else next(free) for j in match]


def groups(prev, random, form):
    """Group label per input: cycles of the completed union, or components of the union."""
    label = list(range(PORTS))

    def find(i):
        while label[i] != i:
            i = label[i]
        return i

    if form == "cycle":
        sigma = complete(prev)
        pi = complete(random)
        sigma_inverse = [0] * PORTS
        for i in range(PORTS):
            sigma_inverse[sigma[i]] = i
        links = [(i, sigma_inverse[pi[i]]) for i in range(PORTS)]
    else:
        owner = [None] * PORTS
        for i in range(PORTS):
            if prev[i] != NONE:
                owner[prev[i]] = i
        links = [(i, owner[random[i]]) for i in range(PORTS)
                 if random[i] != NONE and owner[random[i]] is not None]
    for a, b in links:
        label[find(a)] = find(b)
    return [find(i) for i in range(PORTS)]


def merge(prev, random, weight, form, tie="previous"):
    """Heavier half of every group, ties to the previous matching, zero weights dropped."""
    if form == "live":
        prev = [j if j != NONE and weight[i][j] > 0 else NONE for i, j in enumerate(prev)]
        random = [j if j != NONE and weight[i][j] > 0 else NONE for i, j in enumerate(random)]
    label = groups(prev, random, form)
    delta = {}
    for i in range(PORTS):
        step = (weight[i][prev[i]] if prev[i] != NONE else 0) - (
            weight[i][random[i]] if random[i] != NONE else 0)
        delta[label[i]] = delta.get(label[i], 0) + step
    result = [NONE] * PORTS
    for i in range(PORTS):
        take = delta[label[i]] < 0 or (tie == "random" and delta[label[i]] == 0)
        target = random[i] if take else prev[i]
        if target != NONE and weight[i][target] > 0:
            result[i] = target
    return result


def fill(match, weight, top, form):
    """Maximal matching over the non-zero weights of the ports left free."""
    result = list(match)
    in_free = [j == NONE for j in result]
    out_free = [True] * PORTS
    for j in result:
        if j != NONE:
            out_free[j] = False

    def rank(i, j):
        return (j - i - top) % PORTS

    def take(i, j):
        result[i] = j
        in_free[i] = False
        out_free[j] = False

    if form in ("greedy", "degree"):
        def degree(i, j):
            if form == "greedy":
                return 0
            return sum(weight[i][m] > 0 and out_free[m] for m in range(PORTS)) + sum(
                weight[k][j] > 0 and in_free[k] for k in range(PORTS))
        edges = [(-weight[i][j], degree(i, j), rank(i, j), i, j) for i in range(PORTS)
                 for j in range(PORTS) if weight[i][j] > 0 and in_free[i] and out_free[j]]
        for *_, i, j in sorted(edges):
            if in_free[i] and out_free[j]:
                take(i, j)
        return result

    if form == "offer":
        offers = [[] for _ in range(PORTS)]
        for j in range(PORTS):
            requests = [(weight[i][j], -rank(i, j), i) for i in range(PORTS)
                        if in_free[i] and out_free[j] and weight[i][j] > 0]
            if requests:
                offers[max(requests)[2]].append(j)
        for i in range(PORTS):
            if offers[i]:
                best = max((weight[i][j], -rank(i, j), j) for j in offers[i])
                take(i, best[2])

    for step in range(PORTS):
        for i in range(PORTS):
            j = (i + top + step) % PORTS
            if weight[i][j] > 0 and in_free[i] and out_free[j]:
                take(i, j)
    return result


def stage_weights(queue, bits, taken):
    """Stage A weights: saturated to the given bits, then one cell less on every taken edge."""
    top = (1 << bits) - 1
    return [[max(min(queue[i][j], top) - (taken[i] == j), 0) for j in range(PORTS)]
            for i in range(PORTS)]


def unpipelined_switch(arrival, settings, orders):
    """The same algorithm with no pipeline delay, deciding each timeslot on its own queues."""
    queue = [[0] * PORTS for _ in range(PORTS)]
    slot_match = [NONE] * PORTS
    total = np.zeros(len(arrival), dtype=np.int64)
    matched = np.zeros(len(arrival), dtype=np.int64)
    best = np.zeros(len(arrival), dtype=np.int64)
    peak = 0
    for slot in range(len(arrival)):
        weight = [[min(queue[i][j], WEIGHT_MAX) for j in range(PORTS)] for i in range(PORTS)]
        random_match = retain([weight] * ITERATIONS, orders[slot], settings["draw"],
                              settings["fraction"])
        merged = merge(slot_match, random_match, weight, settings["merge"])
        slot_match = fill(merged, weight, slot % PORTS, settings["fill"])
        matched[slot] = sum(weight[i][slot_match[i]] for i in range(PORTS) if slot_match[i] != NONE)
        best[slot], _, _ = max_weight(np.array(weight))
        for source in range(PORTS):
            if slot_match[source] != NONE:
                queue[source][slot_match[source]] -= 1
            if arrival[slot, source] != NONE:
                queue[source][arrival[slot, source]] += 1
        total[slot] = sum(map(sum, queue))
        peak = max(peak, max(map(sum, queue)))
    return total, peak, matched.sum() / best.sum() if best.sum() else 1.0


def scheduled_switch(arrival, variant, seed):
    """Occupancy and matched weights of a variant with the pipeline delays of wk_sched."""
    settings = VARIANTS[variant]
    random = np.random.default_rng(seed)
    orders = np.argsort(random.random((len(arrival), ITERATIONS, PORTS)), axis=2).tolist()
    if settings["snapshot"] == "ideal":
        return unpipelined_switch(arrival, settings, orders)
    queue = [[0] * PORTS for _ in range(PORTS)]
    slot_match = [NONE] * PORTS
    random_match = [NONE] * PORTS
    total = np.zeros(len(arrival), dtype=np.int64)
    matched = np.zeros(len(arrival), dtype=np.int64)
    best = np.zeros(len(arrival), dtype=np.int64)
    peak = 0
    nothing = [NONE] * PORTS
    for slot in range(len(arrival)):
        # grants of the matching made in the previous timeslot, then this slot's arrivals
        grant = slot_match
        for source in range(PORTS):
            if arrival[slot, source] != NONE:
                queue[source][arrival[slot, source]] += 1
        snapshot = [row[:] for row in queue]
        for source in range(PORTS):
            if grant[source] != NONE and queue[source][grant[source]] > 0:
                queue[source][grant[source]] -= 1

        # stage b of this matching, on weights net of every grant
        merged = merge(slot_match, random_match, queue, settings["merge"], settings["tie"])
        slot_match = fill(merged, queue, slot % PORTS, settings["fill"])

        # stage a of the next matching
        base = snapshot if settings["snapshot"] == "raw" else queue
        # stage b weights of the next timeslot, seen by iteration 4 in b0
        fresh = [[max(queue[i][j] - (slot_match[i] == j), 0) for j in range(PORTS)]
                 for i in range(PORTS)]
        if slot + 1 < len(arrival):
            for source in range(PORTS):
                if arrival[slot + 1, source] != NONE:
                    fresh[source][arrival[slot + 1, source]] += 1
        if settings["snapshot"] == "oracle":
            base = fresh
        union = [random_match[i] if random_match[i] != NONE else grant[i] for i in range(PORTS)]
        choice = {"none": nothing, "again": grant, "merged": merged, "filled": slot_match,
                  "random": random_match, "union": union}
        first = stage_weights(base, settings["bits"], choice[settings["first"]])
        if settings["later"] == "late":
            later = [choice["merged"], choice["filled"], choice["filled"]]
        else:
            later = [choice[settings["later"]]] * (ITERATIONS - 1)
        weights = [first] + [stage_weights(base, settings["bits"], taken) for taken in later]
        if settings["fourth"] == "fresh":
            # live by the fresh weights, ordered by the stale ones, new edges last
            weights[-1] = [[0 if fresh[i][j] == 0 else weights[-1][i][j] or 0.5
                            for j in range(PORTS)] for i in range(PORTS)]
        random_match = retain(weights, orders[slot], settings["draw"], settings["fraction"])

        matched[slot] = sum(queue[i][slot_match[i]] for i in range(PORTS) if slot_match[i] != NONE)
        best[slot], _, _ = max_weight(np.array(queue))
        total[slot] = sum(map(sum, queue))
        peak = max(peak, max(map(sum, queue)))
    return total, peak, matched.sum() / best.sum() if best.sum() else 1.0


def check_matchings(name, grant, match, matched, weight, problems):
    """Recorded matchings against the weights they were computed from."""
    best_total = 0
    for slot in range(len(match)):
        row = match[slot]
        used = row[row != NONE]
        if len(set(used.tolist())) != len(used):
            problems.append(f"{name}: slot {slot} matching is not a partial permutation")
            break
        inputs = np.nonzero(row != NONE)[0]
        own = int(weight[slot, inputs, row[inputs]].sum())
        if own != matched[slot]:
            problems.append(f"{name}: slot {slot} matched weight {matched[slot]}, recomputed {own}")
            break
        stray = (grant[slot] != NONE) & (grant[slot] != row)
        if stray.any():
            problems.append(f"{name}: slot {slot} grant outside its matching")
            break
        best, _, _ = max_weight(weight[slot])
        if own > best:
            problems.append(f"{name}: slot {slot} matched {own} above the maximum {best}")
            break
        best_total += best
    return best_total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("records", nargs="+", help="timeslot records, one per traffic scenario")
    parser.add_argument("--slots", type=int, help="timeslots every record must hold")
    parser.add_argument("--variants", nargs="*", default=[], choices=sorted(VARIANTS),
                        help="scheduler variants to replay on the recorded arrivals")
    parser.add_argument("--variant-slots", type=int, help="replay only the first timeslots")
    parser.add_argument("--seed", type=int, default=1, help="seed of the variants' permutations")
    parser.add_argument("--jobs", type=int, default=1, help="variants replayed at a time")
    parser.add_argument("--known-miss", action="append", default=[],
                        help="a miss listed in the known issues, as printed, which does not fail")
    args = parser.parse_args()

    broken = 0
    missed = 0
    known = []
    print(f"{'scenario':<16}{'peak input':>12}{'occupancy':>11}{'mwm':>9}{'ratio':>8}"
          f"{'weight ratio':>14}  result")
    for path in args.records:
        name = pathlib.Path(path).stem
        problems = []
        misses = []
        slots, arrival, grant, match, matched, weight = load_record(path)
        if not np.array_equal(np.diff(slots), np.ones(len(slots) - 1, dtype=np.int64)):
            problems.append(f"{name}: timeslots are not consecutive")
        if args.slots is not None and len(slots) != args.slots:
            problems.append(f"{name}: {len(slots)} timeslots recorded, {args.slots} expected")
        check_arrivals(name, arrival, "diagonal" in name, problems)

        occupancy, peak = replay_switch(name, arrival, grant, weight, problems)
        reference = mwm_switch(arrival)
        best_total = check_matchings(name, grant, match, matched, weight, problems)

        mean = occupancy.mean()
        mean_reference = reference.mean()
        ratio = mean / mean_reference if mean_reference else float("inf")
        weight_ratio = matched.sum() / best_total if best_total else 1.0

        if peak > INPUT_CELLS:
            misses.append(f"{name}: an input held {peak} cells, above {INPUT_CELLS}")
        if ratio > OCCUPANCY_RATIO:
            misses.append(f"{name}: mean occupancy {ratio:.3f} times the mwm switch")
        if weight_ratio < WEIGHT_RATIO:
            misses.append(f"{name}: matched weight {weight_ratio:.4f} of the maximum")

        verdict = "ERROR" if problems else "MISSED" if misses else "MET"
        print(f"{name:<16}{peak:>12}{mean:>11.2f}{mean_reference:>9.2f}{ratio:>8.3f}"
              f"{weight_ratio:>14.4f}  {verdict}")
        for line in problems + misses:
            print(f"  {line}")
        broken += bool(problems)
        known += [line for line in misses if line in args.known_miss]
        missed += sum(line not in args.known_miss for line in misses)

        # variants are reported for comparison and do not decide the result
        span = slice(0, args.variant_slots)
        if args.variants and span != slice(0, None):
            mean_reference = mwm_switch(arrival[span]).mean()
        replays = [(arrival[span], variant, args.seed) for variant in args.variants]
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.starmap(scheduled_switch, replays)
        for variant, (variant_occupancy, variant_peak, variant_weight) in zip(args.variants, results):
            variant_mean = variant_occupancy.mean()
            print(f"  {variant:<20}{variant_peak:>6}{variant_mean:>11.2f}{mean_reference:>9.2f}"
                  f"{variant_mean / mean_reference:>8.3f}{variant_weight:>14.4f}  model")

    print(f"targets: peak input <= {INPUT_CELLS} cells, occupancy ratio <= {OCCUPANCY_RATIO}, "
          f"weight ratio >= {WEIGHT_RATIO}")
    for line in known:
        print(f"known miss: {line}")
    for line in set(args.known_miss) - set(known):
        print(f"listed miss not seen, so the known issues are out of date: {line}")
        broken += 1
    if broken:
        return 1
    return MISSED if missed else 0


if __name__ == "__main__":
    sys.exit(main())
