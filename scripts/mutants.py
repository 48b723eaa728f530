#!/usr/bin/env python3
# Mutant draw and run

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
BUILD = ROOT / "build/mutants"
RANDOM_SOURCE = BUILD / "random-source.bin"
RESULTS = BUILD / "results.tsv"
PRUNED = ROOT / "dv/mutants/pruned.tsv"
README = ROOT / "README.md"
SEED = b"gerygone-dba mutants"
HEADER = ("# Deliberate test bugs. Each row is a fault that make mutants puts into a copy of the RTL, "
          "and the test target of the row must catch it.\n"
          "# Targets: test-alloc, test-burst, test-hint, test-cal, test-pwr or test-top; one bench such as test-alloc-two or test-cal-cfg; one top-level test "
          "of make test as test-top:NAME, or as test-top-two:NAME when make test runs it on the two-port harness; equivalent:FILE for an eqy proof; waived.\n")
MAX_WAIVED = 2
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "target"]

UNITS = ["gd_cfg", "gd_out", "gd_rpt", "gd_est", "gd_alloc", "gd_burst", "gd_cal", "gd_hint", "gd_pwr", "gd_qwin", "gd_top"]
PER_UNIT = 3
TARGETS = {"gd_alloc": "test-alloc", "gd_burst": "test-burst", "gd_hint": "test-hint"}
SHARED = ["Makefile", "doc", "include", "scripts", "syn"]
# Copy the testbenches rather than link them. ccache resolves a link before it makes a path
# relative to the tree, so the objects of a linked testbench do not match those of the main
# build, whose two-port harness and gd_out_emit bench are built with the same options here.
COPIED = ["dv"]

SKIP = re.compile(r"^(//|`|\)|\}|#\(|(module|endmodule|input|output|inout|logic|wire|reg|parameter|localparam|"
                  r"typedef|import|package|endpackage|function|endfunction|task|endtask|genvar|struct|enum|"
                  r"always_ff|always_comb|always|generate|endgenerate)\b)")
BLOCK = re.compile(r"^(begin|end|endcase|else)\b")
CHECKER = re.compile(r"^`ifndef\s+(GD_NO_ASSERT|SYNTHESIS)\b")
CHECK = re.compile(r"\|->|\|=>|##|\$past|\$stable|\$rose|\$fell|\bassert\b|\bassume\b|\bcover\b|\bproperty\b|\$error|\$fatal|\$display")
CONTROL = re.compile(r"\bif\b|\?|==|!=|&&|\|\||(?<![<>=!-])(>=|<(?![<=])|>(?![>=]))|valid|ready|state|last|done|start|busy|pend|evt|snapshot|boundary|"
                     r"enable|_en\b|_we\b|\bwe\b|req|ack|full|empty|sel|phase|mode|stall|first|flag|\bfire|hold")


def unit_dir(unit):
    return ROOT / "rtl" / unit[len("gd_"):]


def target_of(unit):
    return TARGETS.get(unit, "test-top")


# Table access
def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def read_pruned():
    if not PRUNED.exists():
        return []
    return [dict(zip(["id", "file", "old", "result"], text.split("\t")))
            for text in PRUNED.read_text().splitlines() if text and not text.startswith("#")]


def write_table(rows):
    lines = [HEADER, "\t".join(COLUMNS) + "\n"]
    lines += ["\t".join(str(row[c]) for c in COLUMNS) + "\n" for row in rows]
    TABLE.write_text("".join(lines))


# Fault operators, tried in this order on the code part of a line
def op_eq(code):
    m = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    return m and code[:m.start()] + ("!=" if m.group(1) == "==" else "==") + code[m.end():]


def op_rel(code):
    m = re.search(r"(?<![<>=!-])(>=|<(?![<=])|>(?![>=]))", code)
    swap = {">=": ">", "<": "<=", ">": ">="}
    return m and code[:m.start()] + swap[m.group(1)] + code[m.end():]


def op_logic(code):
    m = re.search(r"&&|\|\|", code)
    if m:
        return code[:m.start()] + ("||" if m.group() == "&&" else "&&") + code[m.end():]
    m = re.search(r"(?<![&|~])([&|])(?![&|=-])", code)
    return m and code[:m.start()] + ("|" if m.group(1) == "&" else "&") + code[m.end():]


def op_add(code):
    m = re.search(r"(?<=\s)([+-])(?=\s)", code)
    return m and code[:m.start()] + ("-" if m.group(1) == "+" else "+") + code[m.end():]


def op_invert(code):
    m = re.search(r"\bif\s*\(", code)
    if not m:
        return None
    depth = 0
    for i in range(m.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[i], 0)
        if depth == 0:
            return code[:m.end()] + "!(" + code[m.end():i] + "))" + code[i + 1:]
    return None


def literal_value(m):
    base = {"b": 2, "d": 10, "h": 16, "o": 8}[m.group(3).lower()]
    digits = m.group(4).replace("_", "")
    if re.search(r"[xzXZ?]", digits):
        return None
    return int(digits, base)


def format_literal(m, value):
    base = m.group(3).lower()
    width = int(m.group(1))
    text = {"b": format(value, "0%db" % width), "d": str(value), "h": format(value, "x"), "o": format(value, "o")}[base]
    return "%s'%s%s%s" % (m.group(1), m.group(2), m.group(3), text)


SIZED = re.compile(r"(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_xzXZ?]+)")


def op_reset(code, in_reset):
    m = re.match(r"(\s*\w+(?:\[[^\]]*\])?\s*<=\s*)(.*?)(\s*;.*)$", code)
    if not in_reset or not m:
        return None
    lit = SIZED.fullmatch(m.group(2).strip())
    if lit:
        value = literal_value(lit)
        if not value:
            return None
        return m.group(1) + format_literal(lit, value & (value - 1)) + m.group(3)
    if re.fullmatch(r"\d+", m.group(2).strip()) and int(m.group(2)):
        value = int(m.group(2))
        return m.group(1) + str(value & (value - 1)) + m.group(3)
    return None


def op_const(code):
    outside = re.sub(r"\[[^\]]*\]", lambda b: " " * len(b.group()), code)
    for m in SIZED.finditer(outside):
        value = literal_value(m)
        # Skip a case label, which a step would only duplicate
        if value is None or re.match(r"\s*:(?!:)", outside[m.end():]):
            continue
        width = int(m.group(1))
        new = value + 1 if value + 1 < (1 << width) else value - 1
        return code[:m.start()] + format_literal(m, new) + code[m.end():]
    m = re.search(r"(?<![\w'$.])'([01])(?!\w)", outside)
    if m:
        return code[:m.start()] + "'" + ("1" if m.group(1) == "0" else "0") + code[m.end():]
    m = re.search(r"(?<![\w'$.])(\d+)(?![\w'.])", outside)
    if m:
        return code[:m.start()] + str(int(m.group(1)) + 1) + code[m.end():]
    return None


OPERATORS = [("eq-swap", op_eq), ("rel-swap", op_rel), ("and-or", op_logic), ("add-sub", op_add),
             ("invert-cond", op_invert), ("reset-bit", None), ("const-step", op_const)]


def cache_lines(path):
    return path.read_text().splitlines() if path.is_file() else []


def in_reset_branch(lines, index):
    indent = len(lines[index]) - len(lines[index].lstrip())
    for i in range(index - 1, max(index - 40, -1), -1):
        text = lines[i].strip()
        level = len(lines[i]) - len(lines[i].lstrip())
        if level < indent and text:
            return "!rst_ni" in text
    return False


def mutate(lines, index):
    code, _, comment = lines[index].rstrip("\n").partition("//")
    for name, op in OPERATORS:
        new = op_reset(code, in_reset_branch(lines, index)) if op is None else op(code)
        if new and new != code:
            return name, (new + ("//" + comment if comment else "")).strip()
    return None


def classify(text):
    return "control" if CONTROL.search(text.partition("//")[0]) else "data"


def candidates(unit, changed=None):
    for path in sorted(unit_dir(unit).glob("*.sv")):
        name = str(path.relative_to(ROOT))
        checker = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            # Leave out the logic that only the assertions read, which is no part of the design
            if CHECKER.match(stripped):
                checker = True
            elif checker and stripped.startswith("`endif"):
                checker = False
            if checker or (changed is not None and number not in changed.get(name, ())):
                continue
            if not stripped or SKIP.match(stripped) or CHECK.search(stripped) or "\t" in text:
                continue
            if not BLOCK.match(stripped) or re.search(r"\bif\b", stripped):
                yield "%s\t%s\t%d" % (unit, name, number)


# Lines of the RTL that git diff REV gives as added or changed, by file
def changed_lines(rev):
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "--no-color", "--no-ext-diff", "-U0", rev, "--", "rtl"],
                          text=True, capture_output=True)
    if diff.returncode != 0:
        return None
    lines = {}
    name = None
    number = 0
    for text in diff.stdout.splitlines():
        if text.startswith("+++ "):
            name = text[len("+++ b/"):] if text.startswith("+++ b/") else None
        elif text.startswith("@@"):
            number = int(re.match(r"@@ -\S+ \+(\d+)", text).group(1))
        elif text.startswith("+") and name:
            lines.setdefault(name, set()).add(number)
            number += 1
    return lines


# Deterministic random bytes for shuf
def make_random_source():
    BUILD.mkdir(parents=True, exist_ok=True)
    blocks = [hashlib.sha256(SEED + i.to_bytes(8, "big")).digest() for i in range(1 << 15)]
    RANDOM_SOURCE.write_bytes(b"".join(blocks))


def draw(args):
    rows = read_table()
    units = [u for u in UNITS if list(unit_dir(u).glob("*.sv"))]
    unknown = [u for u in args.units or [] if u not in units]
    if unknown:
        print("mutants: error: %s is not a unit with RTL" % " ".join(unknown))
        return 1
    absent = [f for f in args.files or [] if not (ROOT / f).is_file()]
    if absent:
        print("mutants: error: %s is not a file of the tree" % " ".join(absent))
        return 1
    if args.count is not None and args.count < 1:
        print("mutants: error: --count takes a positive number of rows")
        return 1
    changed = None
    if args.since:
        changed = changed_lines(args.since)
        if changed is None:
            print("mutants: error: git diff %s does not run in the tree" % args.since)
            return 1
    drawn = [u for u in units if not args.units or u in args.units]
    print("mutants: drawing for %s from the lines of %s%s" % (" ".join(drawn), " ".join(units),
                                                              " changed since %s" % args.since if args.since else ""))
    make_random_source()
    pool = "\n".join(c for u in units for c in candidates(u, changed)) + "\n"
    shuffled = subprocess.run(["shuf", "--random-source=%s" % RANDOM_SOURCE], input=pool, text=True,
                              capture_output=True, check=True).stdout.splitlines()
    pruned = read_pruned()
    # A row holds the line that its old text is found at now, as well as its own line number
    used = {(r["file"], r["line"]) for r in rows}
    here = {}
    for r in rows:
        path = ROOT / r["file"]
        source = cache_lines(path)
        index = locate(source, r) if source else None
        here[r["id"]] = index + 1 if index is not None else None
        if index is not None:
            used.add((r["file"], str(index + 1)))
    gone = {(r["file"], r["old"]) for r in pruned}
    per_unit = args.count or PER_UNIT
    need = {}
    for position, unit in enumerate(UNITS):
        control = (per_unit + 1) // 2 if position % 2 == 0 else per_unit // 2
        # With --since only the rows on changed lines count
        have = [r for r in rows if r["unit"] == unit and
                (changed is None or here[r["id"]] in changed.get(r["file"], ()))]
        need[unit] = {"control": control - sum(r["class"] == "control" for r in have),
                      "data": per_unit - control - sum(r["class"] == "data" for r in have)}
    next_id = 1 + max([int(r["id"][1:]) for r in rows + pruned] or [0])
    cache = {}
    added = 0
    for entry in shuffled:
        unit, file, line = entry.split("\t")
        if unit not in drawn or (file, line) in used or (args.files and file not in args.files):
            continue
        lines = cache.setdefault(file, (ROOT / file).read_text().splitlines())
        if (file, lines[int(line) - 1].strip()) in gone:
            continue
        kind = classify(lines[int(line) - 1])
        if need[unit][kind] <= 0:
            continue
        fault = mutate(lines, int(line) - 1)
        if not fault:
            continue
        row = {"id": "M%03d" % next_id, "file": file, "line": line, "unit": unit, "class": kind,
               "operator": fault[0], "old": lines[int(line) - 1].strip(), "new": fault[1], "target": target_of(unit)}
        rows.append(row)
        used.add((file, line))
        need[unit][kind] -= 1
        next_id += 1
        added += 1
        print("mutants: drew %s %s:%s %s %s" % (row["id"], file, line, kind, fault[0]))
    write_table(rows)
    for unit in drawn:
        for kind in ("control", "data"):
            if need[unit][kind] > 0:
                print("mutants: %s is %d %s rows short, for want of lines" % (unit, need[unit][kind], kind))
    print("mutants: %d rows added, %d in the table" % (added, len(rows)))


# Row targets: a make target of make test, a single bench or a single top-level test
TARGET = re.compile(r"^(test-alloc(-(full|pnr|two))?|test-burst(-(full|small))?|test-hint(-(four|two))?|test-cal(-(cal|cfg|top))?|"
                    r"test-out|test-pwr|test-top(:\w+)?|test-top-two:\w+|equivalent:[\w./-]+|waived)$")


def build_target(target):
    if target.startswith("test-top-two:"):
        return "top-tb-two"
    if target.startswith("test-top"):
        return "top-tb"
    if target.startswith("equivalent:") or target == "waived":
        return None
    name, _, bench = target.partition("-")[2].partition("-")
    if not bench:
        return name + "-tb"
    # Each calendar bench is named after its own top module
    top = bench if name == "cal" else name
    return "build/%s-tb/%s/Vgd_%s" % (name, bench, top)


def test_command(target):
    if target.startswith("test-top-two:"):
        return ["mutants-top-test", "MUTANT_TOP_TEST=" + target.partition(":")[2], "MUTANT_TOP_HARNESS=two"]
    if target.startswith("test-top:"):
        return ["mutants-top-test", "MUTANT_TOP_TEST=" + target.partition(":")[2]]
    return [target]


# Run make in a tree whose RTL is a copy
def make_tree(name):
    tree = BUILD / name
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    for item in COPIED:
        shutil.copytree(ROOT / item, tree / item, symlinks=True)
    for item in SHARED:
        if (ROOT / item).exists():
            os.symlink(ROOT / item, tree / item)
    return tree


# CPU time of the make runs of each row and of each baseline, by name
CPU_SECONDS = {}
CPU_LOCK = threading.Lock()


def charge(account, usage):
    with CPU_LOCK:
        CPU_SECONDS[account] = CPU_SECONDS.get(account, 0.0) + usage.ru_utime + usage.ru_stime


# Make runs going on, each with its account, its targets and its start
RUNNING = {}
RUNNING_LOCK = threading.Lock()

# Time of the last line printed, from which the progress lines count a minute of silence
LAST_LINE = [time.monotonic()]
PROGRESS_SECONDS = 60


def say(text):
    print("mutants: " + text, flush=True)
    LAST_LINE[0] = time.monotonic()


# Print the rows done and the make runs going on after each minute without a line
def progress(stop, begin, done, total):
    while not stop.wait(5):
        now = time.monotonic()
        if now - LAST_LINE[0] < PROGRESS_SECONDS:
            continue
        with RUNNING_LOCK:
            going = ["%s in make %s for %d s" % (account, what, now - start) for account, what, start in RUNNING.values()]
        say("still running after %d s, %d of %d rows done%s" % (now - begin, done[0], total,
                                                                "".join(", " + text for text in going)))


def make(tree, args, log, deadline, build_jobs, account):
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    # Share one compiler cache, hashed relative to the tree, so that a copy compiles only what its fault changed
    env["OBJCACHE"] = env.get("OBJCACHE") or shutil.which("ccache") or ""
    env.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
    env["CCACHE_BASEDIR"] = str(ROOT)
    left = deadline - time.monotonic()
    if left <= 0:
        return "timeout"
    command = ["make", "-C", str(tree), "-j%d" % build_jobs, "JOBS=%d" % build_jobs,
               "TOP_TB_EXTRA_FLAGS=--build-jobs %d" % build_jobs, "SIM_COVERAGE_FLAGS=", "TOP_TB_LTO="] + args
    with open(log, "a") as out:
        proc = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, env=env, start_new_session=True)
        with RUNNING_LOCK:
            RUNNING[proc.pid] = (account, " ".join(args), time.monotonic())
        try:
            # Wait with wait4, which gives the CPU time of make and of every process it waited for
            while True:
                pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
                if pid:
                    break
                if time.monotonic() >= deadline:
                    os.killpg(proc.pid, 9)
                    pid, status, usage = os.wait4(proc.pid, 0)
                    proc.returncode = -9
                    charge(account, usage)
                    return "timeout"
                time.sleep(0.5)
        finally:
            with RUNNING_LOCK:
                del RUNNING[proc.pid]
        proc.returncode = os.waitstatus_to_exitcode(status)
        charge(account, usage)
        return proc.returncode


def spaced(text):
    return " ".join(text.split())


# Find a row's line by its old text, with runs of spaces counting as one
def locate(lines, row):
    index = int(row["line"]) - 1
    old = spaced(row["old"])
    if 0 <= index < len(lines) and spaced(lines[index]) == old:
        return index
    found = [i for i, text in enumerate(lines) if spaced(text) == old]
    if len(found) < 2:
        return found[0] if found else None

    # Take the nearest of several occurrences, and none on a tie
    found.sort(key=lambda i: abs(i - index))
    return found[0] if abs(found[0] - index) != abs(found[1] - index) else None


class JobServer:
    """Job slots of the calling make, so that the rows and the other checks of make -j share its limit."""

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.fifo = None
        self.fds = None
        flags = os.environ.get("MAKEFLAGS", "")
        m = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        if m:
            try:
                self.fifo = os.open(m.group(1), os.O_RDWR)
            except OSError:
                self.fifo = None
            return
        m = re.search(r"--jobserver-(?:auth|fds)=(\d+),(\d+)", flags)
        if m:
            fds = int(m.group(1)), int(m.group(2))
            try:
                os.fstat(fds[0])
                os.fstat(fds[1])
                self.fds = fds
            except OSError:
                self.fds = None

    def active(self):
        return self.fifo is not None or self.fds is not None

    def acquire(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.fifo is not None:
            return os.read(self.fifo, 1)
        if self.fds is not None:
            return os.read(self.fds[0], 1)
        return None

    def release(self, token):
        if token is None or not self.active():
            with self.lock:
                self.own_free = True
            return
        os.write(self.fifo if self.fifo is not None else self.fds[1], token)


class Runner:
    """Baselines are built once per bench and run once per target, by the first row that needs them."""

    def __init__(self, timeout, build_jobs, base_jobs, slots):
        self.timeout = timeout
        self.build_jobs = build_jobs
        self.base_jobs = base_jobs
        self.slots = slots
        self.lock = threading.Lock()
        self.cells = {}
        self.done = [0]

    def note(self, text):
        say(text)

    def once(self, key, compute):
        with self.lock:
            cell = self.cells.setdefault(key, {"lock": threading.Lock(), "done": False, "value": None})
        with cell["lock"]:
            if not cell["done"]:
                cell["value"] = compute()
                cell["done"] = True
            return cell["value"]

    # Unchanged RTL
    def base_build(self, bench):
        tree = make_tree("base-" + bench.replace("/", "-"))
        status = make(tree, [bench], tree / "mutant.log", time.monotonic() + self.timeout, self.base_jobs,
                      "baseline " + bench)
        self.note("baseline %s %s" % (bench, "built" if status == 0 else "did not build"))
        return tree if status == 0 else None

    def base_test(self, target):
        bench = build_target(target)
        tree = self.once(("build", bench), lambda: self.base_build(bench))
        if tree is None:
            return "no-bench"
        log = tree / ("%s.log" % target.replace(":", "-").replace("/", "-"))
        status = make(tree, test_command(target), log, time.monotonic() + self.timeout, self.build_jobs,
                      "baseline " + target)
        result = "ok" if status == 0 else "timeout" if status == "timeout" else "bench-fails"
        self.note("baseline %s %s" % (target, "passed" if result == "ok" else result))
        return result

    # One row on a copy, in a job slot of its own
    def row(self, row):
        token = self.slots.acquire()
        try:
            start = time.monotonic()
            status = self.score(row)
            seconds = int(time.monotonic() - start)
        finally:
            self.slots.release(token)
        with self.lock:
            self.done[0] += 1
        self.note("%s %s after %d s, %d s CPU (%s)" % (row["id"], status, seconds, CPU_SECONDS.get(row["id"], 0),
                                                       row["target"]))
        return row["id"], status, seconds

    def score(self, row):
        path = ROOT / row["file"]
        source = path.read_text().splitlines(keepends=True) if path.exists() else []
        index = locate(source, row)
        if index is None:
            return "line-gone"
        if index + 1 != int(row["line"]):
            self.note("%s takes line %d of %s for its old text" % (row["id"], index + 1, row["file"]))
        target = row["target"]
        if not TARGET.match(target):
            return "bad-target"
        if target == "waived":
            return "waived"
        tree = make_tree(row["id"])
        lines = source[:]
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        (tree / row["file"]).write_text("".join(lines))
        log = tree / "mutant.log"
        deadline = time.monotonic() + self.timeout
        if target.startswith("equivalent:"):
            proof = make(tree, ["mutants-equivalence", "MUTANT_EQY=" + target.partition(":")[2],
                                "MUTANT_GOLD=" + str(ROOT)], log, deadline, self.build_jobs, row["id"])
            return "equivalent" if proof == 0 else "timeout" if proof == "timeout" else "not-proved"
        # Build the unchanged RTL first, which fills the compiler cache that the faulty copy then uses
        bench = build_target(target)
        if self.once(("build", bench), lambda: self.base_build(bench)) is None:
            return "no-bench"
        deadline = time.monotonic() + self.timeout
        built = make(tree, [bench], log, deadline, self.build_jobs, row["id"])
        if built == "timeout":
            return "timeout"
        if built != 0:
            return "build-error"
        baseline = self.once(("test", target), lambda: self.base_test(target))
        if baseline != "ok":
            return baseline
        tested = make(tree, test_command(target), log, deadline, self.build_jobs, row["id"])
        if tested == "timeout":
            return "timeout"
        return "survived" if tested == 0 else "killed"


# Tools that the selected rows need
def missing_tools(rows):
    tools = ["make"]
    if any(r["target"].startswith("test-") for r in rows):
        tools.append("verilator")
    if any(r["target"].startswith("equivalent:") for r in rows):
        tools += ["eqy", "sby", "yosys-abc", "bitwuzla"]
    return [tool for tool in tools if not shutil.which(tool)]


def start_rank(row):
    target = row["target"]
    return 0 if target.startswith("equivalent:") else 1 if target.startswith("test-top") else 2


def cores():
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 1


def default_jobs():
    # Allow about 1.5 GB for each job's build or run, and 12 GB for the whole run
    return max(1, min(cores(), int(12 / 1.5)))


def run(args):
    rows = read_table()
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    if not rows:
        print("mutants: no rows to run")
        return 1
    # Try rows against another target, which changes neither the table nor the results
    if args.target:
        if not TARGET.match(args.target):
            print("mutants: error: %s is not a row target" % args.target)
            return 1
        rows = [dict(r, target=args.target) for r in rows]
    jobs = min(args.jobs or default_jobs(), len(rows))
    build_jobs = args.build_jobs or max(1, cores() // jobs)
    missing = missing_tools(rows)
    for tool in missing:
        print("mutants: error: %s is not on PATH, so the rows that need it cannot run" % tool)
    if missing:
        return 1
    slots = JobServer()
    print("mutants: %d rows, at most %d at a time%s, %d compile jobs each" % (
        len(rows), jobs, " in the job slots of make" if slots.active() else "", build_jobs), flush=True)
    begin = time.monotonic()
    BUILD.mkdir(parents=True, exist_ok=True)
    # Build the unchanged RTL on every core unless the compile jobs are given
    runner = Runner(args.timeout, build_jobs, args.build_jobs or cores(), slots)
    stop = threading.Event()
    ticker = threading.Thread(target=progress, args=(stop, begin, runner.done, len(rows)), daemon=True)
    ticker.start()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row in rows:
            say("%s %s:%s %s %s -> %s" % (row["id"], row["file"], row["line"], row["unit"], row["operator"],
                                          row["target"]))
        # Start the proofs first and the top-level rows next, the rows that take longest, so
        # that the short bench rows fill the job slots at the end
        futures = {row["id"]: pool.submit(runner.row, row) for row in sorted(rows, key=start_rank)}
        results = [futures[row["id"]].result() for row in rows]
    stop.set()
    ticker.join()

    if args.target:
        for result in results:
            print("mutants: %-5s %-12s %5d s, %5d s CPU against %s" % (result + (CPU_SECONDS.get(result[0], 0), args.target)))
        print("mutants: %d rows tried in %d s, %d killed" % (
            len(results), time.monotonic() - begin, sum(r[1] == "killed" for r in results)))
        return 0 if all(r[1] in ("killed", "equivalent") for r in results) else 1

    # Keep the last result of every row
    merged = {}
    if RESULTS.exists():
        for line in RESULTS.read_text().splitlines():
            merged[line.split("\t")[0]] = line + "\n"
    for result in results:
        merged[result[0]] = "%s\t%s\t%d\n" % result
    RESULTS.write_text("".join(merged[key] for key in sorted(merged)))
    # A survivor passes only when an item of the known issues names it as surviving, and is counted apart
    known = README.read_text().partition("## Known issues")[2].partition("\n## ")[0] if README.exists() else ""
    items = re.split(r"\n(?=- )", known)
    listed = lambda row_id: any(re.search(r"\b%s\b" % row_id, item) for item in items)
    surviving = lambda row_id: any(re.search(r"\b%s\b" % row_id, item) and "surviv" in item for item in items)
    counts = {"killed": 0, "equivalent": 0, "waived": 0, "listed": 0, "failed": 0}
    for row_id, status, seconds in results:
        if status in ("killed", "equivalent", "waived"):
            counts[status] += 1
            shown = status
        elif status == "survived" and surviving(row_id):
            counts["listed"] += 1
            shown = "survived, listed in the known issues"
        else:
            counts["failed"] += 1
            shown = status + ", failed"
        print("mutants: %-5s %5d s %5d s CPU  %s" % (row_id, seconds, CPU_SECONDS.get(row_id, 0), shown))
    for account in sorted(key for key in CPU_SECONDS if key.startswith("baseline ")):
        print("mutants: %s took %d s CPU" % (account, CPU_SECONDS[account]))

    # Every waived row is written down in the known issues, and more than two is reported
    waived = [r["id"] for r in read_table() if r["target"] == "waived"]
    undocumented = [row_id for row_id in waived if not listed(row_id)]
    for row_id in undocumented:
        print("mutants: error: %s is waived but not listed in the known issues of README.md" % row_id)
    if len(waived) > MAX_WAIVED:
        print("mutants: error: %d rows are waived, more than the %d allowed" % (len(waived), MAX_WAIVED))
    print("mutants: %d rows in %d s, %d s CPU in the builds, tests and proofs" % (
        len(results), time.monotonic() - begin, sum(CPU_SECONDS.values())))
    print("mutants: %d killed, %d proved equivalent, %d waived, %d survived and listed in the known issues, "
          "%d failed" % (counts["killed"], counts["equivalent"], counts["waived"], counts["listed"], counts["failed"]))
    passed = len(results) - counts["failed"]
    print("mutants: %d passed, %d failed" % (passed, counts["failed"]))
    return 0 if not counts["failed"] and not undocumented and len(waived) <= MAX_WAIVED else 1


def prune(args):
    if not RESULTS.exists():
        print("mutants: no results to prune from")
        return 1
    gone = {line.split("\t")[0]: line.split("\t")[1] for line in RESULTS.read_text().splitlines()
            if line.split("\t")[1] in ("build-error", "line-gone")}
    rows = read_table()
    kept = [r for r in rows if r["id"] not in gone]
    write_table(kept)
    removed = [r for r in rows if r["id"] in gone]
    if removed:
        with open(PRUNED, "a") as out:
            for r in removed:
                out.write("\t".join([r["id"], r["file"], r["old"], gone[r["id"]]]) + "\n")
    print("mutants: %d rows removed, %d kept" % (len(rows) - len(kept), len(kept)))
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw mutants into the table, or run them against their tests")
    sub = parser.add_subparsers(dest="mode", required=True)
    drawer = sub.add_parser("draw", help="append rows for units that have fewer than three, or than --count")
    drawer.add_argument("--units", nargs="*", help="units that get rows, all with RTL when absent")
    drawer.add_argument("--files", nargs="*", help="files that new rows may take lines from, all of the units when absent")
    drawer.add_argument("--since", metavar="REV", help="take lines only from those that git diff REV gives as added or changed")
    drawer.add_argument("--count", type=int, metavar="N",
                        help="rows per unit, %d when absent; with --since only rows on changed lines count" % PER_UNIT)
    runner = sub.add_parser("run", help="apply each row to a copy of the RTL and run its test")
    runner.add_argument("--ids", nargs="*", help="rows to run, all when absent")
    runner.add_argument("--units", nargs="*", help="units whose rows run, all when absent")
    runner.add_argument("--timeout", type=int, default=900, help="wall-clock seconds for one build and run")
    runner.add_argument("--jobs", type=int, default=0, help="rows run at once, from the core count when absent")
    runner.add_argument("--build-jobs", type=int, default=0, help="compile jobs of each row, the cores per row when absent")
    runner.add_argument("--target", help="run the rows against this target instead of their own, to try a new one")
    sub.add_parser("prune", help="drop rows whose last run did not build or whose line is gone")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prune": prune}[args.mode](args) or 0


if __name__ == "__main__":
    sys.exit(main())
