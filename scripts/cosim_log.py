#!/usr/bin/env python3
# Commit log of a RISC-V program from QEMU

import argparse
import os
import re
import shutil
import subprocess
import sys

GCC = "riscv64-unknown-elf-gcc"
QEMU = "qemu-riscv64"
CFLAGS = ["-march=rv64gc", "-mabi=lp64d", "-nostdlib", "-nostartfiles", "-static",
          "-Wl,--no-relax", "-Wl,-Ttext=0x10000", "-Wl,-Tdata=0x20000"]


def fail(message):
    print(f"cosim_log: FAILED: {message}", flush=True)
    sys.exit(1)


def sext(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def decode(insn):
    """Return (destination or None, memory operand or None) of one encoding.

    A destination is ('x' or 'f', index). A memory operand is (base index,
    offset, size, store data register or None)."""
    if insn & 3 != 3:
        return decode_compressed(insn)
    opcode = insn & 0x7f
    rd = insn >> 7 & 31
    funct3 = insn >> 12 & 7
    rs1 = insn >> 15 & 31
    rs2 = insn >> 20 & 31
    size = 1 << (funct3 & 3)
    if opcode in (0x37, 0x17, 0x6f, 0x67, 0x13, 0x1b, 0x33, 0x3b, 0x2f):
        return ("x", rd), None
    if opcode == 0x73:
        return (("x", rd) if funct3 != 0 else None), None
    if opcode in (0x03, 0x07):
        return ("x" if opcode == 0x03 else "f", rd), (rs1, sext(insn >> 20, 12), size, None)
    if opcode in (0x23, 0x27):
        offset = sext((insn >> 25) << 5 | rd, 12)
        return None, (rs1, offset, size, ("x" if opcode == 0x23 else "f", rs2))
    if opcode in (0x43, 0x47, 0x4b, 0x4f):
        return ("f", rd), None
    if opcode == 0x53:
        return ("x" if insn >> 27 in (0x14, 0x18, 0x1c) else "f", rd), None
    if opcode in (0x63, 0x0f):
        return None, None
    fail(f"cannot decode instruction {insn:08x}")


def decode_compressed(insn):
    quadrant = insn & 3
    funct3 = insn >> 13
    rd = insn >> 7 & 31
    rs2 = insn >> 2 & 31
    rd_short = (insn >> 2 & 7) + 8
    rs1_short = (insn >> 7 & 7) + 8
    offset_d = (insn >> 10 & 7) << 3 | (insn >> 5 & 3) << 6
    offset_w = (insn >> 10 & 7) << 3 | (insn >> 6 & 1) << 2 | (insn >> 5 & 1) << 6
    offset_dsp = (insn >> 12 & 1) << 5 | (insn >> 5 & 3) << 3 | (insn >> 2 & 7) << 6
    offset_wsp = (insn >> 12 & 1) << 5 | (insn >> 4 & 7) << 2 | (insn >> 2 & 3) << 6
    store_dsp = (insn >> 10 & 7) << 3 | (insn >> 7 & 7) << 6
    store_wsp = (insn >> 9 & 15) << 2 | (insn >> 7 & 3) << 6
    table = {
        (0, 0): (("x", rd_short), None),
        (0, 1): (("f", rd_short), (rs1_short, offset_d, 8, None)),
        (0, 2): (("x", rd_short), (rs1_short, offset_w, 4, None)),
        (0, 3): (("x", rd_short), (rs1_short, offset_d, 8, None)),
        (0, 5): (None, (rs1_short, offset_d, 8, ("f", rd_short))),
        (0, 6): (None, (rs1_short, offset_w, 4, ("x", rd_short))),
        (0, 7): (None, (rs1_short, offset_d, 8, ("x", rd_short))),
        (1, 0): (("x", rd), None),
        (1, 1): (("x", rd), None),
        (1, 2): (("x", rd), None),
        (1, 3): (("x", rd), None),
        (1, 4): (("x", rs1_short), None),
        (1, 5): (None, None),
        (1, 6): (None, None),
        (1, 7): (None, None),
        (2, 0): (("x", rd), None),
        (2, 1): (("f", rd), (2, offset_dsp, 8, None)),
        (2, 2): (("x", rd), (2, offset_wsp, 4, None)),
        (2, 3): (("x", rd), (2, offset_dsp, 8, None)),
        (2, 5): (None, (2, store_dsp, 8, ("f", rs2))),
        (2, 6): (None, (2, store_wsp, 4, ("x", rs2))),
        (2, 7): (None, (2, store_dsp, 8, ("x", rs2))),
    }
    if (quadrant, funct3) == (2, 4):
        # c.jr, c.mv, c.ebreak, c.jalr, c.add
        if rs2 != 0:
            return ("x", rd), None
        return (("x", 1) if insn >> 12 & 1 and rd != 0 else None), None
    if (quadrant, funct3) not in table:
        fail(f"cannot decode compressed instruction {insn:04x}")
    return table[(quadrant, funct3)]


def read_qemu_log(path):
    """Return the encoding of every translated address and the state before each instruction."""
    code = {}
    states = []
    state = None
    with open(path) as handle:
        for line in handle:
            found = re.match(r"0x([0-9a-f]+):\s+([0-9a-f]{4,8})\s", line)
            if found:
                code[int(found.group(1), 16)] = int(found.group(2), 16)
                continue
            found = re.match(r"\s*pc\s+([0-9a-f]{16})", line)
            if found:
                state = {"pc": int(found.group(1), 16)}
                states.append(state)
                continue
            if state is None:
                continue
            for name, value in re.findall(r"\b([xf]\d+)/\w+\s+([0-9a-f]{16})", line):
                state[name] = int(value, 16)
            found = re.match(r"\s*fcsr\s+([0-9a-f]{16})", line)
            if found:
                state["fflags"] = int(found.group(1), 16) & 0x1f
    return code, states


def convert(code, states):
    """Turn consecutive register dumps into commit lines in the layout of spike --log-commits.

    QEMU dumps the registers before each instruction, so a destination value is read from
    the next dump. The destination is decoded from the encoding, because a write of an
    unchanged value leaves no trace in the dumps."""
    lines = []
    names = [f"x{i}" for i in range(1, 32)] + [f"f{i}" for i in range(32)]
    for step, before in enumerate(states):
        pc = before["pc"]
        if pc not in code:
            fail(f"no encoding logged for pc {pc:#x}")
        insn = code[pc]
        dest, memory = decode(insn)
        after = states[step + 1] if step + 1 < len(states) else None
        width = 4 if insn & 3 != 3 else 8
        text = f"core   0: 0 0x{pc:016x} (0x{insn:0{width}x})"
        if after is None:
            # The last instruction must be the exit call, which writes nothing
            if insn != 0x00000073:
                fail(f"log ends at pc {pc:#x} ({insn:08x}) instead of the exit ecall")
            lines.append(text)
            break

        # Check that only the decoded destination changed
        written = f"{dest[0]}{dest[1]}" if dest and dest != ("x", 0) else None
        changed = [name for name in names if before.get(name) != after.get(name)]
        if changed and changed != [written]:
            fail(f"pc {pc:#x} ({insn:08x}) changed {changed}, decoded destination {written}")
        if written:
            text += f" {written:<3} 0x{after[written]:016x}"
        if after.get("fflags", 0) != before.get("fflags", 0):
            text += f" c1_fflags 0x{after['fflags']:016x}"
        if memory:
            base, offset, size, data = memory
            address = (before.get(f"x{base}", 0) + offset) & (2**64 - 1)
            text += f" mem 0x{address:016x}"
            if data:
                value = before.get(f"{data[0]}{data[1]}", 0) & ((1 << 8 * size) - 1)
                text += f" 0x{value:0{2 * size}x}"
        lines.append(text)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("program", help="assembly source")
    parser.add_argument("--out", default="build/cosim", help="folder for the binary and logs")
    parser.add_argument("--expect", help="commit log to compare with, line by line")
    args = parser.parse_args()

    # Check the tools
    for tool in (GCC, QEMU):
        if shutil.which(tool) is None:
            fail(f"{tool} is not on PATH (Debian packages gcc-riscv64-unknown-elf and qemu-user)")
    if not os.path.exists(args.program):
        fail(f"{args.program} not found")
    os.makedirs(args.out, exist_ok=True)
    name = os.path.splitext(os.path.basename(args.program))[0]
    elf = os.path.join(args.out, name + ".elf")
    qemu_log = os.path.join(args.out, name + ".qemu")
    commits = os.path.join(args.out, name + ".commits")
    minimum = 1
    with open(args.program) as handle:
        found = re.search(r"cosim-min-retired:\s*(\d+)", handle.read())
        if found:
            minimum = int(found.group(1))

    # Build and run the program
    print(f"cosim_log: building {args.program}", flush=True)
    result = subprocess.run([GCC] + CFLAGS + ["-o", elf, args.program], capture_output=True,
                            text=True)
    if result.returncode != 0:
        fail(f"{GCC} failed:\n{result.stderr}")
    print(f"cosim_log: running {QEMU} with a register dump before each instruction", flush=True)
    if os.path.exists(qemu_log):
        os.remove(qemu_log)
    try:
        result = subprocess.run([QEMU, "-one-insn-per-tb", "-d", "in_asm,cpu,fpu,nochain",
                                 "-D", qemu_log, elf], capture_output=True, text=True, timeout=120)
    except subprocess.TimeoutExpired:
        fail(f"{QEMU} did not finish in 120 s")
    if result.returncode != 0:
        fail(f"{name} exited with code {result.returncode} under {QEMU}")

    # Convert and check the length
    code, states = read_qemu_log(qemu_log)
    lines = convert(code, states)
    if len(lines) < minimum:
        fail(f"{len(lines)} instructions retired, the program states at least {minimum}")
    version = subprocess.run([QEMU, "--version"], capture_output=True, text=True).stdout
    with open(commits, "w") as handle:
        handle.write(f"# program {args.program}\n")
        handle.write(f"# simulator {version.splitlines()[0] if version else QEMU}\n")
        handle.write(f"# min-retired {minimum}\n")
        handle.write("\n".join(lines) + "\n")
    print(f"cosim_log: {len(lines)} instructions in {commits}", flush=True)

    # Compare with a commit log written by hand
    if args.expect:
        with open(args.expect) as handle:
            expected = [line.rstrip() for line in handle
                        if line.strip() and not line.startswith("#")]
        bad = 0
        for index in range(max(len(expected), len(lines))):
            want = expected[index] if index < len(expected) else "(nothing)"
            got = lines[index] if index < len(lines) else "(nothing)"
            if want != got:
                bad += 1
                if bad <= 10:
                    print(f"cosim_log: line {index + 1}\n  expected {want}\n  got      {got}")
        if bad:
            fail(f"{bad} of {len(expected)} lines differ from {args.expect}")
        print(f"cosim_log: all {len(expected)} lines match {args.expect}", flush=True)


if __name__ == "__main__":
    main()
