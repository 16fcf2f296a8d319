#!/usr/bin/env python3
"""Proved lower bound on the test time of a table at a budget, tighter than the requirement's bound.

At every instant a schedule runs some set of memories whose weights fit the budget, so the time
it spends in each such set is a feasible solution of the configuration LP: minimize the total
time subject to every type getting its memory-cycles. Any feasible solution of the LP's dual (a
time value y[t] per memory-cycle of type t with sum(count * y) <= 1 over every set that fits)
bounds that LP from below. We solve the dual with a small simplex, then check the y found
exactly over every set, in rationals, and scale it down if needed, so the bound printed holds
whatever the floating-point error. Group and context limits are left out, which only weakens
the bound.
"""
import argparse
import fractions
import math
import pathlib
import re

import numpy

ROOT = pathlib.Path(__file__).resolve().parents[3]
TYPE_NAMES = ["TYPE_SPAD", "TYPE_CACHE", "TYPE_BUF", "TYPE_FIFO", "TYPE_RF",
              "TYPE_TA", "TYPE_TB", "TYPE_TC", "TYPE_TD"]
OPS_PER_WORD = {1: 5, 2: 10}  # MATS+, March C-


def type_table():
    text = (ROOT / "rtl" / "pkg" / "cmb_pkg.sv").read_text()
    depths = [int(d) for d in re.findall(r"depth:\s*(\d+)", text)]
    weights = [int(w) for w in re.findall(r"weight:\s*(\d+)", text)]
    return depths[:len(TYPE_NAMES)], weights[:len(TYPE_NAMES)]


def table_counts(name):
    text = (ROOT / "dv" / "tests" / "cases" / "sched_tables" / name / "cmb_cfg_pkg.sv").read_text()
    body = text.split("GROUP_TYPES")[1].split(";")[0]
    names = re.findall(r"TYPE_\w+", body)
    return [names.count(t) for t in TYPE_NAMES]


def fitting_sets(weights, counts, budget):
    """Every maximal multiset of types that fits the budget."""
    types = [t for t in range(len(weights)) if counts[t] > 0]
    found = []

    def walk(index, left, chosen):
        if index == len(types):
            if all(weights[t] > left or chosen[t] == counts[t] for t in types):
                found.append(list(chosen))
            return
        t = types[index]
        for k in range(min(counts[t], left // weights[t]), -1, -1):
            chosen[t] = k
            walk(index + 1, left - k * weights[t], chosen)
        chosen[t] = 0

    walk(0, budget, [0] * len(weights))
    return found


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


def proved_bound(sets, demand, y):
    exact = [fractions.Fraction(v).limit_denominator(10**12) if v > 0 else fractions.Fraction(0) for v in y]
    worst = max(sum(c * v for c, v in zip(s, exact)) for s in sets)
    scale = max(worst, fractions.Fraction(1))
    return sum(d * v for d, v in zip(demand, exact)) / scale


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--prog", type=int, default=2)
    parser.add_argument("--budgets", default="16")
    args = parser.parse_args()
    depths, weights = type_table()
    counts = table_counts(args.table)
    cycles = [OPS_PER_WORD[args.prog] * d for d in depths]
    demand = [n * c for n, c in zip(counts, cycles)]
    longest = max(c for n, c in zip(counts, cycles) if n > 0)
    for budget in [int(b) for b in args.budgets.split(",")]:
        area = sum(w * d for w, d in zip(weights, demand)) / budget
        required = max(area, longest)
        sets = fitting_sets(weights, counts, budget)
        best = max(proved_bound(sets, demand, dual_simplex(sets, demand)), longest)
        print(f"BEST {args.table} prog={args.prog} budget={budget} bound={required:.0f} "
              f"best_lower={math.ceil(best)} best_ratio={float(best) / required:.4f} sets={len(sets)}")


if __name__ == "__main__":
    main()
