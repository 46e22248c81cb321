#!/usr/bin/env python3
# Mutant runner
#
# Each row of dv/mutants/table.tsv whose unit is listed in
# dv/mutants/units_passing.txt is applied to its own copy of rtl/ and run
# against its named test. A mutant is killed when the test fails. A build
# error, a timeout or a line that is gone is not a kill and fails the target,
# because the row then needs attention in the table.

import concurrent.futures
import os
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TABLE = "dv/mutants/table.tsv"
PASSING = "dv/mutants/units_passing.txt"
MAX_WAIVED = 2


def log(text):
    print(text, flush=True)


def read_rows():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.rstrip("\n").split("\t")
            fields += [""] * (8 - len(fields))
            rows.append(dict(zip(run_columns(), fields)))
    return rows


def run_columns():
    return ["id", "file", "line", "old", "new", "operator", "test", "waiver"]


def row_unit(row, units=()):
    """The unit a row belongs to: its testbench, or the unit whose name starts its file."""
    if row["test"].startswith("dv/unit/"):
        return row["test"].split("/")[2]
    stem = os.path.splitext(os.path.basename(row["file"]))[0]
    owners = [unit for unit in units if stem == unit or stem.startswith(unit + "_")]
    return max(owners, key=len) if owners else stem


def test_target(row, top_seeds):
    """Return (sources, top module, plusargs) for the row's test, or None."""
    if row["test"].startswith("dv/unit/"):
        unit = row["test"].split("/")[2]
        return run_tests.unit_sources(unit), f"tb_{unit}", run_tests.unit_plusargs("11")
    if row["test"].startswith("top:"):
        test = row["test"][4:]
        seed = top_seeds.get(test, "11")
        return run_tests.top_sources(), "tb_top", run_tests.top_plusargs(test, seed)
    return None


def apply(row, copy):
    """Write the mutant into its copy of rtl/. Returns an error text or None."""
    path = os.path.join(copy, os.path.relpath(row["file"], "rtl"))
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # follow a line that moved, if its text is still unique
        matches = [index for index, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run_mutant(row, top_seeds):
    folder = f"build/mutants/{row['id']}"
    shutil.rmtree(folder, ignore_errors=True)
    copy = f"{folder}/rtl"
    shutil.copytree("rtl", copy)
    error = apply(row, copy)
    if error:
        return "NOT RUN", error
    sources, top, plusargs = test_target(row, top_seeds)
    ok, message = run_tests.build(sources, top, f"{folder}/obj", rtl_dir=copy)
    if not ok:
        return "NOT RUN", "build error: " + message
    verdict, message = run_tests.run(f"{folder}/obj/sim", plusargs, f"{folder}/run.log")
    if verdict == "TIMEOUT":
        return "NOT RUN", message
    return ("KILLED", message) if verdict == "FAIL" else ("SURVIVED", "test passed")


def run_baseline(test, target):
    """Run a test on the unmutated RTL so that a kill means something."""
    sources, top, plusargs = target
    folder = "build/mutants/baseline_" + test.replace("/", "_").replace(":", "_")
    ok, message = run_tests.build(sources, top, folder)
    if not ok:
        return False, message
    verdict, message = run_tests.run(f"{folder}/sim", plusargs, f"{folder}/run.log")
    return verdict == "PASS", message


def main():
    for needed in (TABLE, PASSING):
        if not os.path.exists(needed):
            log(f"mutants: {needed} missing")
            log("0 killed, 0 survived, 0 not run")
            return 1
    passing = {line.split("#")[0].strip() for line in open(PASSING)} - {""}
    rows = read_rows()
    top_seeds = {}
    if os.path.exists("dv/top/tests.txt"):
        for test in run_tests.read_top_tests():
            top_seeds.setdefault(test[0], test[1])
    waived = [row for row in rows if row["waiver"]]
    status = 0
    if len(waived) > MAX_WAIVED:
        log(f"mutants: {len(waived)} waivers in the table, at most {MAX_WAIVED} allowed")
        status = 1

    # Check that every named test passes before it is mutated
    selected = [row for row in rows if row_unit(row, passing) in passing]
    results = {row["id"]: ("NOT RUN", f"{row_unit(row, passing)} not listed as passing")
               for row in rows if row not in selected}
    tests = {}
    for row in selected:
        target = test_target(row, top_seeds)
        if target is None:
            results[row["id"]] = ("NOT RUN", f"unknown test {row['test']}")
        else:
            tests.setdefault(row["test"], target)
    log(f"mutants: {len(selected)} of {len(rows)} rows on passing units, "
        f"{len(tests)} tests to check unmutated first")
    good = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=run_tests.JOBS) as pool:
        futures = {pool.submit(run_baseline, test, target): test for test, target in tests.items()}
        for future in concurrent.futures.as_completed(futures):
            ok, message = future.result()
            log(f"baseline {futures[future]}: {'passes' if ok else 'FAILS: ' + message}")
            if ok:
                good.add(futures[future])
            else:
                status = 1

    # Apply and run each mutant
    runnable = [row for row in selected if row["test"] in good]
    for row in selected:
        if row["test"] not in good and row["id"] not in results:
            results[row["id"]] = ("NOT RUN", "test fails without the mutant")
    with concurrent.futures.ThreadPoolExecutor(max_workers=run_tests.JOBS) as pool:
        futures = {pool.submit(run_mutant, row, top_seeds): row for row in runnable}
        for count, future in enumerate(concurrent.futures.as_completed(futures), 1):
            row = futures[future]
            results[row["id"]] = future.result()
            log(f"[{count}/{len(runnable)}] {row['id']} {results[row['id']][0]}")

    # Print the table
    killed = survived = not_run = 0
    log("")
    log(f"{'id':<5} {'result':<9} {'operator':<17} {'test':<24} file:line, note")
    for row in rows:
        verdict, message = results[row["id"]]
        note = message
        if verdict == "KILLED":
            killed += 1
        elif verdict == "SURVIVED":
            survived += 1
            if row["waiver"]:
                note = "waived: " + row["waiver"]
            else:
                status = 1
        else:
            not_run += 1
            if row_unit(row, passing) in passing:
                status = 1
        log(f"{row['id']:<5} {verdict:<9} {row['operator']:<17} {row['test']:<24} "
            f"{row['file']}:{row['line']}, {note}")
    log("")
    log(f"{killed} killed, {survived} survived, {not_run} not run")
    return status


if __name__ == "__main__":
    sys.exit(main())
