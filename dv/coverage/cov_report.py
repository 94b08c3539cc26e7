import argparse
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict

GOAL = 90.0
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
JOB_LINE = r"cycles from push to interrupt, status (0x[0-9a-fA-F]+)"


class Point:
    __slots__ = ("path", "line", "column", "kind", "comment", "lines", "count")

    def __init__(self, path, line, column, kind, comment, lines):
        self.path, self.line, self.column = path, line, column
        self.kind, self.comment, self.lines = kind, comment, lines
        self.count = 0

    @property
    def is_branch(self):
        return self.comment in BRANCH_COMMENTS


def fail(message):
    print(f"coverage: ERROR {message}")
    sys.exit(1)


# an implied else has no statements, so it holds no line
def parse_span(text):
    if not text:
        return []
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


# one point per source location, summed over instances and runs
def read_points(dat, root):
    points = {}
    with open(dat, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            if raw.startswith("#") or not raw.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", raw)
            if not match:
                fail(f"{dat}:{number}: unparsed line")
            fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if "\x02" in f)
            try:
                path = os.path.relpath(os.path.normpath(fields["f"]), root)
                line = int(fields["l"])
                kind = fields["t"]
            except (KeyError, ValueError):
                fail(f"{dat}:{number}: point without file, line or type")
            if kind not in ("line", "branch"):
                fail(f"{dat}:{number}: unexpected point type {kind}")
            key = (path, line, int(fields.get("n", 0)), kind, fields.get("o", ""))
            point = points.get(key)
            if point is None:
                point = points[key] = Point(*key, parse_span(fields.get("S")))
            point.count += int(match.group(2))
    return list(points.values())


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [p.strip() for p in text.split("|")]
            if len(parts) != 3 or not parts[2]:
                fail(f"{path}:{number}: expected 'file glob | selector | reason'")
            glob, selector, reason = parts
            if selector == "*":
                kind, value = "file", None
            elif selector.startswith("function "):
                kind, value = "function", selector.split(None, 1)[1]
            elif len(selector) > 2 and selector[0] == selector[-1] == '"':
                kind, value = "text", selector[1:-1]
            else:
                fail(f"{path}:{number}: selector must be *, function NAME or a quoted source text")
            rules.append({"glob": glob, "kind": kind, "value": value, "selector": selector,
                          "reason": reason, "where": f"{path}:{number}", "points": 0})
    return rules


def source_lines(root, path, cache={}):
    if path not in cache:
        with open(os.path.join(root, path), encoding="utf-8", errors="replace") as handle:
            cache[path] = handle.read().splitlines()
    return cache[path]


# line ranges of the functions of a file, by name
def functions(root, path, cache={}):
    if path not in cache:
        spans, name, first = {}, None, 0
        for number, line in enumerate(source_lines(root, path), 1):
            match = re.match(r"\s*function\b.*?(\w+)\s*;", line)
            if match and name is None:
                name, first = match.group(1), number
            elif re.match(r"\s*endfunction\b", line) and name is not None:
                spans[name] = (first, number)
                name = None
        cache[path] = spans
    return cache[path]


# a text selector takes the points whose first line holds the text, a function selector the
# points inside the functions whose names match
def excluded(point, rules, root):
    for rule in rules:
        if not fnmatch.fnmatch(point.path, rule["glob"]):
            continue
        if rule["kind"] == "file":
            return rule
        if rule["kind"] == "function":
            for name, (first, last) in functions(root, point.path).items():
                if fnmatch.fnmatch(name, rule["value"]) and first <= point.line <= last:
                    return rule
            continue
        text = source_lines(root, point.path)
        if 0 < point.line <= len(text) and rule["value"] in text[point.line - 1]:
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else None


def figure(hit, total):
    value = percent(hit, total)
    return "n/a" if value is None else f"{value:5.1f}% ({hit}/{total})"


def tally(points):
    line_counts = defaultdict(int)
    for point in points:
        for line in point.lines:
            key = (point.path, line)
            line_counts[key] = max(line_counts[key], point.count)
    branches = [p for p in points if p.is_branch]
    return {
        "lines": len(line_counts),
        "lines_hit": sum(1 for c in line_counts.values() if c),
        "branches": len(branches),
        "branches_hit": sum(1 for p in branches if p.count),
    }


# a run counts only when every test passed and it left its data
def check_runs(runs, out):
    problems, good = [], []
    for run in runs:
        results = os.path.join(out, run, "results.xml")
        dat = os.path.join(out, run, "coverage.dat")
        try:
            cases = list(ET.parse(results).getroot().iter("testcase"))
        except (OSError, ET.ParseError) as err:
            problems.append(f"{run}: no results ({err})")
            print(f"run {run:44s} no results")
            continue
        bad = [c.get("name") for c in cases
               if c.find("failure") is not None or c.find("error") is not None or c.find("skipped") is not None]
        if not cases:
            problems.append(f"{run}: no test ran")
        for name in bad:
            problems.append(f"{run}: {name} failed or was skipped")
        has_data = os.path.isfile(dat) and os.path.getsize(dat) > 0
        if not has_data:
            problems.append(f"{run}: no coverage.dat")
        counted = bool(cases) and not bad and has_data
        if counted:
            good.append(run)
        note = "" if counted else ", left out of the figures"
        print(f"run {run:44s} {len(cases) - len(bad)}/{len(cases)} tests passed{note}")
    return problems, good


# Verilator records the size and time of every source it read, so a source edited while the runs
# were going shows up as two versions, or as a file that differs from what the runs read
def source_versions(runs, out, root, shared_build):
    seen = defaultdict(set)
    for run in runs:
        stamps = os.path.join(out, run, "sim_build", "Vtop__verFiles.dat")
        if not os.path.isfile(stamps):
            stamps = os.path.join(out, shared_build, "sim_build", "Vtop__verFiles.dat")
        if not os.path.isfile(stamps):
            return [f"{run}: no record of the sources it read"]
        with open(stamps, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                fields = shlex.split(line) if line.startswith("S ") else []
                if len(fields) == 9:
                    path = os.path.relpath(os.path.normpath(fields[8]), root)
                    if path.startswith("rtl/"):
                        seen[path].add((int(fields[1]), int(fields[5])))
    problems = []
    for path, versions in sorted(seen.items()):
        if len(versions) > 1:
            problems.append(f"{path} was read in {len(versions)} versions by the runs")
            continue
        try:
            stat = os.stat(os.path.join(root, path))
        except OSError:
            problems.append(f"{path} was removed after the runs")
            continue
        if (stat.st_size, int(stat.st_mtime)) not in versions:
            problems.append(f"{path} changed after the runs read it")
    return problems


def job_statuses(runs, out, pattern):
    job_line = re.compile(pattern)
    statuses = []
    for run in runs:
        log = os.path.join(out, run, "sim.log")
        if os.path.isfile(log):
            with open(log, encoding="utf-8", errors="replace") as handle:
                statuses += [int(m.group(1), 16) for m in job_line.finditer(handle.read())]
    return statuses


def passed_tests(runs, out):
    names = set()
    for run in runs:
        try:
            root = ET.parse(os.path.join(out, run, "results.xml")).getroot()
        except (OSError, ET.ParseError):
            continue
        for case in root.iter("testcase"):
            if case.find("failure") is None and case.find("error") is None and case.find("skipped") is None:
                names.add(f"{run}:{case.get('name')}")
    return names


# cover point kinds: rtl FILE "TEXT" (the innermost point holding that line was hit), status MASK VALUE
# (a completion status seen in a run log), test RUN:NAME (that test passed)
def cover_points(path, root, points, statuses, passed):
    by_line = defaultdict(list)
    for point in points:
        for line in point.lines:
            by_line[(point.path, line)].append(point)
    results = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            name, _, spec = text.partition(" ")
            words = shlex.split(spec)
            where = f"{path}:{number}"
            if not words:
                fail(f"{where}: cover point {name} has no definition")
            kind = words[0]
            if kind == "rtl" and len(words) == 3:
                file, needle = words[1], words[2]
                try:
                    lines = source_lines(root, file)
                except OSError:
                    fail(f"{where}: {file} not found")
                found = [i + 1 for i, line in enumerate(lines) if needle in line]
                if len(found) != 1:
                    fail(f"{where}: '{needle}' occurs {len(found)} times in {file}, needs exactly one")
                # the innermost point holding the line
                candidates = by_line.get((file, found[0]), [])
                if candidates:
                    narrowest = min(len(p.lines) for p in candidates)
                    hits = max(p.count for p in candidates if len(p.lines) == narrowest)
                else:
                    hits = None
                results.append((name, hits, f"{file}:{found[0]}"))
            elif kind == "status" and len(words) == 3:
                mask, value = int(words[1], 0), int(words[2], 0)
                hits = sum(1 for s in statuses if s & mask == value)
                results.append((name, hits, f"status & {mask:#x} == {value:#x}"))
            elif kind == "test" and len(words) == 2:
                results.append((name, int(words[1] in passed), words[1]))
            else:
                fail(f"{where}: cannot read cover point {name}")
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--top-runs", default="")
    parser.add_argument("--worst", type=int, default=12)
    parser.add_argument("--only", default="rtl/", help="count only the sources under this path")
    parser.add_argument("--unit-depth", type=int, default=1,
                        help="the folder level of a source path that names its unit")
    parser.add_argument("--name", default="", help="suffix of the merged data and annotation")
    parser.add_argument("--shared-build", default="top-small-build",
                        help="the folder of the model that the top-level runs share")
    parser.add_argument("--job-line", default=JOB_LINE,
                        help="pattern of a top-level log line whose group 1 is a status word")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    runs = args.runs.split()

    problems, good = check_runs(runs, args.out)
    problems += source_versions(good, args.out, root, args.shared_build)
    dats = [os.path.join(args.out, r, "coverage.dat") for r in good]
    if not dats:
        fail("no run passed with coverage data")

    # merge
    suffix = f"-{args.name}" if args.name else ""
    merged = os.path.join(args.out, f"merged{suffix}.dat")
    done = subprocess.run(["verilator_coverage", "--write", merged] + dats, capture_output=True, text=True)
    if done.returncode != 0 or not os.path.isfile(merged):
        fail(f"verilator_coverage --write exited {done.returncode}: {done.stderr.strip()}")

    points = read_points(merged, root)
    rtl = [p for p in points if p.path.startswith(args.only)]
    if not rtl:
        fail(f"the merged data holds no point of {args.only}")
    rules = read_exclusions(args.exclusions)
    kept, dropped = [], []
    for point in rtl:
        rule = excluded(point, rules, root)
        if rule:
            rule["points"] += 1
            dropped.append(point)
        else:
            kept.append(point)

    stale = [r for r in rules if r["points"] == 0]
    for rule in stale:
        problems.append(f"exclusion {rule['where']} matches no point")

    # annotated sources of the kept files, for reading the misses
    annotate = os.path.join(args.out, f"annotated{suffix}")
    done = subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                          capture_output=True, text=True)
    if done.returncode != 0:
        problems.append(f"verilator_coverage --annotate exited {done.returncode}")

    # figures
    print()
    print(f"{'file':44s} {'lines':>20s} {'branches':>20s}")
    units = defaultdict(list)
    for point in kept:
        units[point.path.split("/")[args.unit_depth]].append(point)
    by_file = defaultdict(list)
    for point in kept:
        by_file[point.path].append(point)
    for path in sorted(by_file):
        t = tally(by_file[path])
        print(f"{path:44s} {figure(t['lines_hit'], t['lines']):>20s} {figure(t['branches_hit'], t['branches']):>20s}")
    print()
    print(f"{'unit':12s} {'lines':>20s} {'branches':>20s}")
    misses = []
    for unit in sorted(units):
        t = tally(units[unit])
        line_pc, branch_pc = percent(t["lines_hit"], t["lines"]), percent(t["branches_hit"], t["branches"])
        flags = []
        if line_pc is not None and line_pc < GOAL:
            flags.append("lines")
        if branch_pc is not None and branch_pc < GOAL:
            flags.append("branches")
        mark = "MISS " + ", ".join(flags) if flags else "met"
        print(f"{unit:12s} {figure(t['lines_hit'], t['lines']):>20s} {figure(t['branches_hit'], t['branches']):>20s}  {mark}")
    total = tally(kept)
    line_pc = percent(total["lines_hit"], total["lines"])
    branch_pc = percent(total["branches_hit"], total["branches"])
    if line_pc is None or branch_pc is None:
        fail("the total line or branch figure cannot be computed")
    print(f"{'total':12s} {figure(total['lines_hit'], total['lines']):>20s} "
          f"{figure(total['branches_hit'], total['branches']):>20s}")
    for label, value in (("line", line_pc), ("branch", branch_pc)):
        if value < GOAL:
            misses.append(f"{label} coverage {value:.1f}% is below {GOAL:.0f}%")

    # exclusions
    print()
    print(f"excluded {len(dropped)} points of {args.only} by {len(rules)} rules:")
    for rule in rules:
        selector = "whole file" if rule["kind"] == "file" else rule["selector"]
        print(f"  {rule['glob']} {selector}: {rule['points']} points, {rule['reason']}")

    # worst lines
    print()
    print("largest unhit branch and line groups:")
    unhit = sorted((p for p in kept if p.count == 0), key=lambda p: (-len(p.lines), p.path, p.line))
    for point in unhit[:args.worst]:
        print(f"  {point.path}:{point.line} {point.comment} ({len(point.lines)} lines)")

    # cover points
    statuses = job_statuses([r for r in args.top_runs.split() if r in good], args.out, args.job_line)
    passed = passed_tests(good, args.out)
    print()
    print(f"cover points ({len(statuses)} completions read from the top-level logs):")
    unhit_points = []
    for name, hits, where in cover_points(args.cover_points, root, kept + dropped, statuses, passed):
        if hits is None:
            print(f"  {name:24s} NO DATA            {where}")
            problems.append(f"cover point {name}: no coverage point on {where} in the counted runs")
            continue
        state = "hit" if hits else "MISS"
        print(f"  {name:24s} {state:4s} {hits:>12d}  {where}")
        if not hits:
            unhit_points.append(name)
    if unhit_points:
        misses.append(f"{len(unhit_points)} cover point(s) not hit: {' '.join(unhit_points)}")

    print()
    for problem in problems:
        print(f"coverage: ERROR {problem}")
    for miss in misses:
        print(f"coverage: MISS {miss}")
    if problems:
        return 1
    if not misses:
        print(f"coverage: goal of {GOAL:.0f}% met, every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
