#!/usr/bin/env python3
"""Gate of make coverage, read from the data file that verilator_coverage merged.

Line and branch points of rtl/ are counted once per source point, hit when
any instance hit them, and each unit (source file) and the total must reach
the gate. Cover properties whose label starts with p_ are the test plan's and
each must be hit, merged over the instances of one path.
"""
import os
import re
import sys
from collections import defaultdict

GATE = 90.0


def read_points(path):
    points = []
    with open(path) as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            body, count = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
            points.append((fields, int(count)))
    if not points:
        sys.exit(f"coverage: no coverage points in {path}")
    return points


def plan_name(fields):
    # The engines and the two output queues are told apart by path, and
    # the lanes and engines of one path are merged.
    hier = fields["h"]
    hier = re.sub(r"^(TOP\.)?tb_top\.dut\.", "", hier)
    hier = re.sub(r"\[\d+\]", "[*]", hier)
    hier = re.sub(r"__DOT__", ".", hier)
    return hier


def main():
    merged, run_output, folder = sys.argv[1], sys.argv[2], sys.argv[3]
    fail = []

    # TESTS AND THEIR DATA FILES, from the result table of dv/tb/run_tests.sh
    runs = 0
    for text in open(run_output):
        match = re.match(r"(\S+)\s+(\d+)\s+(PASS|FAIL)", text)
        if not match:
            continue
        runs += 1
        name = f"{match.group(1)}.{match.group(2)}"
        if not os.path.isfile(os.path.join(folder, name + ".dat")):
            if match.group(3) == "PASS":
                fail.append(f"{name} passed and wrote no coverage data")
            else:
                print(f"NOTE {name} failed and wrote no coverage data, so it is not counted")
    if runs == 0:
        fail.append(f"no test result in {run_output}")

    points = read_points(merged)

    # LINE, BRANCH AND TOGGLE OF RTL
    source = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        if kind in ("line", "branch", "toggle") and fields["f"].startswith("rtl/"):
            key = (fields["f"], fields["l"], fields.get("n", ""), kind, fields.get("o", ""))
            source[key] = max(source[key], count)
    units = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    for (path, _line, _column, kind, _label), count in source.items():
        units[path][kind][0] += count > 0
        units[path][kind][1] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':28} {'lines':>16} {'branches':>16} {'toggles':>18}")
    totals = defaultdict(lambda: [0, 0])
    for path in sorted(units):
        row = []
        for kind in ("line", "branch", "toggle"):
            hit, total = units[path][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            row.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%" if total else "-")
            if kind != "toggle" and total and percent(hit, total) < GATE:
                fail.append(f"{path} {kind} coverage {percent(hit, total):.1f}% is below {GATE:.0f}%")
        print(f"{path[4:]:28} {row[0]:>16} {row[1]:>16} {row[2]:>18}")
    listed = [text.strip() for text in open("rtl/ob.f") if re.match(r"rtl/.*\.v$", text.strip())]
    for path in listed:
        if path not in units:
            print(f"{path[4:]:28} no coverage points")
    for kind in ("line", "branch", "toggle"):
        hit, total = totals[kind]
        if kind != "toggle" and total == 0:
            fail.append(f"no {kind} points of rtl/ in the data")
        if total:
            figure = percent(hit, total)
            gated = kind != "toggle"
            print(f"TOTAL {kind} {hit}/{total} {figure:.1f}%" + ("" if gated else " (not gated)"))
            if gated and figure < GATE:
                fail.append(f"{kind} coverage {figure:.1f}% is below {GATE:.0f}%")

    # COVER PROPERTIES
    plan = defaultdict(int)
    others = defaultdict(int)
    for fields, count in points:
        if fields.get("t") != "user":
            continue
        name = plan_name(fields)
        table = plan if fields.get("o", "").startswith("p_") else others
        table[name] += count
    if not plan:
        fail.append("no cover point of the test plan in the data")
    # Every p_ label of the bound checkers must be in the data, so a checker
    # that was not bound or not built with coverage fails here.
    labels = set()
    for name in sorted(os.listdir("dv/checkers")):
        if name.endswith(".sv"):
            for text in open(os.path.join("dv/checkers", name)):
                match = re.match(r"\s*(p_\w+)\s*:\s*$", text)
                if match:
                    labels.add(match.group(1))
    if not labels:
        fail.append("no cover point of the test plan in dv/checkers")
    found = {name.rsplit(".", 1)[-1] for name in plan}
    for label in sorted(labels - found):
        print(f"COVER MISSING {label}")
        fail.append(f"cover point {label} not in the data")
    for name in sorted(plan):
        print(f"COVER {'hit' if plan[name] else 'NOT HIT':7} {plan[name]:10} {name}")
        if plan[name] == 0:
            fail.append(f"cover point {name} not hit")
    unhit = sorted(name for name, count in others.items() if count == 0)
    print(f"other cover properties: {len(others) - len(unhit)} of {len(others)} hit (not gated)")
    for name in unhit:
        print(f"  not hit: {name}")

    for reason in fail:
        print(f"COVERAGE FAIL {reason}")
    print("COVERAGE " + ("FAILED" if fail else "PASSED"))
    return 1 if fail else 0


if __name__ == "__main__":
    sys.exit(main())
