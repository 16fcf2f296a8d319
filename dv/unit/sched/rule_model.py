#!/usr/bin/env python3
"""Event model of the batch rule of doc/scheduler.rst, for comparing variants of its step 4.

Each batch runs for exactly its type's test cycles. A launch costs six cycles and a batch's power
comes back four cycles after it ends, as in the RTL; the program check before the first launch is
left out. Rule "backfill" is the specified step 4 (a candidate below the top must end by the
earliest expected end of a running batch); rule "any" launches the first candidate in rank order
that fits the free budget.

Example: dv/unit/sched/rule_model.py rand_c --budgets 128
"""
import argparse
import heapq
import pathlib
import re

ROOT = pathlib.Path(__file__).resolve().parents[3]
TYPE_NAMES = ["TYPE_SPAD", "TYPE_CACHE", "TYPE_BUF", "TYPE_FIFO", "TYPE_RF",
              "TYPE_TA", "TYPE_TB", "TYPE_TC", "TYPE_TD"]
OPS_PER_WORD = {1: 5, 2: 10}  # MATS+, March C-
CONTEXTS = 4
LAUNCH_CYCLES = 6
RELEASE_CYCLES = 4


def type_table():
    text = (ROOT / "rtl" / "pkg" / "cmb_pkg.sv").read_text()
    depths = [int(d) for d in re.findall(r"depth:\s*(\d+)", text)]
    weights = [int(w) for w in re.findall(r"weight:\s*(\d+)", text)]
    return depths[:len(TYPE_NAMES)], weights[:len(TYPE_NAMES)]


def names(text, array):
    body = text.split(array)[1].split(";")[0]
    return [TYPE_NAMES.index(n) for n in re.findall(r"TYPE_\w+", body)]


def table(name):
    """Type of every memory, and the number of groups and collars."""
    if name == "chip":
        path = ROOT / "rtl" / "cfg" / "chip" / "cmb_cfg_pkg.sv"
    else:
        path = ROOT / "dv" / "tests" / "cases" / "sched_tables" / name / "cmb_cfg_pkg.sv"
    text = path.read_text()
    groups = int(re.search(r"NUM_GROUPS\s*=\s*(\d+)", text).group(1))
    collars = int(re.search(r"NUM_COLLARS\s*=\s*(\d+)", text).group(1))
    if "GROUP_TYPES" in text:
        return names(text, "GROUP_TYPES"), groups, collars
    # The chip table: the low groups and the high groups share one list each
    low, high = names(text, "LOW_GROUP"), names(text, "HIGH_GROUP")
    return [t for g in range(groups) for t in (low if g < groups // 2 else high)], groups, collars


def schedule(types, groups, collars, budget, cycles, weights, rule):
    ranked = sorted(range(len(weights)), key=lambda t: (-cycles[t], t))
    pending = [[m for m in range(g * collars, (g + 1) * collars)] for g in range(groups)]
    busy = [0] * groups
    free = budget
    now = 0
    running = []
    while any(pending) or running:
        candidates = [(t, g) for t in ranked for g in range(groups)
                      if busy[g] < CONTEXTS and any(types[m] == t for m in pending[g])]
        earliest = min((end for end, _, _ in running), default=None)
        pick = None
        for index, (t, g) in enumerate(candidates):
            if weights[t] > free:
                continue
            if index == 0 or earliest is None or rule == "any" or now + cycles[t] <= earliest:
                pick = (t, g)
                break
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--prog", type=int, default=2)
    parser.add_argument("--budgets", default="128")
    args = parser.parse_args()
    depths, weights = type_table()
    types, groups, collars = table(args.table)
    cycles = [d * OPS_PER_WORD[args.prog] for d in depths]
    work = sum(weights[t] * cycles[t] for t in types)
    longest = max(cycles[t] for t in types)
    print("table budget bound backfill ratio any ratio")
    for budget in [int(b) for b in args.budgets.split(",")]:
        bound = max(longest, work / budget)
        spec = schedule(types, groups, collars, budget, cycles, weights, "backfill")
        greedy = schedule(types, groups, collars, budget, cycles, weights, "any")
        print(f"{args.table} {budget} {bound:.0f} {spec} {spec / bound:.3f} {greedy} {greedy / bound:.3f}")


if __name__ == "__main__":
    main()
