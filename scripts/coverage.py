#!/usr/bin/env python3
"""Coverage report of the RTL from the Verilator coverage files of make test."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
UNITS = ["alloc", "burst", "cal", "cfg", "est", "hint", "lib", "out", "pwr", "qwin", "rpt", "top"]
METRICS = ("lines", "branches")


class CoverageError(Exception):
    pass


def log(text):
    print("coverage: " + text, flush=True)


# Find every coverage file, one expectation at a time
def collect(patterns):
    files = []
    for pattern in patterns:
        found = sorted(glob.glob(pattern))
        if not found:
            raise CoverageError("no coverage file matches %s, so its run did not write one" % pattern)
        log("%d files for %s" % (len(found), pattern))
        files.extend(found)
    return files


# Merge the files with verilator_coverage
def merge(files, merged):
    command = ["verilator_coverage", "--write", merged] + files
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError("verilator_coverage failed: " + (result.stderr or result.stdout).strip())
    if not os.path.isfile(merged):
        raise CoverageError("verilator_coverage wrote no %s" % merged)


# Read the points of a coverage database
def parse(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CoverageError("%s:%d: line not understood: %s" % (path, number, text[:120]))
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                name, sep, value = item.partition("\x02")
                if not sep:
                    raise CoverageError("%s:%d: field without a value: %r" % (path, number, item))
                fields[name] = value
            for name in ("f", "l", "t", "page"):
                if name not in fields:
                    raise CoverageError("%s:%d: point without field %s" % (path, number, name))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def spans(text, line):
    """Source lines of a point from its S field, such as 7-8 or 7,9-10."""
    if not text:
        return [line]
    out = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise CoverageError("line span %r not understood" % text)
        out.extend(range(int(low), int(high or low) + 1))
    return out


def unit_of(path):
    parts = path.split("/")
    if len(parts) >= 3 and parts[0] == "rtl" and parts[1] in UNITS:
        return parts[1]
    return "packages"


# Read the exclusions: file pattern, line range, text pattern, reason
def read_table(path, columns):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            cells = text.rstrip("\n").split("\t")
            if len(cells) != columns or not all(cell.strip() for cell in cells):
                raise CoverageError("%s:%d: expected %d tab-separated cells" % (path, number, columns))
            rows.append([cell.strip() for cell in cells] + [number])
    return rows


class Exclusion:
    def __init__(self, row):
        self.files, self.lines, self.pattern, self.reason, self.row = row
        if self.lines == "*":
            self.low, self.high = 1, 1 << 30
        else:
            low, _, high = self.lines.partition("-")
            if not low.isdigit() or (high and not high.isdigit()):
                raise CoverageError("exclusion row %d: line range %r not understood" % (self.row, self.lines))
            self.low, self.high = int(low), int(high or low)
        self.regex = None if self.pattern == "*" else re.compile(self.pattern)
        self.lines_hit = 0
        self.branches_hit = 0

    def matches(self, path, line, source):
        if not fnmatch.fnmatch(path, self.files) or not self.low <= line <= self.high:
            return False
        if self.regex is None:
            return True
        text = source(path, line)
        return text is not None and self.regex.search(text) is not None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--expect", action="append", default=[], help="glob of files that one run writes")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--misses", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--holes", help="file for the uncovered lines, branches and cover points, one a line")
    args = parser.parse_args()

    files = collect(args.expect)
    log("merging %d files into %s" % (len(files), args.merged))
    merge(files, args.merged)
    points = parse(args.merged)
    log("%d points read from %s" % (len(points), args.merged))

    exclusions = [Exclusion(row) for row in read_table(args.exclusions, 4)]
    misses = {}
    for unit, metric, figure, reason, row in read_table(args.misses, 4):
        if metric not in METRICS:
            raise CoverageError("%s:%d: metric %r is neither lines nor branches" % (args.misses, row, metric))
        misses[(unit, metric)] = (figure, reason)

    sources = {}

    def source(path, line):
        if path not in sources:
            try:
                with open(path, encoding="utf-8") as handle:
                    sources[path] = handle.read().split("\n")
            except OSError:
                sources[path] = []
        lines = sources[path]
        return lines[line - 1] if 0 < line <= len(lines) else None

    # Fold the instances of each point, keeping the largest count of each source line
    line_count = {}
    branch_count = {}
    cover_count = defaultdict(int)
    cover_files = {}
    for point in points:
        path = os.path.relpath(point["f"]) if os.path.isabs(point["f"]) else os.path.normpath(point["f"])
        kind = point["t"]
        line = int(point["l"])
        if kind == "user":
            name = os.path.splitext(os.path.basename(path))[0] + "." + point.get("o", "?")
            cover_count[name] += point["count"]
            cover_files[name] = "%s:%s" % (path, line)
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        if kind == "branch":
            key = (path, line, point.get("n", ""), point.get("o", ""))
            branch_count[key] = max(branch_count.get(key, 0), point["count"])
        for number in spans(point.get("S", ""), line):
            key = (path, number)
            line_count[key] = max(line_count.get(key, 0), point["count"])
    if not line_count:
        raise CoverageError("no line or branch point of rtl/ was found, so the runs were built without coverage")

    # Take out the excluded points
    totals = defaultdict(lambda: {m: [0, 0] for m in METRICS})
    uncovered = defaultdict(list)
    excluded = {m: 0 for m in METRICS}

    def excluded_by(path, line):
        for exclusion in exclusions:
            if exclusion.matches(path, line, source):
                return exclusion
        return None

    for (path, line), count in line_count.items():
        exclusion = excluded_by(path, line)
        if exclusion:
            exclusion.lines_hit += 1
            excluded["lines"] += 1
            continue
        for unit in (unit_of(path), "rtl"):
            totals[unit]["lines"][0] += count > 0
            totals[unit]["lines"][1] += 1
        if count == 0:
            uncovered[unit_of(path)].append((path, line))
    untaken = defaultdict(list)
    for (path, line, column, arm), count in branch_count.items():
        exclusion = excluded_by(path, line)
        if exclusion:
            exclusion.branches_hit += 1
            excluded["branches"] += 1
            continue
        for unit in (unit_of(path), "rtl"):
            totals[unit]["branches"][0] += count > 0
            totals[unit]["branches"][1] += 1
        if count == 0:
            untaken[unit_of(path)].append((path, line, column, arm))

    # Print one table
    report = []
    failures = []
    missed = []
    report.append("%-10s %8s %8s %8s %9s %9s %9s  %s" % (
        "Unit", "Lines", "Hit", "Line %", "Branches", "Hit", "Branch %", "Result"))
    order = [u for u in UNITS + ["packages"] if u in totals] + ["rtl"]
    for unit in order:
        cells = []
        results = []
        for metric in METRICS:
            hit, total = totals[unit][metric]
            figure = 100.0 * hit / total if total else 100.0
            cells += [total, hit, figure]
            if figure >= TARGET:
                continue
            if (unit, metric) in misses:
                results.append("MISSED %s" % metric)
                missed.append("%s %s %.1f%%: %s" % (unit, metric, figure, misses[(unit, metric)][1]))
            else:
                results.append("FAIL %s" % metric)
                failures.append("%s %s %.1f%% is below %.0f%% and not in %s" % (
                    unit, metric, figure, TARGET, args.misses))
        report.append("%-10s %8d %8d %7.1f%% %9d %9d %8.1f%%  %s" % (
            tuple([unit] + cells + [", ".join(results) or "ok"])))
    report.append("")
    report.append("Exclusions (%s): %d rows, %d lines and %d branches excluded" % (
        args.exclusions, len(exclusions), excluded["lines"], excluded["branches"]))
    for exclusion in exclusions:
        report.append("  row %d %s %s: %d lines, %d branches, %s" % (
            exclusion.row, exclusion.files, exclusion.lines, exclusion.lines_hit, exclusion.branches_hit,
            exclusion.reason))
        if exclusion.lines_hit + exclusion.branches_hit == 0:
            failures.append("exclusion row %d (%s) matches no point" % (exclusion.row, exclusion.files))
    report.append("")
    report.append("Cover points: %d" % len(cover_count))
    for name in sorted(cover_count):
        count = cover_count[name]
        report.append("  %-55s %10d%s" % (name, count, "" if count else "  NOT HIT"))
        if count == 0:
            failures.append("cover point %s was not hit" % name)
    if not cover_count:
        failures.append("no cover point was found, so the runs were built without the cover binds")
    for line in missed:
        report.append("MISSED " + line)

    # List the uncovered lines and branches of each unit for the reader
    details = []
    holes = []
    for unit in sorted(uncovered):
        for path, line in sorted(uncovered[unit]):
            text = (source(path, line) or "").strip()
            details.append("%s:%d: %s" % (path, line, text))
            holes.append("%s\tline\t%s:%d\t%s\t0" % (unit, path, line, text))
    branch_details = []
    for unit in sorted(untaken):
        for path, line, column, arm in sorted(untaken[unit], key=lambda item: (item[0], item[1], int(item[2] or 0))):
            text = (source(path, line) or "").strip()
            branch_details.append("%s:%d: %s arm, column %s: %s" % (path, line, arm, column, text))
            holes.append("%s\tbranch %s\t%s:%d\t%s\t0" % (unit, arm, path, line, text))
    for name in sorted(cover_count):
        if cover_count[name] == 0:
            holes.append("%s\tcover point\t%s\t%s\t0" % (name.partition(".")[0], cover_files[name], name))

    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n\nUncovered lines\n" + "\n".join(details) +
                     "\n\nUntaken branches\n" + "\n".join(branch_details) + "\n")
    if args.holes:
        with open(args.holes, "w", encoding="utf-8") as handle:
            handle.write("# unit\tkind\tfile:line\ttext\tcount\n" + "\n".join(holes) + "\n")
        log("%d holes written to %s" % (len(holes), args.holes))
    for line in report:
        print(line)
    log("uncovered lines are listed in %s" % args.report)
    for failure in failures:
        print("coverage: FAIL " + failure)
    if failures:
        return 1
    log("passed, %d cover points hit, %d figures below target listed as missed" % (len(cover_count), len(missed)))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print("coverage: error: %s" % error, file=sys.stderr)
        sys.exit(1)
