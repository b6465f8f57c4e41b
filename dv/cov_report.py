#!/usr/bin/env python3
"""Per-file line and branch table from the lcov file that verilator_coverage wrote."""

import argparse
import glob
import os
import re
import sys


def read_status(path):
    if not os.path.exists(path):
        return "missing"
    with open(path) as handle:
        text = handle.read().strip()
    return "ok" if text == "0" else text or "empty"


def run_results(build, units, tops, known, clear_tops=()):
    """One row per build, generator and simulation step, with its status.

    The run of a known failure has the status 'known' or 'known, passed'.
    """
    rows = []
    for unit in units:
        base = os.path.join(build, "unit", unit)
        rows.append(("unit " + unit, "build", read_status(os.path.join(base, "build.rc"))))
        if os.path.exists(os.path.join("dv", "unit", unit, "gen.py")):
            rows.append(("unit " + unit, "gen.py", read_status(os.path.join(base, "gen.rc"))))
        runs = sorted(name for name in os.listdir(base) if re.fullmatch(r"run_\d+\.rc", name)) \
            if os.path.isdir(base) else []
        if not runs:
            rows.append(("unit " + unit, "run", "missing"))
        for name in runs:
            seed = name[4:-3]
            rows.append(("unit " + unit, "seed " + seed, read_status(os.path.join(base, name))))
    if tops:
        rows.append(("top", "build", read_status(os.path.join(build, "top", "build.rc"))))
    if clear_tops:
        rows.append(("top, clear build", "build",
                     read_status(os.path.join(build, "top_clear", "build.rc"))))
    for test in list(tops) + list(clear_tops):
        base = os.path.join(build, "top", test)
        rows.append(("top " + test, "gen.py", read_status(os.path.join(base, "gen.rc"))))
        status = read_status(os.path.join(base, "run.rc"))
        if test in known and status not in ("missing", "skipped"):
            status = "known, passed" if status == "ok" else "known"
        rows.append(("top " + test, "run", status))
    return rows


def parse_info(path):
    """Line hits per source file from the DA records. Every record must parse."""
    files = {}
    current = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("TN:"):
                continue
            if line.startswith("SF:"):
                current = files.setdefault(line[3:], {})
            elif line == "end_of_record":
                current = None
            elif current is not None and line.startswith("DA:"):
                lineno, count = line[3:].split(",")[:2]
                current[int(lineno)] = current.get(int(lineno), 0) + int(count)
            elif current is not None and re.match(r"(BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):", line):
                continue
            else:
                sys.exit("cov_report: cannot parse %s line %d: %s" % (path, number, line))
    return files


def parse_points(path):
    """Branch points per source file and the cover points, from the merged data.

    A branch point is one outcome of an if or ?: as Verilator counts it. The
    instances of a module share a point, so it is hit when any instance hit it.
    The same holds for a cover point.
    """
    branches = {}
    covers = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("#"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", line)
            if not match:
                sys.exit("cov_report: cannot parse %s line %d" % (path, number))
            fields = dict(re.findall(r"\x01([^\x01\x02]+)\x02([^\x01]*)", match.group(1)))
            count = int(match.group(2))
            kind = fields.get("t")
            if kind == "branch":
                key = (int(fields["l"]), fields.get("n"), fields.get("o"))
                per_file = branches.setdefault(fields["f"], {})
                per_file[key] = per_file.get(key, 0) + count
            elif kind not in ("line", "toggle", "expr"):
                key = "%s:%s %s" % (fields.get("f", "?"), fields.get("l", "?"), fields.get("o", ""))
                entry = covers.setdefault(key.strip(), [0, []])
                entry[0] += count
                entry[1].append(fields.get("h", "?"))
    points = [("%s (%s)" % (key, ", ".join(sorted(set(places)))), count)
              for key, (count, places) in covers.items()]
    return branches, points


def ranges(numbers):
    spans = []
    for value in sorted(numbers):
        if spans and value == spans[-1][1] + 1:
            spans[-1][1] = value
        else:
            spans.append([value, value])
    return ",".join(str(a) if a == b else "%d-%d" % (a, b) for a, b in spans)


def exclusions(path):
    """Each coverage_off line of the waiver file with the comment above it."""
    rows = []
    reason = []
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("//"):
                reason.append(line[2:].strip())
            elif line.startswith("coverage_off"):
                rows.append((line, " ".join(reason)))
                reason = []
            else:
                reason = []
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--tops", default="")
    parser.add_argument("--clear-tops", default="", help="top-level tests of the clear build")
    parser.add_argument("--known", default="", help="top-level tests listed as known failures")
    args = parser.parse_args()
    known = args.known.split()
    failures = []

    # RUNS
    print("== runs")
    for name, step, status in run_results(args.build, args.units.split(), args.tops.split(),
                                          known, args.clear_tops.split()):
        if status == "known":
            verdict = "KNOWN FAIL (README, known issues), data left out of the merge"
        elif status == "known, passed":
            verdict = "PASS, listed as a known failure, data left out of the merge"
        else:
            verdict = "PASS" if status == "ok" else "FAIL (%s)" % status
            if status != "ok":
                failures.append("%s %s %s" % (name, step, status))
        print("%-24s %-10s %s" % (name, step, verdict))
    if not args.tops.split():
        print("top-level tests: none in this run, they join once rtl/bfh_top_enc.f exists")

    # EXCLUSIONS
    print("\n== exclusions")
    for rule, reason in exclusions(os.path.join("dv", "coverage_waivers.vlt")):
        print("%s\n  %s" % (rule, reason or "NO REASON GIVEN"))
        if not reason:
            failures.append("exclusion without a reason: " + rule)

    # LINE AND BRANCH COVERAGE
    merged = os.path.join(args.build, "merged")
    if not os.path.exists(os.path.join(merged, "coverage.info")):
        finish(failures + ["no merged coverage in " + merged])
    lines_of = parse_info(os.path.join(merged, "coverage.info"))
    branches_of, points = parse_points(os.path.join(merged, "coverage.dat"))
    names = sorted(name for name in set(lines_of) | set(branches_of) if name.startswith("rtl/"))
    if not names:
        finish(failures + ["no RTL file in the merged coverage"])
    print("\n== line and branch coverage of rtl/ (annotated sources in %s/annotate)" % args.build)
    print("%-36s %23s %23s" % ("file", "lines", "branches"))
    totals = [0, 0, 0, 0]
    holes = []
    for name in names:
        lines = lines_of.get(name, {})
        branches = branches_of.get(name, {})
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        totals = [totals[0] + line_hit, totals[1] + len(lines),
                  totals[2] + branch_hit, totals[3] + len(branches)]
        print("%-36s %7d / %5d %6.1f%% %7d / %5d %6.1f%%" % (
            name, line_hit, len(lines), percent(line_hit, len(lines)),
            branch_hit, len(branches), percent(branch_hit, len(branches))))
        missed = [lineno for lineno, count in lines.items() if not count]
        missed_branches = ["%d %s" % (key[0], key[2]) for key, count in sorted(branches.items())
                           if not count]
        if missed or missed_branches:
            holes.append((len(missed) + len(missed_branches), name, ranges(missed),
                          ", ".join(missed_branches)))
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print("%-36s %7d / %5d %6.1f%% %7d / %5d %6.1f%%" % (
        "total", totals[0], totals[1], line_total, totals[2], totals[3], branch_total))
    if line_total < args.line_min:
        failures.append("line coverage %.1f%% below %g%%" % (line_total, args.line_min))
    if branch_total < args.branch_min:
        failures.append("branch coverage %.1f%% below %g%%" % (branch_total, args.branch_min))

    print("\n== RTL files without a coverage point (wiring, packages, or not in any test)")
    sources = sorted(glob.glob("rtl/**/*.sv", recursive=True))
    for name in sources:
        if name not in names:
            print(name)

    print("\n== uncovered lines and branches, largest first")
    for _, name, missed, missed_branches in sorted(holes, reverse=True):
        print("%s\n  lines %s\n  branches %s" % (name, missed or "-", missed_branches or "-"))

    # COVER POINTS
    print("\n== cover points")
    for name, count in points:
        print("%8d %s" % (count, name))
    if not points:
        failures.append("no cover point in the testbenches")
    failures.extend("cover point never hit: " + name for name, count in points if not count)
    verdict = "PASS coverage lines %.1f%% branches %.1f%%" % (line_total, branch_total)
    if known:
        verdict += ", known failures left out of the merge: " + " ".join(known)
    finish(failures, verdict)


def finish(failures, verdict=""):
    print()
    for failure in failures:
        print("FAIL coverage: " + failure)
    if failures:
        sys.exit(1)
    print(verdict)


if __name__ == "__main__":
    main()
