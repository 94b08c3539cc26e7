#!/usr/bin/env python3
"""Plant the deliberate test bugs of planted.tsv, each in a copy of the tree, and see which
checker property fails first."""
import csv
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
OUT = os.path.join(ROOT, "build", "planted")
TIMEOUT = int(os.environ.get("PLANTED_TIMEOUT", "900"))

sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
from mutants import copy_tree  # noqa: E402

FAILURE = re.compile(r"^ERROR: (\S+?):(\d+): (.*)$")
SCOPE = re.compile(r"^\s+Time: (\d+)\s+Scope: (\S+)")


def edit_once(path, original, replacement):
    with open(path) as handle:
        text = handle.read()
    if text.count(original) != 1:
        raise RuntimeError(f"{path}: {text.count(original)} matches of the original text")
    with open(path, "w") as handle:
        handle.write(text.replace(original, replacement))


def prepare(row):
    tree = os.path.join(OUT, row["name"])
    copy_tree(tree)
    edit_once(os.path.join(tree, row["file"]), row["original"], row["mutant"])

    # the bind of another checker, dropped in this copy only
    if row["unbind"] != "-":
        listing, entry = row["unbind"].split(":")
        path = os.path.join(tree, listing)
        with open(path) as handle:
            lines = handle.read().split("\n")
        if lines.count(entry) != 1:
            raise RuntimeError(f"{listing}: no single line {entry}")
        lines.remove(entry)
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
    return tree


def failures(tree):
    """Failed assertions of every simulation in the copy, in the order they ran."""
    logs = []
    for folder, _, files in os.walk(os.path.join(tree, "build")):
        if "sim.log" in files:
            logs.append(os.path.join(folder, "sim.log"))
    logs.sort(key=os.path.getmtime)
    found = []
    for log in logs:
        with open(log, errors="replace") as handle:
            lines = handle.read().split("\n")
        for index, text in enumerate(lines[:-1]):
            error = FAILURE.match(text)
            scope = SCOPE.match(lines[index + 1])
            if error and scope:
                source = os.path.relpath(error.group(1), tree)
                name = scope.group(2).rsplit(".", 1)[-1]
                found.append({"name": name, "time": int(scope.group(1)),
                              "line": f"{source}:{error.group(2)}: {error.group(3)}",
                              "scope": scope.group(2)})
    return found


def simulate(tree, row):
    """Exit code of the row's make target and test in the tree, None on a time-out."""
    env = dict(os.environ)
    env.pop("COCOTB_TEST_FILTER", None)
    if row["test"] != "-":
        env["COCOTB_TEST_FILTER"] = row["test"]
    with open(os.path.join(tree, "planted.log"), "w") as handle:
        try:
            result = subprocess.run(["make", "-C", tree, row["target"]], stdout=handle,
                                    stderr=subprocess.STDOUT, env=env, timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def baseline(row):
    """The row's target and test on an unmodified copy, which must pass with no failed assertion."""
    name = "clean-" + re.sub(r"\W+", "_", f"{row['target']}-{row['test']}")
    tree = os.path.join(OUT, name)
    copy_tree(tree)
    code = simulate(tree, row)
    if code is None:
        return "TIMEOUT"
    found = failures(tree)
    if code != 0 or found:
        return f"FAILED (exit {code}, {len(found)} failed assertions, see {tree})"
    return "passed"


def run(row):
    tree = prepare(row)
    code = simulate(tree, row)
    if code is None:
        return "TIMEOUT", []
    found = failures(tree)
    if code == 0:
        return "PASSED", found
    names = [entry["name"] for entry in found]
    wanted = [] if row["also"] == "-" else row["also"].split(",")
    fired = names and names[0] == row["first"] and all(name in names for name in wanted)
    return ("fired" if fired else "MISSED"), found


def main():
    with open(os.path.join(ROOT, "dv", "checkers", "planted.tsv")) as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    if len(sys.argv) > 1:
        unknown = sorted(set(sys.argv[1:]) - {row["name"] for row in rows})
        if unknown:
            print(f"planted checker faults: no row named {', '.join(unknown)}")
            return 1
        rows = [row for row in rows if row["name"] in sys.argv[1:]]
    if not rows:
        print("planted checker faults: no row to run")
        return 1
    os.makedirs(OUT, exist_ok=True)

    # a failure counts only where the same target and test pass on the product
    clean = {}
    for row in rows:
        key = (row["target"], row["test"])
        if key not in clean:
            clean[key] = baseline(row)
            print(f"unmodified tree, {row['target']} {row['test']}: {clean[key]}")

    missed = 0
    for row in rows:
        try:
            if clean[(row["target"], row["test"])] != "passed":
                raise RuntimeError("the unmodified tree does not pass this target")
            outcome, found = run(row)
        except RuntimeError as error:
            outcome, found = f"ERROR ({error})", []
        missed += outcome != "fired"
        print(f"{row['name']}: {outcome}, expected {row['first']} first")
        shown = set()
        for entry in found:
            if entry["name"] not in shown:
                shown.add(entry["name"])
                print(f"  {entry['time']} ps {entry['scope']}: {entry['line']}")
    print(f"planted checker faults: {len(rows) - missed} of {len(rows)} fired as expected")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
