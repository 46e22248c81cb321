#!/usr/bin/env python3
# Mutant runner
#
# Each row of dv/mutants/table.tsv whose unit is listed in
# dv/mutants/units_passing.txt is applied to its own copy of rtl/ and run
# against its named test. A mutant is killed when the test fails. A build
# error, a timeout or a line that is gone is not a kill and fails the target,
# because the row then needs attention in the table.
#
# The unmutated baselines and the mutants share one pool of builds. A mutant
# runs at the same time as its baseline, and its verdict counts only once the
# baseline has passed.

import concurrent.futures
import os
import re
import resource
import shutil
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TABLE = "dv/mutants/table.tsv"
PASSING = "dv/mutants/units_passing.txt"
MAX_WAIVED = 2

# Memory that one unit testbench build may take, with room to spare
BUILD_MEMORY_GB = 1.0

# With MUTANT_BASELINES=test, the unmutated verdict of a unit test or a top-level
# test is read from make test running beside this in the same tree, which builds
# and runs it with the same sources, options and seed, instead of being built
# and run a second time here
REUSE = os.environ.get("MUTANT_BASELINES") == "test"
BASELINE_WAIT = int(os.environ.get("BASELINE_WAIT", "5400"))


def log(text):
    print(text, flush=True)


def pool_size():
    """Builds at a time: MUTANT_JOBS, or one a core within the available memory."""
    if os.environ.get("MUTANT_JOBS"):
        return max(1, int(os.environ["MUTANT_JOBS"]))
    cores = os.cpu_count() or 1
    available = None
    if os.path.exists("/proc/meminfo"):
        with open("/proc/meminfo") as handle:
            for line in handle:
                if line.startswith("MemAvailable:"):
                    available = int(line.split()[1]) / (1024 * 1024)
    if available is None:
        return max(1, cores // 2)
    return max(1, min(cores, int(available / BUILD_MEMORY_GB)))


def build_flags(workers):
    """Share the cores among the builds of the pool through Verilator's -j."""
    flags = list(run_tests.VFLAGS)

    # Keep the -j that BUILD_JOBS already set
    if os.environ.get("BUILD_JOBS"):
        return flags
    threads = max(1, (os.cpu_count() or 1) // workers)
    for index, flag in enumerate(flags[:-1]):
        if flag == "-j" and re.fullmatch(r"\d+", flags[index + 1]):
            flags[index + 1] = str(threads)
    return flags


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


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


def target_flags(test, flags):
    """The build options of a row's test, as make test builds it."""
    if test.startswith("dv/unit/"):
        return run_tests.unit_flags(test.split("/")[2], flags)
    return list(flags)


def order(test):
    """Sort key that puts the longest builds first: top level, then units by build time."""
    if test.startswith("top:"):
        return -1
    unit = test.split("/")[2] if test.startswith("dv/unit/") else ""
    ranks = run_tests.UNIT_ORDER
    return ranks.index(unit) if unit in ranks else len(ranks)


def run_mutant(row, top_seeds, flags):
    folder = f"build/mutants/{row['id']}"
    shutil.rmtree(folder, ignore_errors=True)
    copy = f"{folder}/rtl"
    shutil.copytree("rtl", copy)
    error = apply(row, copy)
    if error:
        return "NOT RUN", error
    sources, top, plusargs = test_target(row, top_seeds)
    ok, message = run_tests.build(sources, top, f"{folder}/obj", rtl_dir=copy,
                                  flags=target_flags(row["test"], flags))
    if not ok:
        return "NOT RUN", "build error: " + message
    verdict, message, _ = run_tests.run(f"{folder}/obj/sim", plusargs, f"{folder}/run.log")
    if verdict == "TIMEOUT":
        return "NOT RUN", message
    return ("KILLED", message) if verdict == "FAIL" else ("SURVIVED", "test passed")


def run_baseline(test, target, flags):
    """Run a test on the unmutated RTL so that a kill means something."""
    sources, top, plusargs = target
    folder = "build/mutants/baseline_" + test.replace("/", "_").replace(":", "_")
    shutil.rmtree(folder, ignore_errors=True)
    ok, message = run_tests.build(sources, top, folder, flags=target_flags(test, flags))
    if not ok:
        return False, message
    verdict, message, _ = run_tests.run(f"{folder}/sim", plusargs, f"{folder}/run.log")
    return verdict == "PASS", message


def read_baseline(test, started, top_seeds):
    """Wait for the verdict of make test on the unmutated test of a row."""
    if test.startswith("top:"):
        name = test[4:]
        path = f"build/top/{name}_{top_seeds.get(name, '11')}.log.verdict"
    else:
        path = f"build/unit_{test.split('/')[2]}/run_11.log.verdict"
    deadline = time.time() + BASELINE_WAIT
    while time.time() < deadline:
        if os.path.exists(path) and os.path.getmtime(path) >= started:
            with open(path) as handle:
                verdict, _, message = handle.read().strip().partition(" ")
            return verdict == "PASS", f"{message} in make test"
        time.sleep(10)
    return False, f"no verdict in {path} after {BASELINE_WAIT} s"


def timed(work, *args):
    """Run one job and return its result with its wall time."""
    start = time.time()
    result = work(*args)
    return result, time.time() - start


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
    runnable = [row for row in selected if row["id"] not in results]
    workers = pool_size()
    flags = build_flags(workers)
    log(f"mutants: {len(selected)} of {len(rows)} rows on passing units, "
        f"{len(tests)} tests to check unmutated"
        f"{' (read from make test)' if REUSE else ''}, {len(tests) + len(runnable)} jobs, "
        f"{workers} at a time with -j {flags[flags.index('-j') + 1] if '-j' in flags else '?'}")

    # Build and run the baselines and the mutants in one pool, baselines first
    start = time.time()
    good = set()
    done = {}
    jobs = len(tests) + len(runnable)
    waiters = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(tests)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {}
        for test, target in sorted(tests.items(), key=lambda item: order(item[0])):
            if REUSE:
                futures[waiters.submit(timed, read_baseline, test, start, top_seeds)] = \
                    ("baseline", test)
            else:
                futures[pool.submit(timed, run_baseline, test, target, flags)] = ("baseline", test)
        for row in sorted(runnable, key=lambda row: order(row["test"])):
            futures[pool.submit(timed, run_mutant, row, top_seeds, flags)] = ("mutant", row)
        for count, future in enumerate(concurrent.futures.as_completed(futures), 1):
            what, item = futures[future]
            (first, message), seconds = future.result()
            if what == "baseline":
                log(f"[{count}/{jobs}] baseline {item}: "
                    f"{'passes' if first else 'FAILS: ' + message} ({seconds:.0f} s)")
                if first:
                    good.add(item)
                else:
                    status = 1
            else:
                done[item["id"]] = (first, message)
                log(f"[{count}/{jobs}] {item['id']} {first} ({seconds:.0f} s)")

    waiters.shutdown()

    # Keep a verdict only where the test passes without the mutant
    for row in runnable:
        if row["test"] in good:
            results[row["id"]] = done[row["id"]]
        else:
            results[row["id"]] = ("NOT RUN", "test fails without the mutant")
    log(f"mutants: {jobs} jobs in {time.time() - start:.0f} s, "
        f"{child_cpu() / 60:.1f} CPU minutes")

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
