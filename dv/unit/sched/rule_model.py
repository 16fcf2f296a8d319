#!/usr/bin/env python3
"""Event model of the batch rule of doc/scheduler.rst and of variants of its step 4.

Each batch runs for exactly its type's test cycles. A launch costs six cycles and a batch's power
comes back four cycles after it ends, as in the RTL; the program check before the first launch is
left out. The variants differ only in which candidate below the top may launch when the top does
not fit:

  share   ends no later than the earliest expected end plus a quarter of the top's cycles (the RTL)
  early   ends no later than the earliest expected end
  any     every candidate that fits
  shareN  as share, with 1/2^N of the top's cycles

With --orders the model also tries every order of the types present in place of the ranking,
under each variant, and prints the best figure found, which shows whether a miss comes from the
order of the types.

With --sweep the model runs every budget from the heaviest type's weight to the table's total
weight, and for each budget where a variant misses 1.15 it asks best_bound.py for the best
possible figure, so that a miss of the rule can be told from a miss of the weights.

Example: dv/unit/sched/rule_model.py rand_c --budgets 128
"""
import argparse
import heapq
import itertools

import best_bound
import tables

CONTEXTS = 4
LAUNCH_CYCLES = 6
RELEASE_CYCLES = 4
TARGET = 1.15


def limit_for(rule, earliest, top_cycles):
    """Latest end allowed to a candidate below the top."""
    if rule == "any":
        return None
    if rule == "early":
        return earliest
    shift = 2 if rule == "share" else int(rule[len("share"):])
    return earliest + (top_cycles >> shift)


def schedule(types, groups, collars, budget, cycles, weights, rule, ranked=None):
    if ranked is None:
        ranked = sorted(range(len(weights)), key=lambda t: (-cycles[t], t))
    pending = [[m for m in range(g * collars, (g + 1) * collars)] for g in range(groups)]
    busy = [0] * groups
    free = budget
    now = 0
    running = []
    while any(pending) or running:
        candidates = [(t, g) for t in ranked for g in range(groups)
                      if busy[g] < CONTEXTS and any(types[m] == t for m in pending[g])]
        limit = None
        if running and candidates:
            limit = limit_for(rule, min(end for end, _, _ in running), cycles[candidates[0][0]])
        pick = None
        for index, (t, g) in enumerate(candidates):
            if weights[t] > free:
                continue
            if index == 0 or limit is None or now + cycles[t] <= limit:
                pick = (t, g)
                break

        # Launch, or wait for the next batch to end
        if pick is not None:
            t, g = pick
            batch = [m for m in pending[g] if types[m] == t][:free // weights[t]]
            for m in batch:
                pending[g].remove(m)
            free -= len(batch) * weights[t]
            busy[g] += 1
            heapq.heappush(running, (now + LAUNCH_CYCLES + cycles[t], g, len(batch) * weights[t]))
            now += LAUNCH_CYCLES
            continue
        end, g, weight = heapq.heappop(running)
        now = max(now, end + RELEASE_CYCLES)
        free += weight
        busy[g] -= 1
        while running and running[0][0] + RELEASE_CYCLES <= now:
            end, g, weight = heapq.heappop(running)
            free += weight
            busy[g] -= 1
    return now


def sweep(name, prog, rules, budgets):
    """Rows of budget, bound, each rule's ratio and the best possible ratio where one misses."""
    _, weights = tables.type_table()
    types, groups, collars = tables.table(name)
    cycles = tables.test_cycles(prog)
    counts = [types.count(t) for t in range(len(weights))]
    rows = []
    for budget in budgets:
        bound = best_bound.requirement_bound(weights, counts, cycles, budget)
        ratios = [schedule(types, groups, collars, budget, cycles, weights, rule) / bound for rule in rules]
        best = None
        if max(ratios) > TARGET:
            best = float(best_bound.best_possible(weights, counts, cycles, budget)) / bound
        rows.append((budget, bound, ratios, best))
    return rows


def best_order(name, prog, rules, budget):
    """Shortest test over every order of the types present and every variant."""
    _, weights = tables.type_table()
    types, groups, collars = tables.table(name)
    cycles = tables.test_cycles(prog)
    present = sorted(set(types))
    absent = [t for t in range(len(weights)) if t not in present]
    return min(schedule(types, groups, collars, budget, cycles, weights, rule, list(order) + absent)
               for order in itertools.permutations(present) for rule in rules)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table", choices=tables.TABLES)
    parser.add_argument("--prog", type=int, default=2)
    parser.add_argument("--budgets", default="128")
    parser.add_argument("--rules", default="share,early,any")
    parser.add_argument("--sweep", action="store_true")
    parser.add_argument("--orders", action="store_true")
    args = parser.parse_args()
    rules = args.rules.split(",")
    _, weights = tables.type_table()
    types, _, _ = tables.table(args.table)
    if args.sweep:
        budgets = range(max(weights[t] for t in types), sum(weights[t] for t in types) + 1)
    else:
        budgets = [int(b) for b in args.budgets.split(",")]
    rows = sweep(args.table, args.prog, rules, budgets)

    if not args.sweep:
        print("table budget bound " + " ".join(rules) + " best" + (" any_order" if args.orders else ""))
        for budget, bound, ratios, best in rows:
            best_text = "-" if best is None else f"{best:.3f}"
            order_text = f" {best_order(args.table, args.prog, rules, budget) / bound:.3f}" if args.orders else ""
            print(f"{args.table} {budget} {bound:.0f} " + " ".join(f"{r:.3f}" for r in ratios) + f" {best_text}"
                  + order_text)
        return

    # Misses that the best possible figure does not excuse
    print(f"SWEEP {args.table} prog={args.prog} budgets={len(rows)}")
    for index, rule in enumerate(rules):
        worst = max(row[2][index] for row in rows)
        misses = [row for row in rows if row[2][index] > TARGET]
        unexcused = [row for row in misses if row[3] <= TARGET]
        print(f"RULE {rule} worst={worst:.3f} misses={len(misses)} below_best={len(misses) - len(unexcused)} "
              f"unexcused={len(unexcused)}")
        for budget, _, ratios, best in unexcused:
            print(f"  budget={budget} ratio={ratios[index]:.3f} best={best:.3f}")


if __name__ == "__main__":
    main()
