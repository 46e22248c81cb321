#!/usr/bin/env python3
# Unit and top-level test runner

import argparse
import concurrent.futures
import os
import re
import selectors
import shlex
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import slots  # noqa: E402

# Units that the architecture gives a testbench of their own
EXPECTED_UNITS = ["spk_rat", "spk_freelist", "spk_arb", "spk_prf_bank", "spk_iq", "spk_rob",
                  "spk_decode_queue"]

BUILD_TIMEOUT = int(os.environ.get("BUILD_TIMEOUT", "1800"))
TEST_TIMEOUT = int(os.environ.get("TEST_TIMEOUT", "600"))
JOBS = int(os.environ.get("JOBS", "3"))
RUN_JOBS = int(os.environ.get("RUN_JOBS", JOBS))
VERILATOR = os.environ.get("VERILATOR", "verilator")
VFLAGS = shlex.split(os.environ.get(
    "VFLAGS", "--binary --timing -j 4 --assert -Wno-fatal -Wno-lint -Wno-style "
    "-Wno-UNOPTFLAT --x-assign unique --x-initial unique -O2 -CFLAGS -O1"))

# Set the compile jobs of each Verilator build from BUILD_JOBS
if os.environ.get("BUILD_JOBS") and "-j" in VFLAGS[:-1]:
    VFLAGS[VFLAGS.index("-j") + 1] = str(max(1, int(os.environ["BUILD_JOBS"])))

# Unit testbenches in the order of their build and run time, longest first
UNIT_ORDER = ["spk_freelist", "spk_iq", "spk_arb", "spk_rob", "spk_dispatch", "spk_share",
              "spk_live", "spk_recover", "spk_rat", "spk_prf_bank", "spk_decode_queue"]

# Unit testbenches compiled at -O0. Each runs for seconds but takes minutes
# to compile at -O1, so the lower level cuts the build far more than it slows
# the run. spk_live stays at -O1, because its run grows from 4 s to 55 s.
# make mutants builds the mutants of these units the same way, so that the
# unmutated verdict of make test still stands for them.
QUICK_UNITS = set(UNIT_ORDER) - {"spk_live"}


def unit_flags(unit, flags=None):
    """The build options of one unit testbench."""
    flags = list(flags or VFLAGS)
    if unit in QUICK_UNITS and "-CFLAGS" in flags[:-1]:
        index = flags.index("-CFLAGS") + 1
        flags[index] = re.sub(r"^-O\d$", "-O0", flags[index])
    return flags


def log(text):
    print(text, flush=True)


def read_filelist(path, root="."):
    """Expand a .f file (and nested -f lines) into a list of arguments."""
    items = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].split("#")[0].strip()
            if not line:
                continue
            if line.startswith("-f ") or line.startswith("-F "):
                items += read_filelist(os.path.join(root, line[3:].strip()), root)
            else:
                items += shlex.split(line)
    return items


def unique(items):
    seen = set()
    kept = []
    for item in items:
        # keep repeated options, drop repeated source files
        if item in seen and not item.startswith(("-", "+")):
            continue
        seen.add(item)
        kept.append(item)
    return kept


def build(sources, top, mdir, rtl_dir="rtl", extra_flags=(), flags=None):
    """Build one Verilator binary. Returns (ok, message)."""
    os.makedirs(mdir, exist_ok=True)
    if rtl_dir != "rtl":
        sources = [re.sub(r"^rtl/", rtl_dir + "/", item) for item in sources]
    missing = [item for item in sources if item.endswith((".sv", ".v", ".svh", ".vlt"))
               and not item.startswith(("-", "+")) and not os.path.exists(item)]
    if missing:
        return False, "missing file " + missing[0]
    with open(os.path.join(mdir, "files.f"), "w") as handle:
        handle.write("\n".join(sources) + "\n")
    flags = list(flags or VFLAGS)
    jobs = int(flags[flags.index("-j") + 1]) if "-j" in flags[:-1] else 1

    # Verilate first and compile in a second step. With --binary the Verilator
    # process keeps its whole design in memory while the compilers run, which
    # with several builds at once ran the machine out of memory.
    if "--binary" in flags:
        flags[flags.index("--binary")] = "--cc"
        flags[:0] = ["--exe", "--main"]
    verilate = [VERILATOR] + flags + list(extra_flags) + [
        "-f", os.path.join(mdir, "files.f"), "--top-module", top, "--Mdir", mdir, "-o", "sim"]
    build_log = os.path.join(mdir, "build.log")
    slot = slots.acquire()
    try:
        return build_steps(verilate, top, mdir, jobs, build_log)
    finally:
        slot.release()


def build_steps(verilate, top, mdir, jobs, build_log):
    deadline = time.time() + BUILD_TIMEOUT
    extra = []

    # Start each step in its own process group, so that a time-out also stops the
    # compiler processes below it
    try:
        with open(build_log, "w") as handle:
            for step in ("verilate", "compile"):
                command = verilate
                if step == "compile":
                    # Compile with every slot that is free now, up to BUILD_JOBS_MAX, so a
                    # build late in CI takes over the cores of the lanes that have ended
                    if slots.FOLDER:
                        limit = max(jobs, int(os.environ.get("BUILD_JOBS_MAX", jobs)))
                        extra = slots.acquire_more(limit - 1)
                        jobs = 1 + len(extra)
                    command = ["make", "-s", "-j", str(jobs), "-C", mdir, "-f", f"V{top}.mk"]
                handle.write(" ".join(command) + "\n")
                handle.flush()
                process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                           start_new_session=True)
                try:
                    process.wait(timeout=max(1, deadline - time.time()))
                except subprocess.TimeoutExpired:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    return False, f"build timed out after {BUILD_TIMEOUT} s ({build_log})"
                if process.returncode != 0:
                    return False, f"build failed ({build_log})"
    finally:
        for slot in extra:
            slot.release()
    return True, "built"


def run(binary, plusargs, log_path, stream=False):
    """Run one test and keep its verdict beside its log, for make mutants to read.
    Returns (verdict, message, failures) as run_once does."""
    slot = slots.acquire()
    try:
        verdict, message, failures = run_once(binary, plusargs, log_path, stream)
    finally:
        slot.release()
    write_verdict(log_path, verdict, message)
    return verdict, message, failures


def write_verdict(log_path, verdict, message):
    with open(log_path + ".verdict", "w") as handle:
        handle.write(f"{verdict} {message}\n")


def read_verdict(log_path):
    """The verdict word kept beside a log, or an empty string."""
    try:
        with open(log_path + ".verdict") as handle:
            return handle.read().split(" ", 1)[0].strip()
    except OSError:
        return ""


# A failure line of the top-level testbench, and its closing line
ERROR_LINE = re.compile(r"^\[(\d+)\] ERROR: (.*)$")
FAILED_LINE = re.compile(r"^TEST FAILED: (\d+) errors?, the first at cycle \d+: ")

# The cycle watchdog, which no known failure may excuse
WATCHDOG = re.compile(r"^no retire for \d+ cycles")


def test_failures(lines, returncode):
    """The failure messages of a run that ended on the testbench's own TEST FAILED line with
    every failure printed, or None for any other end (crash, simulator error, assertion,
    missing or repeated verdict line, failures left unprinted)."""
    closing = [index for index, line in enumerate(lines) if line.startswith("TEST FAILED")]
    if len(closing) != 1 or any(line.startswith("TEST PASSED") for line in lines):
        return None
    match = FAILED_LINE.match(lines[closing[0]])
    if not match or returncode <= 0:
        return None
    count = int(match.group(1))

    # The testbench's $fatal after TEST FAILED, and the stop that Verilator prints for it, are
    # the only simulator errors allowed. Any other, an assertion among them, is never excused.
    allowed = set()
    for index in range(closing[0] + 1, len(lines)):
        if "%Fatal" in lines[index]:
            if lines[index].rstrip().endswith(f": {count} errors"):
                allowed.add(index)
                if index + 1 < len(lines) and "Verilog $stop" in lines[index + 1]:
                    allowed.add(index + 1)
            break
    if not allowed:
        return None
    if any(("%Error" in line or "%Fatal" in line) and index not in allowed
           for index, line in enumerate(lines)):
        return None

    failures = [found.group(2).rstrip() for found in map(ERROR_LINE.match, lines) if found]
    if not failures or len(failures) != count:
        return None
    return failures


def run_once(binary, plusargs, log_path, stream=False):
    """Run one test. Returns (verdict, message, failures) with verdict PASS, FAIL or TIMEOUT,
    and failures as test_failures gives them for a failed run (None otherwise)."""
    command = [binary] + plusargs
    start = time.time()
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, errors="replace")
        lines = []
        deadline = start + TEST_TIMEOUT
        try:
            selector = selectors.DefaultSelector()
            selector.register(process.stdout, selectors.EVENT_READ)
            while True:
                left = deadline - time.time()
                if left <= 0:
                    raise subprocess.TimeoutExpired(command, TEST_TIMEOUT)
                if not selector.select(timeout=min(left, 1.0)):
                    continue
                line = process.stdout.readline()
                if not line:
                    break
                handle.write(line)
                lines.append(line.rstrip("\n"))
                if stream:
                    print(line, end="", flush=True)
            process.wait(timeout=max(1, deadline - time.time()))
        except subprocess.TimeoutExpired:
            process.kill()
            process.wait()
            return "TIMEOUT", f"timed out after {TEST_TIMEOUT} s ({log_path})", None
    seconds = time.time() - start
    if not stream:
        # repeat the measured figures that a test prints
        name = os.path.splitext(os.path.basename(log_path))[0]
        for line in lines:
            if line.startswith("RESULT"):
                log(f"{name}: {line}")
    failed = [line for line in lines if "TEST FAILED" in line]
    passed = any(line.strip() == "TEST PASSED" or line.startswith("TEST PASSED") for line in lines)
    if failed:
        return "FAIL", failed[0].strip(), test_failures(lines, process.returncode)
    if process.returncode != 0:
        return "FAIL", f"exit code {process.returncode} ({log_path})", None
    if not passed:
        return "FAIL", f"no TEST PASSED line ({log_path})", None
    return "PASS", f"{seconds:.1f} s", None


def read_known_failures(errors=None):
    """Failure messages that each listed run may report, by run label (test:seed, with the
    program for cosim). Each line gives the label and one message exactly as the testbench
    prints it after "ERROR: "; a line starting with # is a comment."""
    known = {}
    errors = [] if errors is None else errors
    path = "dv/known_failures.txt"
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            label, _, message = line.partition(" ")
            message = message.strip()
            if label.count(":") not in (1, 2) or not label.split(":")[1].isdigit() or not message:
                errors.append(f"{path}:{number}: needs test:seed and the failure message")
            elif WATCHDOG.match(message):
                errors.append(f"{path}:{number}: the cycle watchdog cannot be a known failure")
            else:
                known.setdefault(label, set()).add(message)
    return known


def judge_known(label, verdict, failures, known):
    """Decide a run that dv/known_failures.txt lists. Returns (excused, notes): excused only
    when the run ended on its own failure list and every failure on it is listed."""
    named = known[label]
    if verdict == "PASS":
        return False, ["passed, but dv/known_failures.txt lists it: take its lines out"]
    if failures is None:
        return False, ["not excused: the run did not end on the testbench's own failure list"
                       " (time-out, crash, simulator error or assertion, or failures unprinted)"]
    notes = [f"not listed: {message}" for message in failures if message not in named]
    if notes:
        return False, notes
    return True, [f"listed but not seen: {message}" for message in sorted(named - set(failures))]


def read_top_tests(path="dv/top/tests.txt"):
    """Name, seed and program of each line; the program is optional. A seed
    written as a range (1-100) stands for every seed in it."""
    tests = []
    with open(path) as handle:
        for raw in handle:
            fields = raw.split("#")[0].split()
            if len(fields) < 2:
                continue
            first, _, last = fields[1].partition("-")
            for seed in range(int(first), int(last or first) + 1):
                tests.append((fields[0], str(seed), fields[2] if len(fields) > 2 else ""))
    return tests


def commits_path(prog, folder="build/cosim"):
    return os.path.join(folder, os.path.splitext(os.path.basename(prog))[0] + ".commits")


# Commit logs made by this run, so that every seed of a program reuses one
program_logs = {}
program_lock = threading.Lock()


def run_program(binary, plusargs, log_path, stream, prog, folder="build/cosim"):
    """Build a program and make its commit log in folder, then run the test on it."""
    with program_lock:
        if prog not in program_logs:
            command = [sys.executable, "scripts/cosim_log.py", prog, "--out", folder]
            program_logs[prog] = subprocess.run(command, stdout=subprocess.PIPE,
                                                stderr=subprocess.STDOUT, text=True)
            if stream:
                print(program_logs[prog].stdout, end="", flush=True)
    result = program_logs[prog]
    if result.returncode != 0:
        print(result.stdout, end="", flush=True)
        lines = result.stdout.strip().splitlines() or [f"exit code {result.returncode}"]
        return "FAIL", f"no commit log for {prog}: {lines[-1]}", None
    return run(binary, plusargs + [f"+COMMITS={commits_path(prog, folder)}"], log_path, stream)


def log_cases():
    """Hand-written commit log cases: a program and its expected log."""
    folder = "dv/tests/cases"
    if not os.path.isdir(folder):
        return []
    return sorted(os.path.join(folder, name) for name in os.listdir(folder)
                  if name.endswith(".S") and os.path.exists(os.path.join(folder, name[:-2] + ".commits")))


def check_log_case(source):
    """Compare the commit log that scripts/cosim_log.py makes with the expected one."""
    command = [sys.executable, "scripts/cosim_log.py", source, "--out", "build/cases",
               "--expect", source[:-2] + ".commits"]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    lines = result.stdout.strip().splitlines()
    if result.returncode != 0:
        print(result.stdout, end="", flush=True)
        return "FAIL", lines[-1] if lines else f"exit code {result.returncode}", None
    return "PASS", lines[-1], None


def top_sources(rtl_dir="rtl"):
    checkers = sorted(f"rtl/check/{name}" for name in os.listdir(f"{rtl_dir}/check")
                      if name.endswith(".sv")) if os.path.isdir(f"{rtl_dir}/check") else []
    return unique(read_filelist("rtl/spk.f") + checkers + read_filelist("dv/top/tb.f"))


def unit_sources(unit):
    return unique(read_filelist(f"dv/unit/{unit}/tb.f"))


def unit_plusargs(seed):
    return [f"+SEED={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]


def top_plusargs(test, seed, prog=""):
    args = [f"+TEST={test}"] + unit_plusargs(seed)
    if prog:
        args.append(f"+PROG={prog}")
    return args


def top_label(test, seed, prog=""):
    """Name of a top-level run: the test and seed, and the program where there is one."""
    label = f"{test}:{seed}"
    return label + ":" + os.path.splitext(os.path.basename(prog))[0] if prog else label


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="")
    parser.add_argument("--seed", default="11")
    parser.add_argument("--prog", default="")
    parser.add_argument("--list", default="",
                        help="run the top-level tests of this list instead of dv/top/tests.txt")
    parser.add_argument("--coverage", default="",
                        help="build with coverage into this folder and write one .dat a run")
    args = parser.parse_args()

    # Build for coverage in a folder of its own. The functions that register
    # the coverage points are split, because gcc spends most of an hour on one
    # function with tens of thousands of calls.
    out = args.coverage or "build"
    cov_flags = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000",
                 "dv/coverage/coverage.vlt"] \
        if args.coverage else []

    def cov_plusargs(label):
        if not args.coverage:
            return []
        return [f"+verilator+coverage+file+{out}/dat/{label.replace(':', '_')}.dat"]

    results = []  # (label, verdict, message, failures)

    def fail(label, message):
        results.append((label, "FAIL", message, None))
        log(f"FAIL  {label}: {message}")

    known_errors = []
    known = read_known_failures(known_errors)
    for error in known_errors:
        fail("known_failures", error)

    # Select the tests
    want_top = True
    top_tests = []
    if args.test and os.path.isdir(f"dv/unit/{args.test}"):
        units = [args.test]
        want_top = False
    elif args.test == "commit_log":
        units = []
        want_top = False
    elif args.list:
        units = []
        top_tests = read_top_tests(args.list)
    elif args.test:
        units = []
        top_tests = [(args.test, args.seed, args.prog)]
    else:
        present = [name for name in os.listdir("dv/unit") if name.startswith("spk_")]
        units = sorted(set(EXPECTED_UNITS) | set(present))
    if want_top:
        needed = ["dv/top/tb.f"] if args.test else ["dv/top/tb.f", "dv/top/tests.txt"]
        missing = [name for name in needed if not os.path.exists(name)]
        if missing:
            fail("top", " and ".join(missing) + " missing")
            want_top = False
    if want_top and not args.test and not args.list:
        top_tests = read_top_tests()
        if not top_tests:
            fail("top", "dv/top/tests.txt lists no test")
            want_top = False

    if args.coverage:
        os.makedirs(f"{out}/dat", exist_ok=True)

    # Build the top-level testbench first because it takes longest, then each
    # unit testbench, longest first, and start the runs of each binary as soon
    # as it is built. RUN_JOBS sets the runs at a time apart from the builds,
    # because a run takes one core and little memory.
    stream = bool(args.test)
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=JOBS)
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=1 if stream else RUN_JOBS)
    builds = {}
    if want_top:
        log("build top")
        builds[build_pool.submit(build, top_sources(), "tb_top", f"{out}/top",
                                 extra_flags=cov_flags)] = "top"
    units.sort(key=lambda unit: UNIT_ORDER.index(unit) if unit in UNIT_ORDER else len(UNIT_ORDER))
    for unit in units:
        if not os.path.exists(f"dv/unit/{unit}/tb.f"):
            fail(unit, f"dv/unit/{unit}/tb.f missing")
            continue
        log(f"build {unit}")
        builds[build_pool.submit(build, unit_sources(unit), f"tb_{unit}",
                                 f"{out}/unit_{unit}", extra_flags=cov_flags,
                                 flags=unit_flags(unit))] = unit

    runs = {}
    all_jobs = []
    for future in concurrent.futures.as_completed(builds):
        name = builds[future]
        ok, message = future.result()
        log(f"{'built' if ok else 'FAIL '} {name}: {message}")
        if name == "top":
            jobs = []
            for test, seed, prog in top_tests:
                # Name the program too, because several programs run at one seed
                label = top_label(test, seed, prog)
                jobs.append((label, f"{out}/top/sim",
                             top_plusargs(test, seed, prog) + cov_plusargs(label),
                             f"{out}/top/{label.replace(':', '_')}.log", prog))
        else:
            jobs = [(name, f"{out}/unit_{name}/sim",
                     unit_plusargs(args.seed) + cov_plusargs(name),
                     f"{out}/unit_{name}/run_{args.seed}.log", "")]
        all_jobs += jobs
        for label, binary, plusargs, log_path, prog in jobs:
            if ok:
                if prog:
                    future = run_pool.submit(run_program, binary, plusargs, log_path, stream, prog,
                                             f"{out}/cosim")
                else:
                    future = run_pool.submit(run, binary, plusargs, log_path, stream)
                future.add_done_callback(
                    lambda done, label=label: log(f"{done.result()[0]:<7} {label}: {done.result()[1]}"))
                runs[future] = label
            else:
                results.append((label, "FAIL", "testbench did not build", None))
                write_verdict(log_path, "FAIL", "testbench did not build")
    build_pool.shutdown()

    # Check the commit log conversion on the hand-written cases
    if (not args.test or args.test == "commit_log") and not args.coverage and not args.list:
        cases = log_cases()
        if not cases:
            fail("commit_log", "no case with an expected commit log in dv/tests/cases")
        for source in cases:
            label = "commit_log:" + os.path.splitext(os.path.basename(source))[0]
            future = run_pool.submit(check_log_case, source)
            future.add_done_callback(
                lambda done, label=label: log(f"{done.result()[0]:<7} {label}: {done.result()[1]}"))
            runs[future] = label

    for future in concurrent.futures.as_completed(runs):
        results.append((runs[future],) + future.result())
    run_pool.shutdown()

    # Summarize, keeping the known failures that report only their listed failures out of
    # both counts. Their verdict is rewritten as KNOWN, which make coverage reads.
    passed = 0
    failed = 0
    excused = 0
    logs = {label: path for label, _, _, path, _ in all_jobs}
    for label, verdict, message, failures in sorted(results, key=lambda result: result[:3]):
        if label in known:
            ok, notes = judge_known(label, verdict, failures, known)
            if ok:
                excused += 1
                log(f"known failure: {label}: " + "; ".join(sorted(set(failures))))
                if label in logs:
                    write_verdict(logs[label], "KNOWN", message)
            else:
                failed += 1
                log(f"failed: {label}: {message}")
            for note in notes:
                log(f"  {label}: {note}")
        elif verdict == "PASS":
            passed += 1
        else:
            failed += 1
            log(f"failed: {label}: {message}")
    log(f"{excused} known failure{'' if excused == 1 else 's'}")
    log(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
