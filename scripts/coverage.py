#!/usr/bin/env python3
# Coverage merge and report

import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

OUT = sys.argv[1] if len(sys.argv) > 1 else "build/cov"
TARGET = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_POINTS = "dv/coverage/cover_points.txt"


def log(text):
    print(text, flush=True)


def expected_runs():
    """Name and log of every run of make coverage."""
    units = [(name, f"{OUT}/unit_{name}/run_11.log") for name in sorted(os.listdir("dv/unit"))
             if name.startswith("spk_")]
    tops = []
    for test, seed, prog in run_tests.read_top_tests():
        name = run_tests.top_label(test, seed, prog).replace(":", "_")
        tops.append((name, f"{OUT}/top/{name}.log"))
    return units + tops


def read_exclusions(errors):
    """Each line: file:first[-last] "text on the first line" reason."""
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r'(\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$', line)
            if not match:
                errors.append(f"{EXCLUSIONS}:{number}: needs file:lines \"text\" reason")
                continue
            path, first, last, text, reason = match.groups()
            first = int(first)
            last = int(last or first)
            source = open(path).read().splitlines() if os.path.exists(path) else []
            if last < first or last > len(source) or text not in source[first - 1]:
                errors.append(f"{EXCLUSIONS}:{number}: \"{text}\" is not on {path} line {first}")
                continue
            rules.append({"path": path, "first": first, "last": last, "reason": reason,
                          "where": f"{EXCLUSIONS}:{number}", "used": 0})
    return rules


def read_info(path, design):
    """Line and branch counts of each design file from an lcov info file."""
    files = {}
    current = None
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                name = os.path.relpath(line[3:])
                current = files.setdefault(name, {"lines": {}, "branches": []}) \
                    if name in design else None
            elif current is None:
                continue
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                current["lines"][int(number)] = int(count)
            elif line.startswith("BRDA:"):
                number, _, _, count = line[5:].split(",")
                current["branches"].append((int(number), 0 if count == "-" else int(count)))
    return files


def read_user_points(path):
    """Hit count of each cover property, summed over instances."""
    points = {}
    with open(path) as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, count = raw[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "user":
                continue
            # Drop the parameter suffix that Verilator adds to the module name
            module = fields.get("page", "").split("/", 1)[-1].split("__")[0]
            name = f"{module}.{fields.get('o', '')}"
            points[name] = points.get(name, 0) + int(count)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    errors = []

    # Check that every run left its data
    # A known failure stops on its error before Verilator writes the data, so
    # a run that the test runner counted as one is reported and left out.
    dats = []
    for name, run_log in expected_runs():
        dat = f"{OUT}/dat/{name}.dat"
        if os.path.exists(dat):
            dats.append(dat)
        elif run_tests.read_verdict(run_log) == "KNOWN":
            log(f"coverage: no data from {name}, a known failure")
        else:
            errors.append(f"no coverage data from {name} ({dat})")
    extra = sorted(set(glob.glob(f"{OUT}/dat/*.dat")) - set(dats))
    if extra:
        errors.append("coverage data from runs not in the list: " + " ".join(extra))
    if not dats:
        log("coverage: FAILED: no coverage data")
        return 1

    # Merge and convert with verilator_coverage
    log(f"coverage: merging {len(dats)} data files")
    merged = f"{OUT}/merged.dat"
    info = f"{OUT}/merged.info"
    for command in (["verilator_coverage", "--write", merged] + dats,
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            log(result.stdout)
            log(f"coverage: FAILED: {command[0]} {command[1]} exited with {result.returncode}")
            return 1
    log(f"coverage: annotate with: verilator_coverage --annotate {OUT}/annotate {merged}")

    # Apply the exclusions to the design files
    design = [item for item in run_tests.read_filelist("rtl/spk.f") if item.endswith(".sv")]
    files = read_info(info, design)
    rules = read_exclusions(errors)
    for path in design:
        if path not in files:
            log(f"coverage: {path} has no coverage points")
    rows = []
    totals = [0, 0, 0, 0, 0, 0]
    for path in design:
        record = files.get(path)
        if record is None:
            continue
        mine = [rule for rule in rules if rule["path"] == path]

        def excluded(number):
            for rule in mine:
                if rule["first"] <= number <= rule["last"]:
                    rule["used"] += 1
                    return True
            return False

        lines = {n: c for n, c in record["lines"].items() if not excluded(n)}
        branches = [(n, c) for n, c in record["branches"] if not excluded(n)]
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for _, c in branches if c), len(branches),
                  len(record["lines"]) - len(lines), len(record["branches"]) - len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append((path, counts))
    for rule in rules:
        if rule["path"] not in design:
            errors.append(f"{rule['where']}: {rule['path']} is not a design file")
        elif not rule["used"]:
            errors.append(f"{rule['where']}: excludes no line or branch with coverage records")

    # Report each file and the total
    log(f"{'file':<28} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}")
    for path, (lh, lt, bh, bt, lx, bx) in rows + [("total", totals)]:
        log(f"{path:<28} {lh:>6}/{lt:<6} {percent(lh, lt):>6.1f} {bh:>6}/{bt:<6} "
            f"{percent(bh, bt):>6.1f} {lx:>4}/{bx:<4}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    log(f"RESULT coverage lines {line_pct:.1f}% branches {branch_pct:.1f}% "
        f"({len(rules)} exclusions)")
    if line_pct < TARGET:
        errors.append(f"line coverage {line_pct:.1f}% is under {TARGET:.0f}%")
    if branch_pct < TARGET:
        errors.append(f"branch coverage {branch_pct:.1f}% is under {TARGET:.0f}%")

    # Report the cover points of the test plan
    points = read_user_points(merged)
    listed = []
    with open(COVER_POINTS) as handle:
        for raw in handle:
            line = raw.split("#")[0].strip()
            if line:
                name, _, meaning = line.partition(" ")
                listed.append((name, meaning.strip()))
    log("cover points:")
    for name, meaning in listed:
        # A point marked with ! is unreachable by design, and a hit proves its reason wrong
        if name.startswith("!"):
            name = name[1:]
            count = points.get(name, 0)
            log(f"  {count:>9}  {name}  unreachable: {meaning}")
            if name not in points:
                errors.append(f"cover point {name} is not in the coverage data")
            elif count != 0:
                errors.append(f"cover point {name} is listed as unreachable but was hit")
            continue
        if name not in points:
            errors.append(f"cover point {name} is not in the coverage data")
            log(f"  {'missing':>9}  {name}  {meaning}")
            continue
        log(f"  {points[name]:>9}  {name}  {meaning}")
        if points[name] == 0:
            errors.append(f"cover point {name} was never hit")
    for name in sorted(set(points) - {name.lstrip("!") for name, _ in listed}):
        log(f"  {points[name]:>9}  {name}  (not in {COVER_POINTS})")

    for error in errors:
        log(f"coverage: FAILED: {error}")
    if not errors:
        log("coverage: passed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
