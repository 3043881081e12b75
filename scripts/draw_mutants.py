#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Candidate lines are drawn once with shuf from the RTL of the listed units;
each drawn line gets the first operator of the fixed list that applies to it.
Rows already in the table are kept, so later draws only add rows. With --since,
only lines added or changed after that revision are candidates.
"""
import argparse
import os
import re
import subprocess
import sys

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r">=", ">"),
    ("le_to_lt", r"<=(?=[^=])", "<"),
    ("inc_to_dec", r"\+ 1'b1", "- 1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[a-z_(])", ""),
    ("drop_invert", r"~(?=[a-z_(])", ""),
    ("bitand_to_bitor", r"(?<![&|]) & (?![&])", " | "),
    ("bitor_to_bitand", r"(?<![&|]) \| (?![|])", " & "),
    ("xor_to_or", r" \^ ", " | "),
    ("plus_to_minus", r"(?<![+]) \+ (?![+])", " - "),
]

CONTROL_HINTS = re.compile(
    r"\b(if|else|case|valid|ready|state|grant|req|ack|full|empty|count|cnt|busy|idle|hold|drain|urgent|done|enable|en)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|typedef|`)|rst_n")


def changed_lines(path, revision):
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True, text=True,
                          check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(match.group(1))
        numbers.update(range(first, first + int(match.group(2) or 1)))
    return numbers


def candidates(files, revision):
    rows = []
    for path in files:
        with open(path) as handle:
            lines = handle.read().split("\n")
        wanted = changed_lines(path, revision) if revision else None
        for number, text in enumerate(lines, start=1):
            if SKIP.search(text) or not text.strip():
                continue
            if wanted is not None and number not in wanted:
                continue
            # lhs of a nonblocking assignment is not an operator site
            code = text.split("//")[0]
            for name, pattern, replacement in OPERATORS:
                match = None
                for found in re.finditer(pattern, code):
                    # a comparison sits inside parentheses; a nonblocking assignment does not
                    depth = code[:found.start()].count("(") - code[:found.start()].count(")")
                    if name != "le_to_lt" or depth > 0:
                        match = found
                        break
                if match:
                    new = code[:match.start()] + replacement + code[match.end():]
                    kind = "control" if CONTROL_HINTS.search(code) else "data"
                    rows.append((path, number, kind, code.rstrip(), new.rstrip(), name))
                    break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True, help="unit test that must catch the fault")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="quickstep")
    parser.add_argument("--since", help="draw only from lines changed after this git revision")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    # a row whose line has moved is still known by its text
    existing = set()
    existing_text = set()
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for line in handle:
                if line.startswith("id\t") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                existing.add((fields[1], int(fields[2])))
                existing_text.add((fields[1], fields[6]))
                next_id = max(next_id, int(fields[0]) + 1)

    pool = [row for row in candidates(args.files, args.since)
            if (row[0], row[1]) not in existing and (row[0], row[3].strip()) not in existing_text]
    control = [row for row in pool if row[2] == "control"]
    data = [row for row in pool if row[2] == "data"]
    want_control = (args.count + 1) // 2

    def draw(rows, count):
        if count <= 0 or not rows:
            return []
        listing = "\n".join(str(index) for index in range(len(rows))) + "\n"
        source = subprocess.run(["bash", "-c", f"yes {args.seed} | head -c 65536"], capture_output=True).stdout
        with open("/tmp/qs_mutant_seed", "wb") as handle:
            handle.write(source)
        picked = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/qs_mutant_seed"],
                                input=listing, capture_output=True, text=True, check=True).stdout.split()
        return [rows[int(index)] for index in picked]

    chosen = draw(control, want_control)
    chosen += draw(data, args.count - len(chosen))
    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write("id\tfile\tline\tclass\toperator\ttest\told\tnew\n")
        for path, number, kind, old, new, name in chosen:
            handle.write(f"{next_id}\t{path}\t{number}\t{kind}\t{name}\t{args.unit}\t{old.strip()}\t{new.strip()}\n")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
