"""Read the reports of every entry folder given and fail unless each one closed."""
import argparse
import re
import sys
from pathlib import Path

STEPS = ["synthesis", "layout", "signoff", "reference", "equivalence", "gate-test", "reset-known"]
NETLIST_STEPS = ["synthesis", "gate-test", "reset-known"]
# the reset check has nothing to look at in a unit without control outputs
OPTIONAL_STEPS = ["reset-known"]
CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]

STEP_LINE = re.compile(r"step (\S+) exit (\d+) seconds (\d+)$")
SKIP_LINE = re.compile(r"skip (\S+): (.+)$")
ENTRY_LINE = re.compile(r"(layout|netlist) (\S+) top (\S+) list (\S+)$")
SLACK_LINE = re.compile(r"slack (\S+) (setup|hold) (-?[0-9.]+) tns (-?[0-9.]+)$")
NETS_LINE = re.compile(r"nets (\d+) unrouted (\d+)$")
CELLS_LINE = re.compile(r"cells (\d+) physical (\d+) area ([0-9.]+) core ([0-9.]+) utilization ([0-9.]+)$")
SYNTH_CELLS_LINE = re.compile(r"^\s+(\d+)\s+([0-9.]+) cells$")
RESULTS_LINE = re.compile(r"results: (\d+) passed, (\d+) failed, (\d+) skipped$")


class Layout:
    def __init__(self, folder, laid_out=True):
        self.folder = folder
        self.name = folder.name
        self.laid_out = laid_out
        self.kind = "layout" if laid_out else "netlist"
        self.steps = STEPS if laid_out else NETLIST_STEPS
        self.errors = []
        self.figures = {}
        self.skipped = {}

    def fail(self, message):
        self.errors.append(message)

    def lines(self, relative):
        path = self.folder / relative
        if not path.is_file():
            self.fail(f"missing report {relative}")
            return None
        return [line.rstrip("\n") for line in path.read_text().splitlines() if line.strip()]

    def read_steps(self):
        lines = self.lines("steps.txt")
        if lines is None:
            return
        steps = {}
        entry = ENTRY_LINE.match(lines[0]) if lines else None
        if not entry:
            self.fail("steps.txt: no entry line")
        elif entry.group(1) != self.kind or entry.group(2) != self.name:
            self.fail(f"steps.txt: entry line is '{lines[0]}', expected {self.kind} {self.name}")
        for line in lines[1:]:
            skip = SKIP_LINE.match(line)
            if skip:
                self.skipped[skip.group(1)] = skip.group(2)
                continue
            match = STEP_LINE.match(line)
            if not match:
                self.fail(f"steps.txt: unparsed line: {line}")
                continue
            steps[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        for step in steps:
            if step not in self.steps:
                self.fail(f"step {step} does not belong to a {self.kind} entry")
        for step in self.steps:
            if step in self.skipped and step not in OPTIONAL_STEPS:
                self.fail(f"step {step} skipped: {self.skipped[step]}")
            elif step in self.skipped:
                continue
            elif step not in steps:
                self.fail(f"step {step} did not run")
            elif steps[step][0] != 0:
                self.fail(f"step {step} exited {steps[step][0]}")
        self.figures["seconds"] = {step: steps[step][1] for step in steps}

    def read_signoff(self):
        lines = self.lines("signoff.txt")
        if lines is None:
            return
        slacks = {}
        for line in lines:
            slack = SLACK_LINE.match(line)
            nets = NETS_LINE.match(line)
            cells = CELLS_LINE.match(line)
            if slack:
                corner, check, worst, total = slack.groups()
                slacks[(corner, check)] = float(worst)
                if float(worst) < 0 or float(total) < 0:
                    self.fail(f"{check} slack {worst} ps at {corner} (total {total} ps)")
            elif nets:
                self.figures["nets"], self.figures["unrouted"] = map(int, nets.groups())
                if self.figures["unrouted"]:
                    self.fail(f"{self.figures['unrouted']} nets unrouted")
            elif cells:
                self.figures["cells"] = int(cells.group(1))
                self.figures["area"] = float(cells.group(3))
                self.figures["core"] = float(cells.group(4))
                self.figures["utilization"] = float(cells.group(5))
            else:
                self.fail(f"signoff.txt: unparsed line: {line}")
        for corner in CORNERS:
            for check in CHECKS:
                if (corner, check) not in slacks:
                    self.fail(f"signoff.txt: no {check} slack at {corner}")
        for key in ("nets", "cells"):
            if key not in self.figures:
                self.fail(f"signoff.txt: no {key} line")
        self.figures["slack"] = slacks

    # the router's report lists one violation per entry; anything else in it is not understood
    def read_drc(self, relative):
        lines = self.lines(relative)
        if lines is None:
            return
        count = 0
        for line in lines:
            if line.startswith("violation type"):
                count += 1
            elif not re.match(r"\s+(srcs|bbox|layer|type|comment)\b", line):
                self.fail(f"{relative}: unparsed line: {line}")
        self.figures.setdefault("drc", 0)
        self.figures["drc"] += count
        if count:
            self.fail(f"{relative}: {count} violations")

    def read_synthesis(self):
        lines = self.lines("synth/cells.txt")
        if lines is None:
            return
        for line in lines:
            match = SYNTH_CELLS_LINE.match(line)
            if match:
                self.figures["synth_cells"] = int(match.group(1))
                self.figures["synth_area"] = float(match.group(2))
                return
        self.fail("synth/cells.txt: no cell total")

    def read_results(self, relative):
        lines = self.lines(relative)
        if lines is None:
            return
        for line in lines:
            match = RESULTS_LINE.match(line)
            if match:
                passed, failed, skipped = map(int, match.groups())
                if passed == 0 or failed or skipped:
                    self.fail(f"{relative}: {line}")
                return
        self.fail(f"{relative}: no results line")

    def check(self):
        self.read_steps()
        self.read_synthesis()
        if self.laid_out:
            self.read_signoff()
            flow_reports = Path("reports") / "asap7" / self.name / "base"
            self.read_drc(flow_reports / "5_route_drc.rpt")
            self.read_drc(flow_reports / "6_final_drc.rpt")
        self.read_results("gate-test/check.txt")
        if "reset-known" not in self.skipped:
            self.read_results("reset-known/check.txt")
        return not self.errors


def summary(layout):
    figures = layout.figures
    slack = figures.get("slack", {})
    seconds = figures.get("seconds", {})

    def ps(corner, check):
        value = slack.get((corner, check))
        return "?" if value is None else f"{value:.1f}"

    def value(key, form="{}"):
        return "?" if key not in figures else form.format(figures[key])

    if not layout.laid_out:
        routed = ["-"] * 9
    else:
        routed = [
            value("cells"), value("area", "{:.1f}"), value("utilization", "{:.1f}"),
            ps("WC", "setup"), ps("WC", "hold"), ps("BC", "setup"), ps("BC", "hold"),
            value("unrouted"), value("drc"),
        ]
    columns = [layout.name, value("synth_cells")] + routed + [
        str(seconds.get(step, "-" if step not in layout.steps else "?"))
        for step in ("synthesis", "layout", "equivalence", "gate-test")
    ]
    return " ".join(f"{text:>{width}}" for text, width in zip(columns, WIDTHS))


HEADINGS = ["entry", "synth", "routed", "area um2", "util%", "WC setup", "WC hold", "BC setup", "BC hold",
            "open", "drc", "syn s", "pnr s", "eq s", "gate s"]
WIDTHS = [6, 8, 8, 9, 6, 8, 8, 8, 8, 5, 4, 6, 6, 6, 7]


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("layouts", nargs="*", type=Path, help="folder of a laid-out entry")
    parser.add_argument("--no-layout", action="append", default=[], type=Path, metavar="FOLDER",
                        help="folder of an entry that is synthesized and simulated but not laid out")
    args = parser.parse_args(argv)
    entries = [Layout(folder) for folder in args.layouts]
    entries += [Layout(folder, laid_out=False) for folder in args.no_layout]
    if not entries:
        print("check_reports: no entry folder given")
        return 1
    failed = [entry for entry in entries if not entry.check()]
    print(" ".join(f"{text:>{width}}" for text, width in zip(HEADINGS, WIDTHS)))
    for entry in entries:
        print(summary(entry))
    for entry in entries:
        for step, reason in entry.skipped.items():
            print(f"check_reports: {entry.name}: {step} skipped, {reason}")
    for entry in failed:
        for error in entry.errors:
            print(f"check_reports: {entry.name}: {error}")
    print(f"check_reports: {len(entries) - len(failed)} of {len(entries)} entries closed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
