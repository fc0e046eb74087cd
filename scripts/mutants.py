#!/usr/bin/env python3
"""Mutation table: draw one-line RTL faults and run each against its test."""

import argparse
import concurrent.futures
import hashlib
import glob
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import proc_limit  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = "dv/mutants.tsv"

# Wall-clock seconds after which any run stops, whatever its processor time
WALL_BACKSTOP = 5400
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test"]
HEADER = [
    "# Mutation table. Every row is a deliberate test bug: a one-line fault that",
    "# scripts/mutants.py run applies to a copy of rtl/ and dv/, never to the",
    "# product. Rows were drawn by scripts/mutants.py draw (seed in the line below)",
    "# and are generated; a row leaves only if it does not build or its line is gone.",
]

# Section line that starts the rows placed by hand; rows above it were drawn
PLACED = "# Rows placed by hand"
PLACED_HEADER = [
    PLACED + " with scripts/mutants.py place, on lines where a slip is likely",
    "# (a compare, a handshake term, an age or epoch test, a counter bound or a reset",
    "# value), so that every file with control logic has two rows and the MSHR, walk",
    "# control, miss queue, L1 slot and shootdown files four. Each new text comes from",
    "# the fixed operator list, and a test of the form formal:<dir>/<file>.sby[:task]",
    "# names a SymbiYosys proof under formal/, which kills the row when it fails.",
]

# Fixed operator list
OPERATORS = [
    "invert-condition",
    "eq-to-ne",
    "and-to-or",
    "or-to-and",
    "swap-plus-minus",
    "constant-plus-one",
    "drop-term",
    "stuck-at-0",
]

CONTROL_NAMES = re.compile(
    r"valid|ready|vld|state|busy|stall|grant|ack|done|pend|credit|_en\b|enable|"
    r"sel|fire|hit|miss|stale|retire|full|empty|cnt|count|ptr|epoch|timeout|retry|"
    r"phase|fsm|mode|flag|stage|kill|drop|restart"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|parameter\b|localparam\b|"
    r"wire\b|reg\b|integer\b|genvar\b|function\b|endfunction|task\b|endtask|"
    r"begin\b|end\b|else\s*$|else\s+begin|endcase|endgenerate|generate\b|default\s*:\s*$|"
    r"for\s*\(|\)\s*;|\);)"
)
ZERO_VALUE = re.compile(r"^(0+|\d*'[bdh]0+|\{[^{}]*\{\s*\d*'[bdh]0+\s*\}\s*\})$")
IDENT = r"[!~]?[A-Za-z_][\w]*(?:\[[^\]]*\])*"


def log(message):
    print(message, flush=True)


# Mutation operators

def op_invert_condition(text):
    match = re.search(r"\b(if|while)\s*\((.*)\)\s*(begin)?\s*$", text)
    if not match:
        match = re.search(r"\b(if)\s*\((.*)\)\s*(\S.*;)\s*$", text)
        if not match:
            return None
    start, end = match.span(2)
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def op_eq_to_ne(text):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", text)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return text[:match.start()] + new + text[match.end():]


def op_and_to_or(text):
    match = re.search(r"&&|(?<![&~])\s&\s(?!&)", text)
    if not match:
        return None
    new = "||" if match.group(0) == "&&" else " | "
    return text[:match.start()] + new + text[match.end():]


def op_or_to_and(text):
    match = re.search(r"\|\||(?<![|~])\s\|\s(?!\|)", text)
    if not match:
        return None
    new = "&&" if match.group(0) == "||" else " & "
    return text[:match.start()] + new + text[match.end():]


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def op_swap_plus_minus(text):
    for match in re.finditer(r"(?<=[\w\)\]])\s*([+-])\s*(?=[\w\(\{'])", text):
        start, end = match.span(1)
        if text[end:end + 1] == ":" or not outside_brackets(text, start):
            continue
        new = "-" if match.group(1) == "+" else "+"
        return text[:start] + new + text[end:]
    return None


def op_constant_plus_one(text):
    match = re.search(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b", text)
    if match:
        width = int(match.group(1))
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << width)
        digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[base]
        new = "%d'%s%s" % (width, match.group(2), digits)
        return text[:match.start()] + new + text[match.end():]
    code = text.split("//")[0]
    match = re.search(r"(?<![\w'\[:])(\d+)(?![\w'\]:])", code)
    if not match:
        return None
    return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]


def op_drop_term(text):
    match = re.search(r"\s*(\|\||&&|\||&)\s*(" + IDENT + r")(?=\s*[\);,]|\s*(\|\||&&|\||&))", text)
    if not match:
        return None
    if text[:match.start()].rstrip().endswith(("(", "=", "?", ":")):
        return None
    return text[:match.start()] + text[match.end():]


def op_stuck_at_0(text):
    match = re.search(r"^(\s*(?:assign\s+)?[\w\.\[\]:+\-\s]+?\s*<?=)\s*([^=].*);(\s*//.*)?$", text)
    if not match or re.match(r"\s*(if|for|while|case)\b", text):
        return None
    # A right-hand side that is already zero would give an equivalent mutant
    if ZERO_VALUE.match(match.group(2).strip()):
        return None
    return match.group(1) + " 0;" + (match.group(3) or "")


APPLY = {
    "invert-condition": op_invert_condition,
    "eq-to-ne": op_eq_to_ne,
    "and-to-or": op_and_to_or,
    "or-to-and": op_or_to_and,
    "swap-plus-minus": op_swap_plus_minus,
    "constant-plus-one": op_constant_plus_one,
    "drop-term": op_drop_term,
    "stuck-at-0": op_stuck_at_0,
}


def mutate(text, index):
    # Rotate through the operators that apply to the line
    usable = [name for name in OPERATORS if APPLY[name](text) not in (None, text)]
    name = usable[index % len(usable)]
    return name, APPLY[name](text)


# Candidate lines

def rtl_files(root):
    names = sorted(n for n in os.listdir(os.path.join(root, "rtl"))
                   if n.startswith("pst_") and n.endswith(".v") and n != "pst_top.v")
    return ["rtl/" + n for n in names]


def candidates(root):
    rows = []
    for path in rtl_files(root):
        with open(os.path.join(root, path)) as handle:
            lines = handle.read().split("\n")
        in_comment = False
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if in_comment:
                in_comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                in_comment = "*/" not in stripped
                continue
            if not stripped or SKIP_LINE.match(text) or "\t" in text or "rst_n" in text:
                continue
            if not any(APPLY[name](text) not in (None, text) for name in OPERATORS):
                continue
            control = bool(re.search(r"\b(if|case|while)\b|\?", stripped))
            target = re.match(r"\s*(?:assign\s+)?([\w\.]+)", text)
            if target and CONTROL_NAMES.search(target.group(1)):
                control = True
            rows.append((path, number, "control" if control else "data"))
    return rows


def random_source(seed, size=1 << 20):
    data = bytearray()
    counter = 0
    while len(data) < size:
        data += hashlib.sha256(("%s:%d" % (seed, counter)).encode()).digest()
        counter += 1
    return bytes(data)


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile(delete=False) as source:
        source.write(random_source(seed))
        source_path = source.name
    try:
        result = subprocess.run(["shuf", "--random-source=" + source_path],
                                input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True)
    finally:
        os.unlink(source_path)
    return [line for line in result.stdout.split("\n") if line]


# Test lists

def read_tests(root):
    tests = []
    lists = sorted(glob.glob(os.path.join(root, "dv/top/tests*.txt")))
    unit_dir = os.path.join(root, "dv/unit")
    if os.path.isdir(unit_dir):
        for name in sorted(os.listdir(unit_dir)):
            lists.append(os.path.join(unit_dir, name, "tests.txt"))
    seen = set()
    for path in lists:
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields or fields[0].startswith("#"):
                    continue
                if len(fields) != 5:
                    raise SystemExit("unparsed test line in %s: %s" % (path, line.rstrip()))
                if fields[0] in seen:
                    continue
                seen.add(fields[0])
                tests.append(dict(zip(["name", "tbdir", "top", "params", "plusargs"], fields)))
    return tests


def tb_files(root, tbdir):
    path = os.path.join(root, tbdir, "tb.f")
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("+")]


def pick_test(root, tests, rtl_path):
    # Prefer the smallest testbench that compiles the file, so a unit's own test wins
    best = None
    for test in tests:
        files = tb_files(root, test["tbdir"])
        if rtl_path not in files:
            continue
        key = (len(files), 0 if test["tbdir"].startswith("dv/unit/") else 1)
        if best is None or key < best[0]:
            best = (key, test["name"])
    return best[1] if best else "-"


# Table

def read_table(path):
    rows = []
    origin = "drawn"
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith(PLACED):
                origin = "placed"
            elif line.startswith("# draw seed"):
                origin = "drawn"
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit("unparsed table row: " + line)
            row = dict(zip(COLUMNS, fields))
            row["origin"] = origin
            rows.append(row)
    return rows


def draw(args):
    root = os.path.abspath(args.root)
    out = os.path.join(root, args.out) if not os.path.isabs(args.out) else args.out
    existing = read_table(out) if os.path.exists(out) else []
    if existing and not args.add:
        raise SystemExit("%s exists; later draws only add rows (use --add)" % out)
    taken = {(row["file"], int(row["line"])) for row in existing}

    pool = candidates(root)
    log("candidate lines: %d (%d control) in %d files" % (
        len(pool), sum(1 for row in pool if row[2] == "control"), len(rtl_files(root))))
    order = shuffled(["%s:%d:%s" % row for row in pool], args.seed)
    tests = read_tests(root)

    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    picked = []
    for item in order:
        path, number, kind = item.rsplit(":", 2)
        number = int(number)
        if (path, number) in taken or want[kind] == 0:
            continue
        want[kind] -= 1
        picked.append((path, number, kind))
        if not any(want.values()):
            break
    if any(want.values()):
        raise SystemExit("not enough candidate lines: still need %s" % want)

    next_id = max([int(row["id"]) for row in existing] + [0]) + 1
    new_rows = []
    for index, (path, number, kind) in enumerate(picked):
        with open(os.path.join(root, path)) as handle:
            text = handle.read().split("\n")[number - 1]
        operator, new = mutate(text, next_id + index)
        row = {
            "id": str(next_id + index),
            "file": path,
            "line": str(number),
            "class": kind,
            "operator": operator,
            "old": text.strip(),
            "new": new.strip(),
            "test": pick_test(root, tests, path),
        }
        new_rows.append(row)
        log("row %s: %s:%s %s %s -> test %s" % (row["id"], path, number, kind, operator, row["test"]))

    write_header = not os.path.exists(out)
    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out, "a") as handle:
        if write_header:
            handle.write("\n".join(HEADER) + "\n")
            handle.write("# draw seed %s\n" % args.seed)
            handle.write("\t".join(COLUMNS) + "\n")
        else:
            handle.write("# draw seed %s, rows added\n" % args.seed)
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    log("wrote %d rows to %s" % (len(new_rows), out))


def place(args):
    # Add one row on a chosen line, with its new text from the fixed operator list
    root = os.path.abspath(args.root)
    out = os.path.join(root, args.out) if not os.path.isabs(args.out) else args.out
    existing = read_table(out)
    if (args.file, args.line) in {(row["file"], int(row["line"])) for row in existing}:
        raise SystemExit("%s:%d already has a row" % (args.file, args.line))
    with open(os.path.join(root, args.file)) as handle:
        text = handle.read().split("\n")[args.line - 1]
    new = APPLY[args.operator](text)
    if new in (None, text):
        raise SystemExit("%s does not apply to %s:%d: %s" % (args.operator, args.file, args.line, text.strip()))
    if " ".join(text.split()) in {" ".join(row["old"].split()) for row in existing if row["file"] == args.file}:
        raise SystemExit("%s:%d repeats the text of another row" % (args.file, args.line))
    if not args.test.startswith("formal:") and args.test not in {t["name"] for t in read_tests(root)}:
        raise SystemExit("no such test: " + args.test)
    row = {
        "id": str(max([int(row["id"]) for row in existing] + [0]) + 1),
        "file": args.file,
        "line": str(args.line),
        "class": args.kind,
        "operator": args.operator,
        "old": text.strip(),
        "new": new.strip(),
        "test": args.test,
    }
    with open(out, "a") as handle:
        if not any(row["origin"] == "placed" for row in existing):
            handle.write("\n".join(PLACED_HEADER) + "\n")
        handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    log("row %s: %s:%s %s -> %s (test %s)" % (row["id"], args.file, args.line, args.operator,
                                            row["new"], args.test))


# Run

def measured(command, cwd, output, limit, env=None):
    # Run a command in its own session and return its exit code and the processor seconds
    # of it and every descendant; None as the code means it reached a limit. The limit is
    # processor time, so that a loaded machine slows a run without ending it, with a
    # wall-clock backstop.
    wall = None if limit is None else max(WALL_BACKSTOP, 3 * limit)
    code, seconds, reason = proc_limit.run(command, cwd, output, limit, wall, env)
    if reason:
        output.write("\nmutants: stopped by the %s\n" % reason)
    return code, seconds


def memory_free_gb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / (1024 * 1024)
    return 0


class BuildSlots:
    # Start a build when none runs or 4 GB of memory are free, because a compiler
    # killed for memory is no kill
    def __init__(self, limit):
        self.limit = limit
        self.running = 0
        self.lock = threading.Condition()

    def __enter__(self):
        with self.lock:
            while self.running and (self.running >= self.limit or memory_free_gb() < 4):
                self.lock.wait(3)
            self.running += 1

    def __exit__(self, *exc):
        with self.lock:
            self.running -= 1
            self.lock.notify_all()


BUILD_SLOTS = BuildSlots(1)


# Processor seconds by account (baseline, row or proof)
COST = {}
COST_LOCK = threading.Lock()


def charge(account, seconds):
    with COST_LOCK:
        COST[account] = COST.get(account, 0.0) + seconds


def run_logged(command, cwd, logfile, limit, account):
    # Run a command into its log and charge its time; the text is None after a time-out
    with open(logfile, "w") as handle:
        code, seconds = measured(command, cwd, handle, limit)
    charge(account, seconds)
    if code is None:
        return None, None
    with open(logfile, errors="replace") as handle:
        return code, handle.read()


def verilator_build(work, test, objdir, logfile, account):
    with BUILD_SLOTS:
        if verilator_build_once(work, test, objdir, logfile, account):
            return True
    with open(logfile, errors="replace") as handle:
        killed = "Killed signal" in handle.read()
    if not killed:
        return False
    # Retry once after the compiler was killed, as that is the machine and not the mutant
    log("rebuild in %s after the compiler was killed" % os.path.relpath(objdir, work))
    shutil.rmtree(objdir, ignore_errors=True)
    with BUILD_SLOTS:
        return verilator_build_once(work, test, objdir, logfile, account)


def verilator_build_once(work, test, objdir, logfile, account):
    # The command of scripts/run_tests.sh without module inlining, so that a build is smaller
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-O1",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", "-fno-inline",
               "-MAKEFLAGS", "OPT_FAST=-O1", "--top-module", test["top"]]
    if test["params"] != "-":
        command += ["-G" + item for item in test["params"].split(",")]
    command += ["-f", os.path.join(test["tbdir"], "tb.f"), "-Mdir", objdir, "-o", "sim"]
    with open(logfile, "w") as handle:
        code, seconds = measured(command, work, handle, None, compiler_env())
    charge(account, seconds)
    return code == 0


def compiler_env():
    # Compile through ccache when it is installed, so that the Verilator runtime and any
    # generated file equal to the baseline's are compiled once; paths are relative to the copy
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
        env.setdefault("CCACHE_MAXSIZE", "20G")
    return env


def simulate(work, test, objdir, logfile, limit, account):
    command = [os.path.join(objdir, "sim"), "+verilator+rand+reset+2", "+verilator+seed+1"]
    if test["plusargs"] != "-":
        command += test["plusargs"].split(",")
    code, text = run_logged(command, work, logfile, limit, account)
    if code is None:
        return "timeout"
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text and "%Error" not in text
    return "passed" if passed else "failed"


def copy_tree(root, work, names=("rtl", "dv")):
    for name in names:
        shutil.copytree(os.path.join(root, name), os.path.join(work, name))


def locate(root, row):
    # Find the row's old text at the nearest line to its recorded one
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"])
    # Compare with spacing collapsed, as the formatter may realign a line
    old = " ".join(row["old"].split())
    found = [number for number, text in enumerate(lines, 1) if " ".join(text.split()) == old]
    if not found:
        return None
    return min(found, key=lambda number: (abs(number - recorded), number))


def apply_row(work, row, number):
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def run_test(root, test, row, number, build, limit, ready=None, built=None):
    # A mutant waits for its baseline build, so that the cache holds the baseline's files
    if ready is not None:
        ready.wait()
    work = tempfile.mkdtemp(prefix="mutant_", dir=build)
    try:
        copy_tree(root, work)
        if row is not None:
            apply_row(work, row, number)
        tag = "base_" + test["name"] if row is None else "row%s" % row["id"]
        objdir = os.path.join(work, "obj")
        account = "base:" + test["name"] if row is None else "row:" + row["id"]
        ok = verilator_build(work, test, objdir, os.path.join(build, tag + ".build.log"), account)
        if built is not None:
            built.set()
        if not ok:
            return "build-error"
        return simulate(work, test, objdir, os.path.join(build, tag + ".sim.log"), limit, account)
    finally:
        if built is not None:
            built.set()
        shutil.rmtree(work, ignore_errors=True)


def prove_equivalent(root, row, number, script, build, limit):
    # Put the original under gold/ and the mutant under rtl/, as the proof scripts expect
    work = os.path.join(build, "proof_row%s" % row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    copy_tree(root, work, ("rtl",))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "gold"))
    apply_row(work, row, number)
    name = os.path.basename(script)
    if script.endswith(".sby"):
        # A miter instantiates both copies, so the mutant's module takes a new name
        path = os.path.join(work, row["file"])
        with open(path) as handle:
            text = handle.read()
        with open(path, "w") as handle:
            handle.write(re.sub(r"^(module\s+)(\w+)", r"\1\2_mutant", text, count=1, flags=re.M))
        for extra in os.listdir(os.path.join(root, os.path.dirname(script))):
            if extra.endswith((".sv", ".v", ".vh")):
                shutil.copy(os.path.join(root, os.path.dirname(script), extra), work)
        command = ["sby", "-f", name, "-d", "run"]
    else:
        command = ["eqy", "-f", name, "-d", "run"]
    shutil.copy(os.path.join(root, script), work)
    logfile = os.path.join(build, "proof_row%s.log" % row["id"])
    code, text = run_logged(command, work, logfile, limit, "proof:" + row["id"])
    if code is None:
        return "TIMEOUT", logfile

    # sby leaves a status file; eqy only prints its verdict
    status_file = os.path.join(work, "run", "status")
    status = "ERROR"
    if os.path.exists(status_file):
        words = open(status_file).read().split()
        status = words[0] if words else "ERROR"
    else:
        done = re.findall(r"DONE \((\w+)", text)
        status = done[-1] if done else "ERROR"
    if code != 0 and status == "PASS":
        status = "ERROR"
    if status == "PASS" and script.endswith(".eqy") and (
            "Could not prove" in text or "Failed to prove" in text
            or "Successfully proved designs equivalent" not in text):
        status = "UNKNOWN"
    return status, logfile


def formal_test(name):
    # A test formal:<dir>/<file>.sby[:task] names a proof under formal/
    spec = name[len("formal:"):]
    script, _, task = spec.partition(":")
    return {"name": name, "formal": True, "script": script, "task": task}


def run_proof(root, test, row, number, build, limit):
    # Run a SymbiYosys proof on a copy: a failed proof kills the row, a passed one lets
    # it survive, and an error, an undecided proof or a time-out is neither
    work = tempfile.mkdtemp(prefix="proof_", dir=build)
    tag = "base_" + re.sub(r"\W", "_", test["name"]) if row is None else "row%s" % row["id"]
    account = "base:" + test["name"] if row is None else "row:" + row["id"]
    logfile = os.path.join(build, tag + ".sby.log")
    try:
        copy_tree(root, work, ("rtl", "formal"))
        if row is not None:
            apply_row(work, row, number)
        folder = os.path.join(work, "formal", os.path.dirname(test["script"]))
        if not os.path.exists(os.path.join(work, "formal", test["script"])):
            return "no-test"
        command = ["sby", "-f", os.path.basename(test["script"])]
        if test["task"]:
            command.append(test["task"])
        code, text = run_logged(command, folder, logfile, limit, account)
        if code is None:
            return "timeout"
        # A file with several tasks runs them all when none is named, and fails if any fails
        done = re.findall(r"DONE \((\w+)", text)
        if "FAIL" in done:
            return "failed"
        status = next((word for word in done if word != "PASS"), "PASS") if done else "ERROR"
        if status == "PASS" and code == 0:
            return "passed"

        # The witness converter of this SymbiYosys can crash on a counterexample of
        # abc pdr, which turns the task's status into ERROR after the engine has
        # failed the property. Count the engine's own verdict, and say so.
        if (status == "ERROR" and re.search(r"engine_\d+ \([^)]*\) returned FAIL", text)
                and re.search(r"was asserted in frame \d+", text)):
            log("%s: the engine failed the property, and the trace conversion then stopped with "
                "an error (log %s)" % (tag, os.path.relpath(logfile, root)))
            return "failed"
        return "proof-" + status.lower()
    finally:
        shutil.rmtree(work, ignore_errors=True)


def slotted(function, *args):
    # A proof holds a build slot, as it loads the processor like a compiler
    with BUILD_SLOTS:
        return function(*args)


def id_list(text):
    # Row ids, comma separated, with ranges such as 1-30
    wanted = set()
    for item in text.split(","):
        first, _, last = item.strip().partition("-")
        if last:
            wanted.update(str(number) for number in range(int(first), int(last) + 1))
        elif first:
            wanted.add(first)
    return wanted


def run(args):
    root = os.path.abspath(args.root)
    table = os.path.join(root, args.table) if not os.path.isabs(args.table) else args.table
    rows = read_table(table)
    tests = {test["name"]: test for test in read_tests(root)}
    for row in rows:
        if row["test"].startswith("formal:"):
            tests[row["test"]] = formal_test(row["test"])

    # A unit's rows are those in its files or checked by its own testbench
    if args.unit:
        unit = args.unit[4:] if args.unit.startswith("pst_") else args.unit
        rows = [row for row in rows
                if os.path.basename(row["file"]).startswith("pst_" + unit)
                or (row["test"] in tests and tests[row["test"]].get("tbdir") == "dv/unit/" + unit)]
    if args.rows:
        wanted = id_list(args.rows)
        rows = [row for row in rows if row["id"] in wanted]
    if args.origin:
        rows = [row for row in rows if row["origin"] == args.origin]
    if not rows:
        raise SystemExit("no rows to run")
    build = os.path.join(root, "build/mutants")
    os.makedirs(build, exist_ok=True)
    known = read_known(os.path.join(root, args.known)) if args.known else {}
    global BUILD_SLOTS
    slots = args.jobs
    BUILD_SLOTS = BuildSlots(slots)

    # Find each row's text, which moves as the RTL is edited
    where = {}
    for row in rows:
        number = locate(root, row)
        where[row["id"]] = number
        if number is None:
            log("row %s %s:%s: text gone" % (row["id"], row["file"], row["line"]))
        elif number != int(row["line"]):
            log("row %s %s:%s: text moved to line %d (%+d)" % (
                row["id"], row["file"], row["line"], number, number - int(row["line"])))
    live = [row for row in rows if where[row["id"]] is not None]

    # Check each named test passes unmutated, or its kills mean nothing
    names = sorted({row["test"] for row in live})
    for name in names:
        if name not in tests:
            log("baseline %s: no such test" % name)
    log("%d rows, %d baselines, %d jobs, up to %d builds at once" % (len(live), len(names), args.jobs, slots))

    # Start the proofs first, as they are the longest, then the baselines, then the mutants,
    # each of which waits for its baseline's build. A baseline and its mutants build the same
    # testbench, so the mutants find the runtime and unchanged files in ccache.
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs + len(names)) as pool:
        proof_futures = {}
        for row in live:
            scripts = [path for path in ("dv/eqy/row%s.eqy" % row["id"], "dv/eqy/row%s.sby" % row["id"])
                       if os.path.exists(os.path.join(root, path))]
            for script in scripts[:1]:
                proof_futures[row["id"]] = (script, pool.submit(
                    prove_equivalent, root, row, where[row["id"]], script, build, args.eqy_timeout))
        built = {name: threading.Event() for name in names}
        base_futures = {}
        for name in names:
            if name in tests and tests[name].get("formal"):
                base_futures[name] = pool.submit(slotted, run_proof, root, tests[name], None, None,
                                                 build, args.formal_timeout)
            elif name in tests:
                base_futures[name] = pool.submit(run_test, root, tests[name], None, None, build,
                                                 args.timeout, None, built[name])
        row_futures = {}
        for row in live:
            if row["test"] in tests and tests[row["test"]].get("formal"):
                row_futures[row["id"]] = pool.submit(slotted, run_proof, root, tests[row["test"]], row,
                                                     where[row["id"]], build, args.formal_timeout)
            elif row["test"] in tests:
                row_futures[row["id"]] = pool.submit(run_test, root, tests[row["test"]], row,
                                                     where[row["id"]], build, args.timeout,
                                                     built[row["test"]])
        baseline = {name: "no-test" for name in names}
        for name, future in base_futures.items():
            baseline[name] = future.result()
            log("baseline %s: %s" % (name, baseline[name]))

        counts = {}
        results = []
        for row in rows:
            name = row["test"]
            number = where[row["id"]]
            if number is None:
                status = "gone"
            else:
                outcome = row_futures[row["id"]].result() if row["id"] in row_futures else "no-test"
                if baseline[name] != "passed":
                    status = "baseline-" + baseline[name]
                else:
                    status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
                if status == "survived" and row["id"] in proof_futures:
                    script, future = proof_futures[row["id"]]
                    proof, logfile = future.result()
                    log("row %s proof %s: %s (log %s)" % (row["id"], script, proof,
                                                        os.path.relpath(logfile, root)))
                    if proof == "PASS":
                        status = "equivalent"
                    else:
                        status = "survived, proof " + proof.lower()
            counts[status] = counts.get(status, 0) + 1
            line = "-" if number is None else str(number)
            seconds = COST.get("row:" + row["id"], 0.0) + COST.get("proof:" + row["id"], 0.0)
            results.append((row["id"], row["file"], row["line"], line, row["operator"], name, status,
                            row["origin"], "%.0f" % seconds))
            log("row %s %s:%s %s (%s): %s, %.0f processor seconds" % (
                row["id"], row["file"], line, row["operator"], name, status, seconds))

    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("id\tfile\tline\tline_now\toperator\ttest\tstatus\torigin\tcpu_s\n")
        for result in results:
            handle.write("\t".join(result) + "\n")
        for name in names:
            handle.write("baseline\t-\t-\t-\t-\t%s\t%s\t-\t%.0f\n" % (
                name, baseline[name], COST.get("base:" + name, 0.0)))

    # Report processor time, as the table's share of CI is bounded by it
    base_total = sum(value for key, value in COST.items() if key.startswith("base:"))
    row_total = sum(value for key, value in COST.items() if key.startswith("row:"))
    proof_total = sum(value for key, value in COST.items() if key.startswith("proof:"))
    log("processor time: %.1f minutes (baselines %.1f, rows %.1f, equivalence proofs %.1f)" % (
        (base_total + row_total + proof_total) / 60, base_total / 60, row_total / 60, proof_total / 60))
    others = ", ".join("%d %s" % (value, key) for key, value in sorted(counts.items())
                       if key not in ("killed", "survived", "equivalent", "gone"))
    log("%d killed, %d proved equivalent, %d survived, %d gone%s" % (
        counts.get("killed", 0), counts.get("equivalent", 0), counts.get("survived", 0),
        counts.get("gone", 0), (" (" + others + ", no kill)") if others else ""))

    # An equivalent row needs its proof; a waived survivor only its listed reason
    failed = []
    for result in results:
        row_id, status = result[0], result[6]
        if status in ("killed", "gone"):
            continue
        if status == "equivalent":
            continue
        if status == "survived" and row_id in known and not known[row_id].startswith("Equivalent"):
            log("row %s survives as waived: %s" % (row_id, known[row_id]))
            continue
        failed.append(result)
    for result in failed:
        log("FAIL row %s: %s" % (result[0], result[6]))
    gone = [result[0] for result in results if result[6] == "gone"]
    if gone:
        log("rows whose text is gone (no kill, no survivor): %s" % ", ".join(gone))
    return 0 if not failed else 1


def read_known(path):
    known = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            row, _, reason = line.partition(" ")
            known[row] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=ROOT, help="repository root")
    sub = parser.add_subparsers(dest="command", required=True)

    draw_parser = sub.add_parser("draw", help="draw lines and write the table")
    draw_parser.add_argument("--seed", required=True, help="seed of the shuf random source")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--out", default=TABLE)
    draw_parser.add_argument("--add", action="store_true", help="append rows to an existing table")

    run_parser = sub.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--unit", help="only rows of this unit (e.g. l2slice)")
    run_parser.add_argument("--rows", help="only these row ids, comma separated, ranges allowed (1-30)")
    run_parser.add_argument("--origin", choices=["drawn", "placed"], help="only rows drawn or placed by hand")
    run_parser.add_argument("--table", default=TABLE)
    run_parser.add_argument("--timeout", type=int, default=1800, help="processor-time limit per run in seconds")
    run_parser.add_argument("--eqy-timeout", type=int, default=3600, help="processor-time limit per equivalence proof")
    run_parser.add_argument("--formal-timeout", type=int, default=1800,
                            help="processor-time limit per SymbiYosys proof named as a row's test")
    run_parser.add_argument("--known", help="file of row ids that are known survivors, each with a reason")
    run_parser.add_argument("--jobs", type=int,
                            default=int(os.environ.get("PST_JOBS") or len(os.sched_getaffinity(0))),
                            help="builds, runs and proofs at once")

    place_parser = sub.add_parser("place", help="add a row on a chosen line")
    place_parser.add_argument("--file", required=True, help="RTL file, e.g. rtl/pst_l2_mshr.v")
    place_parser.add_argument("--line", type=int, required=True)
    place_parser.add_argument("--operator", required=True, choices=OPERATORS)
    place_parser.add_argument("--kind", default="control", choices=["control", "data"])
    place_parser.add_argument("--test", required=True,
                              help="test name, or formal:<dir>/<file>.sby[:task] for a proof")
    place_parser.add_argument("--out", default=TABLE)

    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "place":
        place(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
