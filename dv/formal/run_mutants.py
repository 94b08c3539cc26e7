#!/usr/bin/env python3
"""Run the deliberate test bugs of the formal proofs, each on a copy of the tree."""
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
OUT = os.path.join(ROOT, "build", "formal-mutants")
TIMEOUT = int(os.environ.get("FORMAL_MUTANT_TIMEOUT", "900"))


def prepare(row):
    tree = os.path.join(OUT, row["name"])
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    shutil.copytree(os.path.join(ROOT, "dv", "formal"), os.path.join(tree, "dv", "formal"))

    # plant the fault, which must match exactly one line
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    hits = [i for i, line in enumerate(lines) if row["original"] in line]
    if len(hits) != 1:
        raise RuntimeError("%s: %d lines match in %s" % (row["name"], len(hits), row["file"]))
    lines[hits[0]] = lines[hits[0]].replace(row["original"], row["mutant"])
    open(path, "w").write("\n".join(lines))

    # A bounded search that goes on past the first failure, so the property itself is seen to
    # fail even where an induction helper fails first.
    sby = os.path.join(tree, "dv", "formal", row["sby"])
    text = open(sby).read()
    text = re.sub(r"^(\w+: )?mode (prove|bmc)$", r"\1mode bmc", text, flags=re.M)
    text = re.sub(r"^(\w+: )?depth \d+$", r"\1depth %s" % row["depth"], text, flags=re.M)
    text = re.sub(r"^(\w+: )?abc pdr$", r"\1smtbmc yices", text, flags=re.M)
    text = re.sub(r"^(\w+: )?smtbmc (\w+)$", r"\1smtbmc --keep-going \2", text, flags=re.M)
    open(sby, "w").write(text)
    return tree


def run(row):
    try:
        tree = prepare(row)
    except Exception as error:
        return row, "ERROR", str(error)
    work = os.path.join(tree, "work")
    cmd = ["sby", "-f", row["sby"], "-d", work, row["task"]]
    try:
        proc = subprocess.run(cmd, cwd=os.path.join(tree, "dv", "formal"), capture_output=True,
                              text=True, timeout=TIMEOUT)
        log = proc.stdout
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT", ""
    failed = sorted(set(re.findall(r"failed assertion \S*?\.?(\w+) at", log)))
    done = re.search(r"DONE \((\w+)", log)
    status = done.group(1) if done else "ERROR"
    return row, status, ",".join(failed)


def main():
    rows = list(csv.DictReader(open(os.path.join(ROOT, "dv", "formal", "mutants.tsv")),
                               delimiter="\t"))
    if len(sys.argv) > 1:
        rows = [r for r in rows if r["name"] in sys.argv[1:]]
    os.makedirs(OUT, exist_ok=True)
    jobs = int(os.environ.get("FORMAL_JOBS", str(os.cpu_count() or 2)))
    missed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, status, failed in pool.map(run, rows):
            want = row["expect"].split(",")
            killed = status == "FAIL" and all(name in failed.split(",") for name in want)
            missed += not killed
            print("%-22s %-7s %-6s expect %-28s failed %s" % (
                row["name"], "killed" if killed else "MISSED", status, row["expect"],
                failed or "-"))
    print("formal mutants: %d of %d killed" % (len(rows) - missed, len(rows)))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
