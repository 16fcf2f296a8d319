#!/usr/bin/env python3
"""Proved lower bound on the test time of a table at a budget, tighter than the requirement's bound.

Three arguments give a bound, and we print the largest.

Area. At every instant a schedule runs some set of memories whose weights fit the budget, so the
time it spends in each such set is a feasible solution of the configuration LP: minimize the total
time subject to every type getting its memory-cycles. Any feasible solution of the LP's dual (a
time value y[t] per memory-cycle of type t with sum(count * y) <= 1 over every set that fits)
bounds that LP from below.

Windows. Take the memories whose test cycles are at least T. A memory that starts in the window
[jT, (j+1)T) is still running at the window's last instant, so the memories starting in one window
form a set that fits the budget. With n such windows in use the last start is at n-1 windows or
later, so the test takes at least n * T, and n is at least the bin-packing LP of those memories
(demand 1 per memory), rounded up. This is what catches budgets just below the weight of every
long memory at once.

Points. In a test of M cycles, put k points at M/(k+1), 2M/(k+1) and so on. A memory of L cycles
covers at least floor(L(k+1)/M) of them (k if L = M), and the memories running at one point weigh
no more than the heaviest set that fits the budget. So a test of M cycles is impossible when the
memories' weights times the points they cover add up to more than k times that set's weight. We
search the largest such M for k up to 64. This catches long memories that cannot be stacked in
time, such as caches of 81,920 cycles beside spads of 40,960.

We solve each LP's dual by adding, one at a time, the fitting set that its current y violates
most (a bounded knapsack over the budget), then check the final y exactly in rationals over every
set and scale it down if needed, so the bound printed holds whatever the floating-point error.
Group and context limits are left out, which only weakens the bound.

Example: dv/unit/sched/best_bound.py rand_d --prog 1 --budgets 16,8
"""
import argparse
import fractions
import math

import numpy

import tables


def heaviest_set(weights, counts, budget, y):
    """Fitting set of largest sum(count * y), by a bounded knapsack over the budget."""
    value = [0] * (budget + 1)
    chosen = [[0] * len(weights) for _ in range(budget + 1)]
    for t, (weight, count) in enumerate(zip(weights, counts)):
        if count == 0 or y[t] <= 0:
            continue
        next_value = list(value)
        next_chosen = [list(c) for c in chosen]
        for capacity in range(budget + 1):
            for k in range(1, min(count, capacity // weight) + 1):
                candidate = value[capacity - k * weight] + k * y[t]
                if candidate > next_value[capacity]:
                    next_value[capacity] = candidate
                    next_chosen[capacity] = list(chosen[capacity - k * weight])
                    next_chosen[capacity][t] = k
        value, chosen = next_value, next_chosen
    return value[budget], chosen[budget]


def dual_simplex(sets, demand):
    """max demand.y subject to sets @ y <= 1, y >= 0, by the tableau method with Bland's rule."""
    rows, cols = len(sets), len(demand)
    tableau = numpy.zeros((rows + 1, cols + rows + 1))
    tableau[:rows, :cols] = numpy.array(sets, dtype=float)
    tableau[:rows, cols:cols + rows] = numpy.eye(rows)
    tableau[:rows, -1] = 1.0
    tableau[rows, :cols] = -numpy.array(demand, dtype=float)
    basis = list(range(cols, cols + rows))
    for _ in range(10000):
        entering = next((j for j in range(cols + rows) if tableau[rows, j] < -1e-9), None)
        if entering is None:
            break
        column = tableau[:rows, entering]
        ratios = [(tableau[i, -1] / column[i], basis[i], i) for i in range(rows) if column[i] > 1e-12]
        _, _, leaving = min(ratios)
        tableau[leaving] /= tableau[leaving, entering]
        for i in range(rows + 1):
            if i != leaving:
                tableau[i] -= tableau[i, entering] * tableau[leaving]
        basis[leaving] = entering
    y = [0.0] * cols
    for i, b in enumerate(basis):
        if b < cols:
            y[b] = tableau[i, -1]
    return y


def lp_lower(weights, counts, budget, demand):
    """Proved lower bound on min sum(x) subject to sum over fitting sets of x * count >= demand."""
    sets = [[min(c, budget // w) if u == t else 0 for u, c in enumerate(counts)]
            for t, (w, c) in enumerate(zip(weights, counts)) if c > 0]
    for _ in range(500):
        y = dual_simplex(sets, demand)
        worst, found = heaviest_set(weights, counts, budget, y)
        if worst <= 1 + 1e-9 or found in sets:
            break
        sets.append(found)

    # Exact check of the last y
    exact = [fractions.Fraction(v).limit_denominator(10**12) if v > 0 else fractions.Fraction(0) for v in y]
    worst, _ = heaviest_set(weights, counts, budget, exact)
    scale = max(worst, fractions.Fraction(1))
    return sum(d * v for d, v in zip(demand, exact)) / scale


def points_lower(weights, counts, cycles, budget):
    """Largest test length that the point argument rules out, plus one."""
    fill, _ = heaviest_set(weights, counts, budget, weights)
    longest = max(c for n, c in zip(counts, cycles) if n > 0)
    best = longest
    for k in range(1, 65):
        def covered(length):
            return sum(w * n * (k if c >= length else c * (k + 1) // length)
                       for w, n, c in zip(weights, counts, cycles) if n > 0)

        # covered() falls as the length grows; find the last length it rules out
        low, high = longest, (k + 1) * longest
        if covered(low) <= k * fill:
            continue
        while high - low > 1:
            middle = (low + high) // 2
            if covered(middle) > k * fill:
                low = middle
            else:
                high = middle
        best = max(best, low + 1)
    return best


def best_possible(weights, counts, cycles, budget):
    """Largest of the area, window and point bounds, and the longest memory."""
    demand = [n * c for n, c in zip(counts, cycles)]
    best = max(fractions.Fraction(c) for n, c in zip(counts, cycles) if n > 0)
    best = max(best, lp_lower(weights, counts, budget, demand))
    for length in sorted({c for n, c in zip(counts, cycles) if n > 0}):
        long_counts = [n if c >= length else 0 for n, c in zip(counts, cycles)]
        windows = lp_lower(weights, long_counts, budget, long_counts)
        best = max(best, math.ceil(windows) * length)
    return max(best, points_lower(weights, counts, cycles, budget))


def requirement_bound(weights, counts, cycles, budget):
    area = sum(w * n * c for w, n, c in zip(weights, counts, cycles)) / budget
    return max(area, max(c for n, c in zip(counts, cycles) if n > 0))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table", choices=tables.TABLES)
    parser.add_argument("--prog", type=int, default=2)
    parser.add_argument("--budgets", default="16")
    args = parser.parse_args()
    _, weights = tables.type_table()
    cycles = tables.test_cycles(args.prog)
    types, _, _ = tables.table(args.table)
    counts = [types.count(t) for t in range(len(weights))]
    for budget in [int(b) for b in args.budgets.split(",")]:
        required = requirement_bound(weights, counts, cycles, budget)
        best = best_possible(weights, counts, cycles, budget)
        print(f"BEST {args.table} prog={args.prog} budget={budget} bound={required:.0f} "
              f"best_lower={math.ceil(best)} best_ratio={float(best) / required:.4f}")


if __name__ == "__main__":
    main()
