"""Type table and instance tables of the builds, read from the packages, for the scheduling scripts."""
import pathlib
import re

ROOT = pathlib.Path(__file__).resolve().parents[3]
TYPE_NAMES = ["TYPE_SPAD", "TYPE_CACHE", "TYPE_BUF", "TYPE_FIFO", "TYPE_RF",
              "TYPE_TA", "TYPE_TB", "TYPE_TC", "TYPE_TD",
              "TYPE_LA", "TYPE_LB", "TYPE_LC", "TYPE_LD"]
OPS_PER_WORD = {1: 5, 2: 10}  # MATS+, March C-
TABLES = ["chip", "rand_a", "rand_b", "rand_c", "rand_d", "tb_one", "tb_mix"]


def type_table():
    """Depth and weight of every type."""
    text = (ROOT / "rtl" / "pkg" / "cmb_pkg.sv").read_text()
    depths = [int(d) for d in re.findall(r"depth:\s*(\d+)", text)]
    weights = [int(w) for w in re.findall(r"(?<!_)weight:\s*(\d+)", text)]
    return depths[:len(TYPE_NAMES)], weights[:len(TYPE_NAMES)]


def names(text, array):
    body = text.split(array)[1].split(";")[0]
    return [TYPE_NAMES.index(n) for n in re.findall(r"TYPE_\w+", body)]


def table(name):
    """Type of every memory in memory-number order, and the numbers of groups and collars."""
    if name in ("chip", "tb_one", "tb_mix"):
        path = ROOT / "rtl" / "cfg" / name / "cmb_cfg_pkg.sv"
    else:
        path = ROOT / "dv" / "tests" / "cases" / "sched_tables" / name / "cmb_cfg_pkg.sv"
    text = path.read_text()
    groups = int(re.search(r"NUM_GROUPS\s*=\s*(\d+)", text).group(1))
    collars = int(re.search(r"NUM_COLLARS\s*=\s*(\d+)", text).group(1))
    if "GROUP_TYPES" in text:
        types = names(text, "GROUP_TYPES")
        if len(types) == collars:
            types = types * groups
        return types, groups, collars

    # The chip table: the low groups and the high groups share one list each
    low, high = names(text, "LOW_GROUP"), names(text, "HIGH_GROUP")
    return [t for g in range(groups) for t in (low if g < groups // 2 else high)], groups, collars


def test_cycles(prog):
    """Test cycles of every type under a ROM program of the scheduler testbench."""
    depths, _ = type_table()
    return [OPS_PER_WORD[prog] * d for d in depths]
