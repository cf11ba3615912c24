#!/usr/bin/env python3
"""Line, branch and cover point figures from Verilator's merged coverage file."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

KEY_SEP = "\x01"
VALUE_SEP = "\x02"
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: error: {message}", file=sys.stderr)
    sys.exit(1)


def runs(entries):
    """Every run, given as TEST:SIMULATOR:FOLDER, must have left its data."""
    files = []
    problems = []
    for spec in entries:
        test, _, folder = spec.split(":", 2)
        if not os.path.exists(os.path.join(folder, "rc")):
            problems.append(f"{test}: no Verilator run in {folder}, run make test first")
            continue
        data = os.path.join(folder, "coverage.dat")
        if not os.path.exists(data) or os.path.getsize(data) == 0:
            with open(os.path.join(folder, "rc")) as handle:
                status = handle.read().strip()
            problems.append(f"{test}: the run in {folder} (exit {status}) left no coverage.dat")
            continue
        # the merge passes over lines it cannot read, so they are refused here
        with open(data, encoding="utf-8", errors="replace") as handle:
            bad = next((number for number, text in enumerate(handle, 1)
                        if text.strip() and not text.startswith("#") and not RECORD.match(text.rstrip("\n"))), None)
        if bad:
            problems.append(f"{test}: {data}:{bad}: line not understood")
            continue
        files.append(data)
    return files, problems


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split(KEY_SEP):
                if not item:
                    continue
                key, _, value = item.partition(VALUE_SEP)
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def expand_lines(spec, first):
    lines = set()
    for part in (spec or "").split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def unit_of(path):
    parts = path.split("/")
    if len(parts) > 2:
        return parts[1]
    return os.path.splitext(parts[-1])[0]


def normal(text):
    return " ".join(text.split())


class Sources:
    def __init__(self):
        self.files = {}

    def line(self, path, number):
        if path not in self.files:
            try:
                with open(path, encoding="utf-8", errors="replace") as handle:
                    self.files[path] = handle.read().splitlines()
            except OSError:
                fail(f"source {path} of a coverage point cannot be read")
        text = self.files[path]
        return normal(text[number - 1]) if 0 < number <= len(text) else ""

    def context(self, path, number):
        """The line with the nearest line above it that is not blank, for lines that repeat."""
        above = number - 1
        while above > 0 and not self.line(path, above):
            above -= 1
        return f"{self.line(path, above)} >> {self.line(path, number)}"


def read_exclusions(path):
    """Entries of four fields separated by ' | ': file, kind, source text, reason."""
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            # the source text may hold " | " itself, so the reason is split off the end
            head = text.rstrip("\n").split(" | ", 2)
            fields = head[:2] + head[2].rsplit(" | ", 1) if len(head) == 3 else head
            fields = [field.strip() for field in fields]
            if len(fields) != 4 or not all(fields):
                fail(f"{path}:{number}: an exclusion needs a file, a kind, the source text and a reason")
            source, kind, code, reason = fields
            if kind not in ("line", "branch", "branch if", "branch elsif", "branch else",
                            "branch cond_then", "branch cond_else", "branch case"):
                fail(f"{path}:{number}: unknown kind {kind}")
            entries.append({"file": source, "kind": kind, "text": normal(code), "reason": reason,
                            "where": f"{path}:{number}", "hits": 0})
    return entries


def excluded(entries, source, kind, arm, text, context):
    """A line entry takes line points, a branch entry the arms; a case arm is both."""
    for entry in entries:
        if entry["file"] != source or entry["text"] not in (text, context):
            continue
        if entry["kind"] == "line" and kind == "line":
            return entry
        if entry["kind"] == "branch" and (kind == "branch" or arm == "case"):
            return entry
        if entry["kind"] == f"branch {arm}" and (kind == "branch" or arm == "case"):
            return entry
    return None


def read_minimums(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 2 or not fields[1].isdigit() or int(fields[1]) < 1:
                fail(f"{path}:{number}: a cover point needs a name and a minimum of 1 or more")
            rules.append({"pattern": fields[0], "minimum": int(fields[1]), "used": 0,
                          "where": f"{path}:{number}"})
    return rules


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    inputs = sub.add_parser("inputs")
    inputs.add_argument("runs", nargs="*")
    report = sub.add_parser("report")
    report.add_argument("merged")
    report.add_argument("--exclusions", required=True)
    report.add_argument("--cover-points", required=True)
    report.add_argument("--line-target", type=float, required=True)
    report.add_argument("--branch-target", type=float, required=True)
    report.add_argument("--root", default="rtl/")
    report.add_argument("--holes", required=True)
    args = parser.parse_args()

    if args.command == "inputs":
        if not args.runs:
            fail("no Verilator run is declared")
        files, problems = runs(args.runs)
        for problem in problems:
            print(f"coverage: {problem}", file=sys.stderr)
        if problems:
            sys.exit(1)
        print("\n".join(files))
        return

    points = read_points(args.merged)
    entries = read_exclusions(args.exclusions)
    rules = read_minimums(args.cover_points)
    sources = Sources()

    # lines and branch arms of the shipped RTL, summed over both builds and every test
    line_hits = defaultdict(int)
    line_excluded = {}
    branch_hits = defaultdict(int)
    branch_excluded = {}
    bins = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            bins[fields.get("h", "")] += count
            continue
        if kind not in ("line", "branch"):
            continue
        source = fields.get("f", "")
        if not source.startswith(args.root):
            continue
        first = int(fields.get("l", "0"))
        text = sources.line(source, first)
        arm = fields.get("o", "")
        # Verilator gives a case arm as a line point, so it counts as a line and a branch
        is_branch = kind == "branch" or arm == "case"
        entry = excluded(entries, source, kind, arm, text, sources.context(source, first))
        # the statements of an if arm belong to its branch point alone, so every point
        # gives its lines
        if kind == "line" or fields.get("S"):
            for number in expand_lines(fields.get("S"), first):
                line_hits[(source, number)] += count
                if entry:
                    line_excluded[(source, number)] = entry
        if is_branch:
            key = (source, first, fields.get("n", ""), arm)
            branch_hits[key] += count
            if entry:
                branch_excluded[key] = entry
        if entry:
            entry["hits"] += 1

    if not line_hits or not branch_hits:
        fail(f"{args.merged} holds no line or branch point under {args.root}")

    totals = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    holes = []
    for (source, number), count in sorted(line_hits.items()):
        figures = totals[unit_of(source)]
        if (source, number) in line_excluded:
            figures[4] += 1
            continue
        figures[1] += 1
        if count:
            figures[0] += 1
        else:
            holes.append(f"line    {source}:{number}: {sources.line(source, number)}")
    for (source, number, column, arm), count in sorted(branch_hits.items(),
                                                       key=lambda item: (item[0][0], item[0][1], item[0][3])):
        figures = totals[unit_of(source)]
        if (source, number, column, arm) in branch_excluded:
            figures[5] += 1
            continue
        figures[3] += 1
        if count:
            figures[2] += 1
        else:
            holes.append(f"branch  {source}:{number} ({arm}): {sources.line(source, number)}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<14} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    whole = [0, 0, 0, 0, 0, 0]
    for unit in sorted(totals):
        figures = totals[unit]
        whole = [a + b for a, b in zip(whole, figures)]
        print(f"{unit:<14} {figures[0]:>7}/{figures[1]:<7} {percent(figures[0], figures[1]):>6.1f}"
              f" {figures[2]:>7}/{figures[3]:<7} {percent(figures[2], figures[3]):>6.1f}"
              f" {figures[4] + figures[5]:>9}")
    line_percent = percent(whole[0], whole[1])
    branch_percent = percent(whole[2], whole[3])
    print(f"{'whole':<14} {whole[0]:>7}/{whole[1]:<7} {line_percent:>6.1f}"
          f" {whole[2]:>7}/{whole[3]:<7} {branch_percent:>6.1f} {whole[4] + whole[5]:>9}")

    by_unit = defaultdict(int)
    for entry in entries:
        by_unit[unit_of(entry["file"])] += 1
    print("exclusions by unit: " + ", ".join(f"{unit} {count}" for unit, count in sorted(by_unit.items())))

    with open(args.holes, "w", encoding="utf-8") as handle:
        handle.write("\n".join(holes) + ("\n" if holes else ""))

    # cover points: every bin needs a minimum, and every minimum a bin
    problems = []
    reached = 0
    short = []
    for name in sorted(bins):
        rule = next((rule for rule in rules if fnmatch.fnmatchcase(name, rule["pattern"])), None)
        if rule is None:
            problems.append(f"cover point {name} has no minimum in {args.cover_points}")
            continue
        rule["used"] += 1
        if bins[name] >= rule["minimum"]:
            reached += 1
        else:
            short.append(f"{name} {bins[name]} of {rule['minimum']}")
    for rule in rules:
        if not rule["used"]:
            problems.append(f"{rule['where']}: {rule['pattern']} names no cover point in the data")
    for entry in entries:
        if not entry["hits"]:
            problems.append(f"{entry['where']}: the exclusion matches no coverage point")
    print(f"cover points reached: {reached} of {len(bins)}")
    for item in short:
        print(f"cover point short: {item}")

    verdict = []
    if line_percent < args.line_target:
        verdict.append(f"lines {line_percent:.1f} % below {args.line_target:g} %")
    if branch_percent < args.branch_target:
        verdict.append(f"branches {branch_percent:.1f} % below {args.branch_target:g} %")
    if short:
        verdict.append(f"{len(short)} cover points short of their minimum")
    for problem in problems:
        print(f"coverage: {problem}", file=sys.stderr)
    if problems:
        verdict.append(f"{len(problems)} errors")
    print(f"coverage: lines {line_percent:.1f} %, branches {branch_percent:.1f} %, "
          f"cover points {reached} of {len(bins)}, {len(holes)} holes listed in {args.holes}")
    if verdict:
        print("coverage: failed: " + ", ".join(verdict))
        sys.exit(1)
    print("coverage: passed")


if __name__ == "__main__":
    main()
