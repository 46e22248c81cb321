#!/usr/bin/env python3
# Planted-fault run of the filtered-register read check
#
# A copy of rtl/ gets a write filter that also drops every integer write on
# result bus 0 to a register of bank 5, although a map still names it. The
# top-level testbench built from the copy must then fail with a read of a
# filtered register. The run passes only when it does.

import os
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

WORK = "build/filter_fault"
TEST = os.environ.get("FAULT_TEST", "rand_stream")
SEED = os.environ.get("FAULT_SEED", "1")
CYCLES = os.environ.get("FAULT_CYCLES", "3000")
MESSAGE = "filtered register read"

OLD_PORT = ".live_prf_int_keep_wb     (live_prf_int_keep_wb),"
NEW_PORT = ".live_prf_int_keep_wb     (live_int_keep_clean_wb),"
OLD_DECL = "live_prf_fp_keep_wb;\n"
NEW_DECL = "live_prf_fp_keep_wb;\n  logic [NUM_INT_BUSES-1:0] live_int_keep_clean_wb;\n"
OLD_END = "endmodule"
NEW_END = """  // Planted fault: drop integer bus 0 writes to bank 5
  always_comb begin
    live_prf_int_keep_wb = live_int_keep_clean_wb;
    if (byp_all_int_wb[0].dst.idx[BANK_W-1:0] == BANK_W'(5)) live_prf_int_keep_wb[0] = 1'b0;
  end

endmodule"""


def log(text):
    print(text, flush=True)


def plant(rtl_dir):
    path = os.path.join(rtl_dir, "spk_top.sv")
    with open(path) as handle:
        text = handle.read()
    if any(text.count(old) != 1 for old in (OLD_PORT, OLD_DECL, OLD_END)):
        return False
    text = text.replace(OLD_PORT, NEW_PORT).replace(OLD_DECL, NEW_DECL).replace(OLD_END, NEW_END)
    with open(path, "w") as handle:
        handle.write(text)
    return True


def main():
    # Copy the design and plant the fault
    rtl_dir = os.path.join(WORK, "rtl")
    if os.path.isdir(rtl_dir):
        shutil.rmtree(rtl_dir)
    os.makedirs(WORK, exist_ok=True)
    shutil.copytree("rtl", rtl_dir)
    if not plant(rtl_dir):
        log("FAIL  filter_fault: the keep connection of spk_live is not where the fault expects it")
        return 1
    log(f"planted the fault in {rtl_dir}/spk_top.sv")

    # Build the testbench on the copy and run one test
    log("build top on the faulty copy")
    ok, message = run_tests.build(run_tests.top_sources(rtl_dir), "tb_top", WORK, rtl_dir)
    if not ok:
        log(f"FAIL  filter_fault: {message}")
        return 1
    log_path = os.path.join(WORK, f"{TEST}_{SEED}.log")
    plusargs = run_tests.top_plusargs(TEST, SEED) + [f"+CYCLES={CYCLES}", "+MAXERR=5"]
    verdict, message = run_tests.run(os.path.join(WORK, "sim"), plusargs, log_path)
    with open(log_path) as handle:
        hits = [line.strip() for line in handle if MESSAGE in line]
    log(f"{TEST} on the faulty copy: {verdict} ({message})")
    if hits:
        log(f"first report: {hits[0]}")
    if verdict == "FAIL" and hits:
        log("PASS  filter_fault: the planted fault was caught as a read of a filtered register")
        return 0
    log("FAIL  filter_fault: the planted fault was not reported as a read of a filtered register")
    return 1


if __name__ == "__main__":
    sys.exit(main())
