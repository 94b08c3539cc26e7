"""Draw and run one-line RTL mutants.

The mutants are deliberate test bugs. Each is applied to a copy of the tree under build/mutants,
never to the product, and run against its unit's test, which must fail for the mutant to count
as caught.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]

# shares of the 30 across the units
SHARES = {"lib": 3, "mem": 3, "mac": 4, "chol": 4, "user": 4, "pwr": 4, "ctl": 4, "dma": 4}
SEED = 20261220

# The first draw left 14 of the 30 rows in control logic, so a later draw adds control rows
# alone, on a seed of its own, until half of the table is control.
CONTROL_SEED = 20261221

# The Jacobi engine keeps 30 rows of its own in a table of its own, drawn on a seed of its own from
# its units' folders under rtl/jev. Each row runs the test that reaches its unit soonest: the
# rotation unit's testbench, the sweep core's testbench of ust_jseq, ust_jrot and ust_jmem, the
# DMA testbench of ust_jdma with ust_jctl, and the engine's top-level tests for ust_jout.
# ust_jmem has no share, because every line of it that holds an operator of the list is a wire
# declaration, which the draw leaves out.
JEV_SHARES = {"jang": 6, "jout": 4, "jseq": 4, "jrot": 6, "jmem": 0, "jctl": 5, "jdma": 5}
JEV_SEED = 20261222
JEV_CONTROL_SEED = 20261223
JEV_FOLDERS = {"jang": "ang", "jout": "out", "jseq": "seq", "jrot": "rot", "jmem": "mem",
               "jctl": "ctl", "jdma": "dma"}
JEV_TESTS = {"jang": "test-jang", "jout": "test-jev", "jseq": "test-jrot", "jrot": "test-jrot",
             "jmem": "test-jrot", "jctl": "test-jdma", "jdma": "test-jdma"}

# each row's proof by its last measured time with two jobs, so that the longest start first
PROOF_SECONDS = {"5": 360, "6": 405, "10": 277, "12": 386, "30": 188, "31": 149, "32": 62, "37": 422}
JEV_PROOF_SECONDS = {"1": 160, "4": 36, "15": 261}

BLOCKS = {
    "precoder": {"table": "mutants.tsv", "shares": SHARES, "seed": SEED,
                 "folder": lambda unit: os.path.join("rtl", unit),
                 "test": lambda unit: f"test-{unit}", "prefix": "", "eqy": "eqy",
                 "control_seed": CONTROL_SEED, "proof_seconds": PROOF_SECONDS},
    "jev": {"table": "mutants_jev.tsv", "shares": JEV_SHARES, "seed": JEV_SEED,
            "folder": lambda unit: os.path.join("rtl", "jev", JEV_FOLDERS[unit]),
            "test": lambda unit: JEV_TESTS[unit], "prefix": "jev-", "eqy": "eqy_jev",
            "control_seed": JEV_CONTROL_SEED, "proof_seconds": JEV_PROOF_SECONDS},
}
BLOCK_NAME = "precoder"
BLOCK = BLOCKS[BLOCK_NAME]
TABLE = os.path.join(ROOT, "dv", "mutants", BLOCK["table"])


def select_block(name):
    global BLOCK_NAME, BLOCK, TABLE
    BLOCK_NAME = name
    BLOCK = BLOCKS[name]
    TABLE = os.path.join(ROOT, "dv", "mutants", BLOCK["table"])


# fixed operator list, tried in this order on the expression part of a line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|req|done|start|busy|count|ptr|level|full|empty|fail|err|phase|iter|"
    r"round|slot|last|enable|_en\b|_we\b|irq|pop|push|issue|pending|grant|owner|lock|step"
)


def expression_span(text):
    """Start and end of the part of a line that a mutant may change, or None."""
    code = text.split("//")[0]
    stripped = code.strip()
    if not stripped or stripped.startswith(("`", "localparam", "parameter", "input", "output",
                                             "wire", "reg", "integer", "module", "end")):
        return None
    match = re.search(r"<=|(?<![=!<>])=(?!=)", code)
    if match:
        return match.end(), len(code)
    match = re.search(r"\bif\s*\(", code)
    if match:
        return match.end(), len(code)
    return None


def candidate(text):
    span = expression_span(text)
    if span is None:
        return None
    start, end = span
    part = text[start:end]
    for old, new in OPERATORS:
        if old == "!" and "!=" in part:
            continue
        index = part.find(old)
        if index >= 0:
            if old == "!" and part[index:index + 2] == "!=":
                continue
            return start + index, old, new
    return None


def excluded_lines(lines):
    """Reset branches and loop headers, where a fault only renames or changes an unread value."""
    excluded = set()
    depth = None
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        if depth is None and re.search(r"\bif\s*\(\s*[!~]\s*rst\w*\s*\)", code):
            depth = 0
            excluded.add(number)
            if "begin" not in code:
                depth = -1
            else:
                depth = code.count("begin") - len(re.findall(r"\bend\b", code))
            continue
        if depth is not None:
            excluded.add(number)
            if depth == -1:
                depth = None
                continue
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth <= 0:
                depth = None
        if re.match(r"\s*for\s*\(", code):
            excluded.add(number)
    return excluded


def shuffled(lines, count, tag, seed=None):
    """Draw count lines with shuf, seeded so the draw is repeatable."""
    if not lines or count <= 0:
        return []
    if seed is None:
        seed = BLOCK["seed"]
    source = f"/tmp/mutant-seed-{seed}-{tag}"
    with open(source, "wb") as handle:
        handle.write((f"{seed}{tag}" * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [row for row in result.stdout.splitlines() if row]


def unit_files(unit):
    """The unit's own sources; shared modules that its list names from other folders are left out."""
    folder = BLOCK["folder"](unit)
    listing = os.path.join(ROOT, folder, f"{os.path.basename(folder)}.f")
    names = []
    with open(listing) as handle:
        for entry in handle:
            entry = entry.strip()
            if entry.endswith(".v") and "/" not in entry:
                names.append(os.path.join(folder, entry))
    return names


def line_pools(unit, taken):
    """The unit's candidate lines not yet in the table, as file:line, by kind."""
    pools = {"control": [], "data": []}
    for name in unit_files(unit):
        with open(os.path.join(ROOT, name)) as handle:
            lines = handle.read().splitlines()
        skip = excluded_lines(lines)
        for number, text in enumerate(lines, start=1):
            if (name, str(number)) in taken or number in skip or candidate(text) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            pools[kind].append(f"{name}:{number}")
    return pools


def new_row(row_id, unit, kind, pick):
    name, number = pick.rsplit(":", 1)
    with open(os.path.join(ROOT, name)) as handle:
        text = handle.read().splitlines()[int(number) - 1]
    return {"id": str(row_id), "unit": unit, "kind": kind, "file": name, "line": number,
            "old": text.strip(), "new": mutate(text).strip(), "test": BLOCK["test"](unit),
            "status": "drawn"}


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    shares = BLOCK["shares"]
    units = args.units or list(shares)
    if args.control:
        return draw_control(rows, taken, next_id, units, args.control)
    for unit in units:
        have = [row for row in rows if row["unit"] == unit]
        share = shares[unit] - len(have)
        if share <= 0:
            print(f"draw: {unit} has its share, skipped")
            continue
        pools = line_pools(unit, taken)
        have_control = sum(row["kind"] == "control" for row in have)
        control = max(0, (shares[unit] + 1) // 2 - have_control)
        control = min(control, share)
        picks = shuffled(pools["control"], control, unit + "c")
        picks += shuffled(pools["data"], share - len(picks), unit + "d")
        if len(picks) < share:
            picks += shuffled([p for p in pools["control"] if p not in picks],
                              share - len(picks), unit + "x")
        for pick in picks:
            kind = "control" if pick in pools["control"] else "data"
            rows.append(new_row(next_id, unit, kind, pick))
            next_id += 1
    write_table(rows)
    print(f"draw: {len(rows)} rows in the table")
    return 0


def draw_control(rows, taken, next_id, units, count):
    """Add count rows on control lines, drawn in one shuf over the listed units."""
    owner = {}
    pool = []
    for unit in units:
        for pick in line_pools(unit, taken)["control"]:
            owner[pick] = unit
            pool.append(pick)
    picks = shuffled(pool, count, "control-" + "-".join(units), BLOCK["control_seed"])
    if len(picks) < count:
        print(f"draw: only {len(picks)} control lines left in {' '.join(units)}")
        return 1
    for pick in picks:
        rows.append(new_row(next_id, owner[pick], "control", pick))
        next_id += 1
    write_table(rows)
    print(f"draw: {len(rows)} rows in the table")
    return 0


def add(args):
    """Append a row for a chosen line, as a later draw does, with the fault of the fixed list."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    name, number = args.line.rsplit(":", 1)
    unit = name.split("/")[1]
    if (name, number) in taken:
        print(f"add: {args.line} is in the table already")
        return 1
    with open(os.path.join(ROOT, name)) as handle:
        text = handle.read().splitlines()[int(number) - 1]
    if candidate(text) is None:
        print(f"add: no operator of the list applies to {args.line}")
        return 1
    kind = "control" if CONTROL_WORDS.search(text) else "data"
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    rows.append(new_row(next_id, unit, kind, args.line))
    write_table(rows)
    print(f"add: row {next_id} on {args.line}")
    return 0


def mutate(text):
    index, old, new = candidate(text)
    return text[:index] + new + text[index + len(old):]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the tree by "
                     "dv/mutants/mutants.py, never to the product\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for entry in ("Makefile", "rtl", "dv", "syn", "tools"):
        source = os.path.join(ROOT, entry)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, entry),
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, target)


def locate(lines, row):
    """Index of the row's line, followed if edits above it have moved it; None once it is gone."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


RUNNING = set()


def processes():
    """Each process's parent, state and name."""
    table = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                text = handle.read()
            name = text[text.index("(") + 1:text.rindex(")")]
            state, parent = text[text.rindex(")") + 1:].split()[:2]
            table[int(entry)] = (int(parent), state, name)
        except (OSError, ValueError):
            continue
    return table


def descendants(root, table):
    children = {}
    for pid, (parent, _, _) in table.items():
        children.setdefault(parent, []).append(pid)
    found = []
    stack = [root]
    while stack:
        for child in children.get(stack.pop(), []):
            found.append(child)
            stack.append(child)
    return found


def signal_all(pids, number):
    for pid in pids:
        try:
            os.kill(pid, number)
        except ProcessLookupError:
            pass


def kill_tree(root):
    """Stop a command and every process under it, then kill them all."""
    # eqy, sby and make start process groups of their own, which a signal to the command's group
    # misses, so the tree is stopped first to keep it from starting more while it is collected
    stopped = set()
    while True:
        tree = {root, *descendants(root, processes())} - stopped
        if not tree:
            break
        signal_all(tree, signal.SIGSTOP)
        stopped |= tree
    signal_all(stopped, signal.SIGKILL)


def end_tree(root):
    """End a command and every process under it, from the leaves up."""
    # A killed make keeps the jobs that it took from the job server of the make above, so each
    # make is left to end on its failed jobs. A process is killed only once it has no children,
    # as those of a killed process would leave the tree and run on.
    deadline = time.monotonic() + 60
    while time.monotonic() < deadline:
        table = processes()
        tree = [pid for pid in [root] + descendants(root, table)
                if pid in table and table[pid][1] != "Z"]
        if not tree:
            return
        parents = {table[pid][0] for pid in tree}
        signal_all([pid for pid in tree if pid not in parents and table[pid][2] != "make"],
                   signal.SIGKILL)
        time.sleep(0.2)
    kill_tree(root)


def run_bounded(command, timeout, **options):
    """Run a command, and end it with every process under it at a time-out."""
    # a time-out of subprocess.run ends only the command, and leaves its simulations or solvers
    # running on jobs that are no longer held
    process = subprocess.Popen(command, **options)
    RUNNING.add(process.pid)
    try:
        output, errors = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        end_tree(process.pid)
        process.communicate()
        raise
    finally:
        RUNNING.discard(process.pid)
    return subprocess.CompletedProcess(command, process.returncode, output, errors)


def stop(number, frame):
    for pid in list(RUNNING):
        kill_tree(pid)
    os._exit(128 + number)


def run_one(row, timeout):
    target = os.path.join(ROOT, "build", "mutants", BLOCK["prefix"] + row["id"])
    copy_tree(target)
    path = os.path.join(target, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = locate(lines, row)
    if number is None:
        return "line-gone"
    lines[number] = mutate(lines[number])
    if lines[number].strip() != row["new"]:
        return "line-gone"
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    log = os.path.join(target, "mutant.log")
    try:
        with open(log, "w") as handle:
            # -k runs every part of a test that is split into several targets
            result = run_bounded(["make", "-k", "-C", target, row["test"]], timeout,
                                 stdout=handle, stderr=subprocess.STDOUT)
    except subprocess.TimeoutExpired:
        return "timeout"
    if result.returncode == 0:
        return "survived"
    results = [os.path.join(folder, "results.xml")
               for folder, _, files in os.walk(os.path.join(target, "build"))
               if "results.xml" in files]
    return "caught" if results else "no-build"


def make_jobs():
    """The fifo of the job server of a parallel make that runs this script, or None."""
    for word in os.environ.get("MAKEFLAGS", "").split():
        if word.startswith("--jobserver-auth=fifo:"):
            return word.split(":", 1)[1]
    return None


class Slots:
    """Job slots, taken in turns: the job that make gave this script and its job server's tokens,
    or a count of our own outside a parallel make."""

    def __init__(self, fifo, count):
        self.local = 1 if fifo else count
        self.handle = os.open(fifo, os.O_RDWR | os.O_NONBLOCK) if fifo else None
        self.turn = 0
        self.lock = threading.Condition()

    def take(self, turn, count):
        held = []
        with self.lock:
            self.lock.wait_for(lambda: self.turn == turn)
            while len(held) < count:
                if self.local:
                    self.local -= 1
                    held.append(None)
                    continue
                token = b""
                if self.handle is not None:
                    try:
                        token = os.read(self.handle, 1)
                    except BlockingIOError:
                        pass
                if token:
                    held.append(token)
                else:
                    # the job server gives no wakeup, so a waiting turn polls it
                    self.lock.wait(0.2)
            self.turn += 1
            self.lock.notify_all()
        return held

    def give(self, held):
        with self.lock:
            for token in held:
                if token is None:
                    self.local += 1
                else:
                    os.write(self.handle, token)
            self.lock.notify_all()


# The tests by the longest mutant run measured on each, so that the longest runs start first. A
# user mutant that stalls the core runs to the testbench's watchdog, about three minutes.
TEST_ORDER = ["test-jev", "test-jrot", "test-user", "test-dma", "test-chol", "test-jdma", "test-jang",
              "test-lib", "test-mac", "test-ctl", "test-mem", "test-pwr"]


def status_word(row):
    word = row.get("status", "").split(":")[0].split()
    word = word[0] if word else ""
    return word if word in ("proved", "waived", "open") else "caught"


def has_proof(row):
    return os.path.exists(os.path.join(ROOT, "dv", "mutants", BLOCK["eqy"], f"{row['id']}.eqy"))


def work_list(rows, proofs_only):
    """Each row's test run and proof, as (row, kind), the longest first."""
    work = []
    for row in rows:
        word = status_word(row)
        if word == "proved" or (word == "open" and has_proof(row) and not proofs_only):
            work.append((row, "proof"))
        if word != "proved" and not proofs_only:
            work.append((row, "test"))
    seconds = BLOCK["proof_seconds"]

    # proofs first, a row with no measured time among the longest, then the tests
    def rank(item):
        row, kind = item
        if kind == "proof":
            return (0, -seconds.get(row["id"], 10 ** 6))
        return (1, TEST_ORDER.index(row["test"]) if row["test"] in TEST_ORDER else len(TEST_ORDER))
    return sorted(work, key=rank)


def timed_work(item, turn, slots, args, proof_jobs):
    row, kind = item
    held = slots.take(turn, (proof_jobs or 1) if kind == "proof" else 1)
    start = time.monotonic()
    try:
        if kind == "proof":
            outcome = prove_row(row, proof_jobs, args.prove_timeout)
        else:
            outcome = run_one(row, args.timeout)
    except (OSError, subprocess.SubprocessError) as error:
        outcome = f"error ({error})"
    finally:
        slots.give(held)
    return row, kind, outcome, time.monotonic() - start


def judge(row, done):
    """The row's count, its line of the report and whether it fails the run."""
    word = status_word(row)
    test, test_seconds = done.get("test", (None, 0))
    proof, proof_seconds = done.get("proof", (None, 0))
    if word == "proved":
        good = proof == "proved equivalent"
        return ("proved" if good else "failed", f"{proof} ({proof_seconds:.0f} s)", not good)
    if test == "caught":
        text = f"caught by {row['test']} ({test_seconds:.0f} s)"
    elif test == "survived":
        text = f"survived {row['test']} ({test_seconds:.0f} s)"
    else:
        return "failed", f"{test} in {row['test']} ({test_seconds:.0f} s)", True
    if word == "waived":
        if test == "caught":
            return "stale", text + ", so its waiver is stale", False
        return "waived", text + ", waived", False
    if word == "open":
        text += ", open" if test == "survived" else ", open, so its status is stale"
        if proof is not None:
            text += f"; its proof {proof} ({proof_seconds:.0f} s)"
        if proof == "proved equivalent":
            text += ", so the row can be recorded as proved"
        return ("failed", text, True) if proof == "line-gone" else ("open", text, False)
    return ("caught", text, False) if test == "caught" else ("failed", text, True)


def run(args):
    rows = read_table()
    if not rows:
        print("mutants: the table is empty")
        return 1
    failures = 0
    waived = [row["id"] for row in rows if status_word(row) == "waived"]
    if len(waived) > 2:
        print(f"mutants ({BLOCK_NAME}): rows {', '.join(waived)} are waived, "
              "and at most two may be")
        failures += 1
    chosen = rows
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
        missing = sorted(set(args.ids) - {row["id"] for row in chosen})
        if missing:
            print(f"mutants ({BLOCK_NAME}): no row {', '.join(missing)}")
            return 1
    if args.prove:
        chosen = [row for row in chosen if status_word(row) == "proved"]
    if not chosen:
        print(f"mutants ({BLOCK_NAME}): no row to run")
        return 1

    # Under a parallel make each run holds one of its jobs, and a proof's own make takes a further
    # job of that make for each job of the proof beyond the first, so the proofs and tests share
    # one pool. Outside one, a proof holds as many slots as it runs jobs.
    fifo = make_jobs()
    proof_jobs = None if fifo else min(args.proof_jobs, args.jobs)
    slots = Slots(fifo, args.jobs)
    work = work_list(chosen, args.prove)
    left = {row["id"]: sum(item[0] is row for item in work) for row in chosen}
    results = {row["id"]: {} for row in chosen}
    counts = dict.fromkeys(["caught", "proved", "waived", "stale", "open", "failed"], 0)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(work)) as pool:
        futures = [pool.submit(timed_work, item, turn, slots, args, proof_jobs)
                   for turn, item in enumerate(work)]
        for future in concurrent.futures.as_completed(futures):
            row, kind, outcome, seconds = future.result()
            results[row["id"]][kind] = (outcome, seconds)
            left[row["id"]] -= 1
            if left[row["id"]]:
                continue
            count, text, failed = judge(row, results[row["id"]])
            counts[count] += 1
            failures += failed
            print(f"mutant {BLOCK['prefix']}{row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"{text}", flush=True)

    control = sum(row["kind"] == "control" for row in chosen)
    stale = f", {counts['stale']} waived (caught, stale)" if counts["stale"] else ""
    print(f"mutants ({BLOCK_NAME}): {len(chosen)} rows, {control} control: "
          f"{counts['caught']} caught, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived (survived){stale}, {counts['open']} open; "
          f"{failures} failed", flush=True)
    return 1 if failures else 0


def named_jobs(row):
    """The row's equivalence job and every job of the row that its status names."""
    found = re.findall(rf"\b{row['id']}(?:_\w+)?\.(?:eqy|sby)\b", row.get("status", ""))
    return sorted(set(found) | {f"{row['id']}.eqy"})


def prove(args):
    """Run the committed equivalence job of a row on a gold copy and a mutated copy."""
    rows = {row["id"]: row for row in read_table()}
    outcome = prove_row(rows[args.id], args.jobs, args.timeout)
    print(f"prove: mutant {args.id} {outcome}")
    return 0 if outcome == "proved equivalent" else 1


def prove_row(row, jobs, timeout):
    config = os.path.join(ROOT, "dv", "mutants", BLOCK["eqy"], f"{row['id']}.eqy")
    if not os.path.exists(config):
        return "not proved (no equivalence job)"
    target = os.path.join(ROOT, "build", "mutants", f"prove-{BLOCK['prefix']}{row['id']}")
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(target, side, "rtl"))
    # wrappers, and build headers in folders of their own so that no job picks up another's
    for name in os.listdir(os.path.dirname(config)):
        source = os.path.join(os.path.dirname(config), name)
        if name.endswith((".v", ".sv", ".sby", ".eqy")):
            shutil.copy(source, target)
        elif os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, name))
    path = os.path.join(target, "gate", row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = locate(lines, row)
    if number is None:
        return "line-gone"
    lines[number] = mutate(lines[number])
    if lines[number].strip() != row["new"]:
        return "line-gone"
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    # the row's job, then its jobs on other builds and the proofs of its assumptions; a job that
    # the status names and the tree lacks fails the row, as the proof would then rest on less
    missing = [name for name in named_jobs(row) if not os.path.exists(os.path.join(target, name))]
    if missing:
        return f"not proved (no job {', '.join(missing)})"
    others = sorted(name for name in os.listdir(target) if name.startswith(f"{row['id']}_"))
    for name in [f"{row['id']}.eqy"] + [name for name in others if name.endswith(".eqy")]:
        outcome = prove_equivalence(target, name, jobs, timeout)
        if outcome != "PASS":
            return f"not proved ({name} {outcome})"
    for name in [name for name in others if name.endswith(".sby")]:
        outcome = prove_assumption(target, name, jobs, timeout)
        if outcome != "PASS":
            return f"not proved ({name} {outcome})"
    return "proved equivalent"


def proof_environment(jobs):
    """With a job count, keep the proof's make and solvers off the job server of a make that
    runs this script; without one, let them take its jobs."""
    if jobs is None:
        return dict(os.environ)
    return {key: value for key, value in os.environ.items()
            if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def prove_equivalence(target, name, jobs, timeout):
    """Run one equivalence job of a row on its gold and gate copies."""
    command = ["eqy", "-f", name] + (["-j", str(jobs)] if jobs else [])
    try:
        result = run_bounded(command, timeout, cwd=target, stdout=subprocess.PIPE,
                             stderr=subprocess.PIPE, text=True, env=proof_environment(jobs))
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(os.path.join(target, name[:-len(".eqy")] + ".log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    # the summary line is required too, so a run that stops early never counts as a proof
    if result.returncode != 0 or "Successfully proved designs equivalent" not in result.stdout:
        return f"exit {result.returncode}"
    return "PASS"


def prove_assumption(target, name, jobs, timeout):
    """Run a SymbiYosys proof of an assumption that the row's equivalence job rests on."""
    # a bounded run passes with the same status word, so only a job in prove mode counts
    with open(os.path.join(target, name)) as handle:
        if not re.search(r"^mode\s+prove\s*$", handle.read(), re.MULTILINE):
            return "not in prove mode"
    try:
        result = run_bounded(["sby", "-f", name], timeout, cwd=target, stdout=subprocess.PIPE,
                             stderr=subprocess.PIPE, text=True, env=proof_environment(jobs))
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(os.path.join(target, name[:-len(".sby")] + ".log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = os.path.join(target, name[:-len(".sby")], "status")
    if result.returncode != 0 or not os.path.exists(status):
        return f"exit {result.returncode}"
    with open(status) as handle:
        words = handle.read().split()
    return words[0] if words else "no status"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="precoder",
                        help="the block whose table is drawn or run")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="*")
    draw_parser.add_argument("--control", type=int, default=0, metavar="COUNT",
                             help="add COUNT rows on control lines of the units, in one draw")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--prove-timeout", type=int, default=1800)
    run_parser.add_argument("--proof-jobs", type=int, default=2)
    run_parser.add_argument("--prove", action="store_true",
                            help="run only the proofs of the proved rows")
    add_parser = sub.add_parser("add")
    add_parser.add_argument("line", metavar="FILE:LINE")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("id")
    prove_parser.add_argument("--timeout", type=int, default=1800)
    prove_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    select_block(args.block)

    # an interrupted run ends every process under its runs
    signal.signal(signal.SIGINT, stop)
    signal.signal(signal.SIGTERM, stop)
    return {"draw": draw, "run": run, "prove": prove, "add": add}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
