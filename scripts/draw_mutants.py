#!/usr/bin/env python3
# Mutant line draw
#
# Lines are drawn with shuf, whose random source is a byte stream derived
# from the seed in dv/mutants/seed, so a draw can be repeated exactly. Half
# of the lines come from control logic. A later draw skips every line that
# is already in the table and only appends rows.

import argparse
import hashlib
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/table.tsv"
SEED_FILE = "dv/mutants/seed"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "waiver"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that make mutants applies",
    "# to a copy of rtl/ in build/mutants/<id>/, never to the product. The named",
    "# test must fail on the copy. A row leaves only if it does not build or its",
    "# line is gone, and later draws only add rows. At most two survivors are",
    "# waived, each with its reason in the waiver column.",
]

CONTROL = re.compile(r"valid|ready|_en\b|_en_|enable|state|ptr|pointer|head|tail|count|_cnt|"
                     r"stall|adv|take|full|empty|flush|restore|room|credit|free|busy|kill|"
                     r"grant|wake|avail|precise|commit|retire", re.IGNORECASE)
DECLARATION = re.compile(r"^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|"
                         r"localparam|typedef|import|module|endmodule|package|endpackage|"
                         r"function|endfunction|task|endtask|genvar|struct|enum|always_ff|"
                         r"always_comb|always_latch|begin|endcase|default|for|generate|"
                         r"endgenerate|initial|return|case|unique|priority)\b|^[`.(){}]")
# Case items and bare labels carry no operator worth mutating
SKIP = re.compile(r"^(end|begin|else|end\s+else|default|endcase)(\s+begin)?\s*$|"
                  r"^[\w']+\s*:\s*(begin)?$")
# Single-bit control signals, which an inverted condition can drive
FLAG = re.compile(r"valid|ready|_en\b|enable|stall|adv|take|full|empty|flush|kill|busy|avail|"
                  r"grant|wake|hit|match|fire|precise", re.IGNORECASE)

OPERATORS = ["flip_compare", "invert_condition", "off_by_one", "drop_enable",
             "swap_and_or", "stuck_at"]
FLIPS = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}


def split_assignment(text):
    """Return (lhs, operator, rhs) of an assignment line, or None."""
    match = re.match(r"^(assign\s+)?([\w\.\[\]:\s'+-]+?)\s*(<=|=)(?!=)\s*(.+);$", text)
    if not match or "==" in match.group(2):
        return None
    return match.group(1) or "", match.group(2), match.group(3), match.group(4)


def condition(text):
    match = re.match(r"^(end\s+)?(else\s+)?if\s*\((.*)\)\s*(begin)?$", text)
    return match


def mutate(text, operator, in_ff):
    """Apply one operator to a stripped line. Returns the new text or None."""
    parts = split_assignment(text)
    cond = condition(text)
    if parts:
        head = f"{parts[0]}{parts[1]} {parts[2]} "
        body = parts[3]
    elif cond:
        head = text[:text.index("(")]
        body = text[text.index("("):]
    else:
        return None
    tail = ";" if parts else ""

    if operator == "flip_compare":
        match = re.search(r"(==|!=|<=|>=|(?<![<>=!])<(?![<=])|(?<![<>=-])>(?![>=]))", body)
        if match:
            return head + body[:match.start()] + FLIPS[match.group(1)] + body[match.end():] + tail
    elif operator == "invert_condition":
        if cond and "rst_n" not in body:
            inner = cond.group(3)
            return text.replace(f"({inner})", f"(!({inner}))", 1)
        ternary = re.match(r"^([^?]*?)\s*\?\s*([^?]*)$", body)
        if parts and ternary and ternary.group(1).count("(") == ternary.group(1).count(")"):
            return head + f"!({ternary.group(1)}) ? {ternary.group(2)}" + tail
        if parts and FLAG.search(parts[1]) and "?" not in body and "'" not in body[:2]:
            return head + f"!({body})" + tail
    elif operator == "off_by_one":
        # skip widths of casts such as (ROB_W + 1)'(x), which change no value
        match = re.search(r"(\d+'[dDhH])([0-9a-fA-F]+)|(?<![\w'.])(\d+)(?![\w'.])(?!\s*\)\s*')",
                          body)
        if match and match.group(2):
            base = 16 if match.group(1)[-1] in "hH" else 10
            value = int(match.group(2), base) + 1
            number = match.group(1) + (format(value, "x") if base == 16 else str(value))
            return head + body[:match.start()] + number + body[match.end():] + tail
        if match and match.group(3):
            return head + body[:match.start()] + str(int(match.group(3)) + 1) + body[match.end():] + tail
    elif operator == "drop_enable":
        if cond and in_ff and "rst_n" not in body:
            inner = cond.group(3)
            return text.replace(f"({inner})", "(1'b1)", 1)
    elif operator == "swap_and_or":
        match = re.search(r"&&|\|\||(?<=[\w\)\]\s])&(?=[\s\w\(!~])|(?<=[\w\)\]\s])\|(?=[\s\w\(!~])",
                          body)
        if match:
            swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
            return head + body[:match.start()] + swap + body[match.end():] + tail
    elif operator == "stuck_at":
        if parts and CONTROL.search(parts[1]):
            value = "'1" if body.strip() in ("'0", "1'b0", "'b0", "0") else "'0"
            return head + value + tail
    return None


def candidates(path):
    """Yield (line number, stripped text, in_ff, control) for each logic line."""
    in_header = False
    in_ff = False
    previous = ";"
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, 1):
        text = raw.split("//")[0].strip()
        continued = previous.endswith((",", "(", "=", "&", "|", "?", "+", "-", "^", "{", "~", "!"))
        if text:
            previous = text
        if continued:
            continue  # the rest of a statement that began on an earlier line
        if re.match(r"^module\b", text):
            in_header = True
        if in_header:
            if text.endswith(");"):
                in_header = False
            continue
        if text.startswith("always_ff"):
            in_ff = True
        elif text.startswith(("always_comb", "assign", "always_latch")):
            in_ff = False
        if not text or text.startswith(("/*", "*")) or SKIP.match(text):
            continue
        if DECLARATION.match(text):
            continue
        if raw.split("//")[0].strip() != raw.strip():
            continue  # lines with trailing comments keep their text whole
        parts = split_assignment(text)
        cond = condition(text)
        if not parts and not cond:
            continue
        subject = parts[1] if parts else cond.group(3)
        yield number, text, in_ff, bool(CONTROL.search(subject))


def seeded_stream(seed, path, size=1 << 20):
    with open(path, "wb") as handle:
        block = 0
        while block * 32 < size:
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
            block += 1


def shuf(lines, count, source):
    if not lines or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.split("\n") if line]


def owner_test(path):
    """The unit test that builds this file, or a top-level test."""
    unit = os.path.splitext(os.path.basename(path))[0]
    if os.path.exists(f"dv/unit/{unit}/tb.f"):
        return f"dv/unit/{unit}"
    # prefer the most focused testbench that builds the file
    users = []
    if os.path.isdir("dv/unit"):
        for other in sorted(os.listdir("dv/unit")):
            filelist = f"dv/unit/{other}/tb.f"
            if os.path.exists(filelist):
                listed = open(filelist).read().split()
                if path in listed:
                    users.append((sum(item.startswith("rtl/spk_") for item in listed), other))
    if users:
        return f"dv/unit/{min(users)[1]}"
    return "top:redirect_storm" if unit == "spk_recover" else "top:rand_stream"


def changed_lines(path, commit):
    """Line numbers of path that were added or changed since commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", path], capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + length))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--since", help="draw only from lines changed since this commit")
    parser.add_argument("files", nargs="*", help="RTL files (default: the units in rtl/spk.f)")
    args = parser.parse_args()

    seed = open(SEED_FILE).read().split()[0]
    files = args.files or [line.strip() for line in open("rtl/spk.f")
                           if line.strip().endswith(".sv")
                           and not line.strip().endswith(("spk_pkg.sv", "spk_top.sv"))]
    missing = [path for path in files if not os.path.exists(path)]
    if missing:
        sys.exit(f"draw: missing RTL files: {' '.join(missing)}")

    # Keep the rows already drawn
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if line.strip() and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[1], row[3]) for row in rows}

    # Collect logic lines with at least one applicable operator
    pool = {"control": [], "other": []}
    faults = {}
    for path in files:
        recent = changed_lines(path, args.since) if args.since else None
        for number, text, in_ff, control in candidates(path):
            if (path, text) in taken or (recent is not None and number not in recent):
                continue
            digest = int(hashlib.sha256(f"{seed}:{path}:{number}".encode()).hexdigest(), 16)
            for step in range(len(OPERATORS)):
                operator = OPERATORS[(digest + step) % len(OPERATORS)]
                new = mutate(text, operator, in_ff)
                if new and new != text:
                    faults[f"{path}:{number}"] = (text, new, operator)
                    pool["control" if control else "other"].append(f"{path}:{number}")
                    break
    print(f"draw: seed {seed}, {len(files)} files, {len(pool['control'])} control and "
          f"{len(pool['other'])} other candidate lines")

    # Draw half from control logic and half from the rest
    os.makedirs("build/mutants", exist_ok=True)
    source = "build/mutants/random_source.bin"
    seeded_stream(f"{seed}:{len(rows)}", source)
    half = args.count // 2
    drawn = shuf(pool["control"], half, source)
    drawn += shuf(pool["other"], args.count - len(drawn), source)
    if len(drawn) < args.count:
        drawn += shuf([key for key in pool["control"] if key not in drawn],
                      args.count - len(drawn), source)

    # Append the new rows
    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])
    for key in drawn:
        path, number = key.rsplit(":", 1)
        old, new, operator = faults[key]
        rows.append([f"m{next_id:02d}", path, number, old, new, operator, owner_test(path), ""])
        print(f"draw: m{next_id:02d} {path}:{number} {operator}: {old}  ->  {new}")
        next_id += 1
    with open(TABLE, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw: {len(drawn)} rows added, {len(rows)} in {TABLE}")


if __name__ == "__main__":
    main()
