#!/usr/bin/env python3
# usage: coverage_report.py BUILD FILE_LIST EXCLUSIONS
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
COVER_FILE = "dv/tb/tb_coverage.sv"

# unit of a file, by the first pattern that matches its module name
UNITS = [
    ("packages", r"qs_\w*pkg"),
    ("host port", r"qs_host_\w+"),
    ("read return", r"qs_read_return"),
    ("qos and admission", r"qs_qos_\w+"),
    ("ras manager", r"qs_ras\w*"),
    ("registers", r"qs_regs"),
    ("command queue", r"qs_cmd_queue"),
    ("scheduler", r"qs_scheduler|qs_sch_\w+"),
    ("issue loop", r"qs_issue_loop|qs_il_\w+"),
    ("timing engine", r"qs_timing_engine|qs_te_\w+"),
    ("refresh and row hammer", r"qs_refresh_rh|qs_rh_\w+"),
    ("init and power", r"qs_init_power|qs_ip_\w+"),
    ("phy interface", r"qs_phy_if"),
    ("ecc", r"qs_ecc\w*"),
    ("common", r"qs_fifo|qs_ram_1r1w|qs_reset_sync|qs_rr_arb"),
    ("top and subchannel", r"qs_ddrc|qs_subchannel"),
]


def unit_of(name):
    module = os.path.splitext(os.path.basename(name))[0]
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, module):
            return unit
    fail(f"{name}: no unit for this file")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def parse(path):
    points = []
    with open(path) as data:
        lines = data.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path}: not a coverage data file")
    for number, text in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            fail(f"{path}:{number}: point without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    rules = []
    with open(path) as table:
        for number, text in enumerate(table, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match:
                fail(f"{path}:{number}: expected FILE:LINE[-LINE] REASON")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            rules.append([os.path.normpath(match.group(1)), first, last, match.group(4), 0])
    return rules


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def verdict(run):
    # the log beside a data file holds run_tests.sh's verdict for that run
    name = os.path.basename(run)[:-len(".dat")]
    folder = os.path.dirname(os.path.dirname(run))
    match = re.fullmatch(r"Vtb_top\.(.+)\.seed(\d+)", name)
    if match:
        log = os.path.join(folder, "logs", f"{match.group(1)}.{match.group(2)}.log.verdict")
    else:
        match = re.fullmatch(r"Vtb_\w+\.seed(\d+)", name)
        if not match:
            fail(f"{run}: data file name names no test and seed")
        log = os.path.join(folder, f"seed{match.group(1)}.log.verdict")
    if not os.path.exists(log):
        fail(f"{run}: no verdict {log}")
    with open(log) as text:
        return text.read().strip()


def count_points(runs, merged):
    subprocess.run(["verilator_coverage", "--write", merged] + runs, check=True)
    # one point per source position, summed over instances
    counts = defaultdict(int)
    for fields, count in parse(merged):
        name = os.path.normpath(fields["f"])
        if fields["t"] == "covergroup":
            label = fields.get("h", "")
        else:
            label = fields.get("o", "")
        key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], label)
        counts[key] += count
    return counts


def tally(counts, shipped, exclusions):
    per_file = {name: {"line": [0, 0], "branch": [0, 0]} for name in shipped}
    missed = defaultdict(list)
    cover_points = {}
    for rule in exclusions:
        rule[4] = 0
    for (name, line, column, kind, comment), count in sorted(counts.items()):
        if kind in ("user", "covergroup") and name == COVER_FILE:
            cover_points[(line, comment)] = count
            continue
        if name not in per_file or kind not in ("line", "branch"):
            continue
        rule = next((r for r in exclusions if r[0] == name and r[1] <= line <= r[2]), None)
        if rule:
            rule[4] += 1
            continue
        per_file[name][kind][1] += 1
        if count:
            per_file[name][kind][0] += 1
        else:
            missed[name].append(f"{line}:{kind}:{comment}")
    return per_file, missed, cover_points


def design_total(per_file):
    total = {"line": [0, 0], "branch": [0, 0]}
    for figures in per_file.values():
        for kind in total:
            total[kind][0] += figures[kind][0]
            total[kind][1] += figures[kind][1]
    return total


build, file_list, exclusion_path = sys.argv[1:4]

runs = sorted(glob.glob(f"{build}/unit/*/coverage/*.dat") + glob.glob(f"{build}/top/coverage/*.dat"))
if not runs:
    fail(f"no coverage data under {build}")
for run in runs:
    parse(run)
passing = [run for run in runs if verdict(run) == "pass"]
failing = [run for run in runs if run not in passing]
if not passing:
    fail(f"no passing run under {build}")
print(f"coverage: {len(passing)} passing runs judged, {len(failing)} failing runs reported beside them")
for run in failing:
    print(f"coverage: failing run, not judged: {run}")

with open(file_list) as listing:
    shipped = [os.path.normpath(re.sub(r"#.*", "", text).strip()) for text in listing]
shipped = [name for name in shipped if name != "."]
exclusions = read_exclusions(exclusion_path)

# the target is judged on passing runs only, so a known failure can add nothing to it
every_run = bool(failing)
if every_run:
    per_file_all, _, cover_points_all = tally(count_points(runs, os.path.join(build, "merged_all.dat")), shipped,
                                              exclusions)
per_file, missed, cover_points = tally(count_points(passing, os.path.join(build, "merged.dat")), shipped, exclusions)

status = 0
for rule in exclusions:
    if rule[4] == 0:
        print(f"coverage: exclusion {rule[0]}:{rule[1]} matches no point")
        status = 1

print(f"{'file':44} {'lines':>17} {'branches':>17}")
below = []
for name in shipped:
    figures = per_file[name]
    if figures["line"][1] + figures["branch"][1] == 0:
        # verilator counts procedural code only, so a file of continuous assignments has no points
        with open(name) as source:
            text = source.read()
        if not re.search(r"^\s*module\s", text, re.M):
            continue
        if re.search(r"\b(always|always_ff|always_comb|always_latch|initial|function|task)\b", text):
            print(f"coverage: {name} has no points, it was not built into any run")
            status = 1
        else:
            print(f"coverage: {name} has no procedural code, so no points")
        continue
    row = []
    for kind in ("line", "branch"):
        hit, points = figures[kind]
        row.append(f"{hit:5}/{points:<5} {percent(hit, points):5.1f}")
        if percent(hit, points) < TARGET:
            below.append(f"{name} {kind} {percent(hit, points):.1f}%")
    print(f"{name:44} {row[0]:>17} {row[1]:>17}")
per_unit = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
for name, figures in per_file.items():
    for kind in ("line", "branch"):
        per_unit[unit_of(name)][kind][0] += figures[kind][0]
        per_unit[unit_of(name)][kind][1] += figures[kind][1]
print(f"{'unit':44} {'lines':>17} {'branches':>17}")
for unit, _ in UNITS:
    figures = per_unit[unit]
    if figures["line"][1] + figures["branch"][1] == 0:
        continue
    row = [f"{figures[kind][0]:5}/{figures[kind][1]:<5} {percent(*figures[kind]):5.1f}" for kind in ("line", "branch")]
    print(f"{unit:44} {row[0]:>17} {row[1]:>17}")
    for kind in ("line", "branch"):
        print(f"METRIC coverage_{kind} unit {unit.replace(' ', '_')} {percent(*figures[kind]):.1f}")
total = design_total(per_file)
line_figure = percent(*total["line"])
branch_figure = percent(*total["branch"])
print(f"{'design':44} {total['line'][0]:5}/{total['line'][1]:<5} {line_figure:5.1f}"
      f" {total['branch'][0]:5}/{total['branch'][1]:<5} {branch_figure:5.1f}")
print(f"METRIC coverage_line design {line_figure:.1f} target {TARGET:.0f}")
print(f"METRIC coverage_branch design {branch_figure:.1f} target {TARGET:.0f}")
if every_run:
    total_all = design_total(per_file_all)
    print(f"METRIC coverage_line design_with_failing_runs {percent(*total_all['line']):.1f} (not judged)")
    print(f"METRIC coverage_branch design_with_failing_runs {percent(*total_all['branch']):.1f} (not judged)")
for entry in below:
    print(f"coverage: below {TARGET:.0f}%: {entry}")
if line_figure < TARGET or branch_figure < TARGET:
    print("coverage: design below target")
    status = 1

with open(os.path.join(build, "missed.txt"), "w") as report:
    for name in shipped:
        if missed[name]:
            report.write(f"{name} {' '.join(missed[name])}\n")

if not cover_points:
    print(f"coverage: no cover points from {COVER_FILE}")
    status = 1
never = [key for key, count in cover_points.items() if count == 0]
print(f"coverage: {len(cover_points) - len(never)} of {len(cover_points)} cover points hit by passing runs")
for line, comment in sorted(never):
    only_failing = every_run and cover_points_all.get((line, comment), 0) > 0
    note = " (hit only by failing runs)" if only_failing else ""
    print(f"coverage: cover point never hit: {COVER_FILE}:{line} {comment}{note}")
    status = 1

sys.exit(status)
