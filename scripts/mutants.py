#!/usr/bin/env python3
"""One-line RTL faults: draw them into a mutant table, run them, re-find moved rows, prune dead ones."""

import argparse
import concurrent.futures
import csv
import os
import re
import select
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FIELDS = ["id", "unit", "file", "line", "operator", "old", "new", "test", "waiver"]

# Each block has a table of its own, and its test names carry the block's folder
BLOCKS = {
    "tracker": {
        "table": "dv/mutants/table.csv", "work": "build/mutants", "file_list": "rtl/pst_top.f",
        "prefix": "pst_", "id": "m", "unit_tests": "dv/unit", "cases": "dv/tests/cases",
        "test_prefix": "",
        "units": ["csr", "rdma", "band", "corr", "wstat", "norm", "peak", "wdma"],
        "shared": {"pst_pkg", "pst_top", "pst_ram_sp", "pst_reset_sync"},
    },
    "bf": {
        "table": "dv/mutants/bf_table.csv", "work": "build/bf-mutants",
        "file_list": "rtl/pst_bf_top.f", "prefix": "pst_bf_", "id": "b",
        "unit_tests": "dv/bf/unit", "cases": "dv/tests/cases/bf", "test_prefix": "bf/",
        "units": ["csr", "seq", "rdma", "chbuf", "seed", "lane", "sum", "wdma"],
        "shared": {"pst_bf_pkg", "pst_bf_top", "pst_ram_sp", "pst_reset_sync", "pst_fifo"},
        # A unit without a testbench of its own runs the small cases that reach its lines
        "unit_cases": {
            "csr": "refused_pushes completions_unread tables_rewritten reset_traffic error_abort",
            "seq": "small_one_angle small_partial_group small_short_band error_abort tables_rewritten "
                   "write_backpressure",
            "rdma": "geom_record_ends error_read_mid_band error_read_first_window small_one_angle",
            "chbuf": "small_one_angle small_short_band geom_steer_plus20",
            "seed": "small_one_angle small_partial_group geom_limits",
            "wdma": "small_partial_group small_one_line error_write error_abort",
        },
    },
}
BLOCK = BLOCKS["tracker"]
TABLE = ROOT / BLOCK["table"]
WORK = ROOT / BLOCK["work"]
UNITS = BLOCK["units"]
COPIED = ["Makefile", "rtl", "dv", "scripts", "tools", "lint", "syn"]
MAX_WAIVED = 2
PROOF_TIMEOUT = 600

# A waiver that starts so names the equivalence proof that make mutants runs on the mutated copy
PROVED = re.compile(r"^Proved equivalent by (\S+): ")

# Only these verdicts of scripts/run-test count as a kill
KILL_VERDICTS = ("FAIL exit", "FAIL no-pass-line", "FAIL check")

# A statement line is control logic when it branches or names handshake or sequencing state, and
# datapath when it does neither and its right-hand side has an arithmetic or bitwise operator.
# Reset branches are left out of both.
RESET = re.compile(r"\brst_\w*n\b")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_\w*n\s*\)")
CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|\?|"
    r"(state|valid|ready|count|last|first|busy|idle|done|error|abort|start|full|empty|"
    r"credit|pending|stall|enable|ptr|slot)",
    re.IGNORECASE,
)
DATA_OPERATORS = re.compile(r"[-+*^&|~]|<<|>>")
BLOCK_START = re.compile(r"^\s*(always_ff|always_comb|always_latch|always)\b")
ASSIGN = re.compile(r"^\s*assign\b")
INSTANCE = re.compile(r"^\s*(pst_\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)
SIZED = re.compile(r"\b(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b")
PLAIN = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")


def design_files():
    """The files of the block's file list, keyed by module name."""
    files = {}
    for line in (ROOT / BLOCK["file_list"]).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            files[Path(line).stem] = line
    return files


def unit_files():
    """Each unit's own RTL file and the files of the modules it instantiates."""
    files = design_files()
    shared = BLOCK["shared"]
    owner = {}
    for unit in UNITS:
        stack = [BLOCK["prefix"] + unit]
        while stack:
            module = stack.pop()
            if module in owner or module in shared or module not in files:
                continue
            owner[module] = unit
            text = (ROOT / files[module]).read_text()
            stack += [name for name in INSTANCE.findall(text) if name != module]
    return {files[module]: unit for module, unit in owner.items()}


def code_part(line):
    return line.split("//")[0]


def statement_lines(path):
    """Line numbers inside always blocks and continuous assignments, less the reset branches."""
    lines = (ROOT / path).read_text().splitlines()
    inside = set()
    depth = 0
    in_block = False
    in_comment = False
    reset_depth = None
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_comment = False
        if "/*" in text and "*/" not in text:
            in_comment = True
            text = text.split("/*", 1)[0]
        text = code_part(text)
        if ASSIGN.match(text):
            inside.add(number)
            continue
        if not in_block and BLOCK_START.match(text):
            in_block = True
            depth = 0
            opened = False
        if not in_block:
            continue
        if reset_depth is None and RESET_BRANCH.search(text):
            reset_depth = depth
        if reset_depth is None:
            inside.add(number)
        words = re.findall(r"\b(begin|end|case|casez|casex|endcase)\b", text)
        for word in words:
            depth += 1 if word in ("begin", "case", "casez", "casex") else -1
            opened = True
            if word == "end" and depth == reset_depth:
                reset_depth = None
        if reset_depth == depth and not words and text.rstrip().endswith(";"):
            reset_depth = None
        if reset_depth is None and not RESET_BRANCH.search(text):
            inside.add(number)
        if depth <= 0 and (opened or text.rstrip().endswith(";")):
            in_block = False
            reset_depth = None
    return lines, inside


def split_statement(text):
    """Splits a statement into (head, assignment operator, right-hand side) at depth 0."""
    depth = 0
    index = 0
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            pair = text[index:index + 2]
            if pair == "<=":
                return text[:index], pair, text[index + 2:]
            if char == "=" and pair != "==" and text[index - 1:index] not in ("=", "!", "<", ">"):
                return text[:index], "=", text[index + 1:]
        index += 1
    return text, "", ""


def mutable_spans(text):
    """Spans of the line a fault may touch: the condition of an if and any right-hand side."""
    spans = []
    match = re.search(r"\bif\s*\(", text)
    if match:
        depth = 0
        for index in range(match.end() - 1, len(text)):
            if text[index] == "(":
                depth += 1
            elif text[index] == ")":
                depth -= 1
                if depth == 0:
                    spans.append((match.end(), index))
                    break
        rest_start = spans[-1][1] + 1 if spans else len(text)
    else:
        rest_start = 0
    head, operator, rhs = split_statement(text[rest_start:])
    if operator:
        start = rest_start + len(head) + len(operator)
        spans.append((start, start + len(rhs)))
    return spans


def replace_first(text, spans, pattern, replacement):
    for start, end in spans:
        for match in re.finditer(pattern, text[start:end]):
            new = replacement(match) if callable(replacement) else replacement
            if new is None:
                continue
            begin = start + match.start()
            return text[:begin] + new + text[start + match.end():]
    return None


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def mutate_constant(text, spans):
    for start, end in spans:
        for match in list(SIZED.finditer(text[start:end])) + list(PLAIN.finditer(text[start:end])):
            begin = start + match.start()
            if not outside_brackets(text, begin):
                continue
            if match.re is SIZED:
                width, signed, base, digits = match.groups()
                radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
                value = int(digits.replace("_", ""), radix)
                value = value - 1 if value > 0 else value + 1
                formatted = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]
                new = f"{width}'{signed}{base}{formatted}"
            else:
                value = int(match.group(1))
                new = str(value - 1 if value > 0 else value + 1)
            return text[:begin] + new + text[start + match.end():]
    return None


def invert_if(text, spans):
    match = re.search(r"\bif\s*\(", text)
    if not match or not spans or spans[0][0] != match.end():
        return None
    start, end = spans[0]
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def stuck_bit(text, spans):
    head, operator, rhs = split_statement(text)
    if not operator or not rhs.rstrip().endswith(";"):
        return None
    # An enumerated state or a named constant takes no integer value
    if "state" in head or re.fullmatch(r"\s*[A-Z][A-Z0-9_]*\s*;\s*", rhs):
        return None
    value = rhs.rstrip()[:-1].strip()
    return f"{head}{operator} ({value}) | 1'b1;"


BINARY = r"(?<=[\w)\]}'])\s*"
OPERATORS = {
    "eq-ne": lambda t, s: replace_first(t, s, r"==|!=", lambda m: "!=" if m.group() == "==" else "=="),
    "lt-le": lambda t, s: replace_first(
        t, s, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
        lambda m: {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group()]),
    "invert-if": invert_if,
    "constant": mutate_constant,
    "and-or": lambda t, s: replace_first(
        t, s, BINARY + r"(&&|\|\||&|\|)(?![&|=])",
        lambda m: m.group().replace(m.group(1), {"&&": "||", "||": "&&", "&": "|", "|": "&"}[m.group(1)])),
    "drop-term": lambda t, s: replace_first(
        t, s, r"\s*(\+|-|&&|\|\||&|\||\^)\s*[\w.]+(\[[^\]]*\])*(?=\s*[;)])", ""),
    "plus-minus": lambda t, s: replace_first(
        t, s, BINARY + r"([+-])(?![+-:])",
        lambda m: m.group().replace(m.group(1), "-" if m.group(1) == "+" else "+")),
    "shift": lambda t, s: replace_first(t, s, r"<<|>>", lambda m: ">>" if m.group() == "<<" else "<<"),
    "stuck-bit": stuck_bit,
}


def faults(text):
    """Every operator that changes the line, with the new text."""
    spans = mutable_spans(text)
    found = {}
    if not spans:
        return found
    for name, operator in OPERATORS.items():
        new = operator(text, spans)
        if new is not None and new != text:
            found[name] = new
    return found


def candidate_pools(taken):
    """Control and datapath lines of every unit, less those already in the table."""
    control, datapath = [], []
    for path, unit in sorted(unit_files().items()):
        lines, inside = statement_lines(path)
        for number in sorted(inside):
            text = lines[number - 1]
            code = code_part(text).strip()
            if (path, number) in taken or not code or code in ("begin", "end", "else", "endcase"):
                continue
            if RESET.search(code):
                continue
            if not faults(code_part(text)):
                continue
            entry = f"{path}:{number}"
            if CONTROL_WORDS.search(code):
                control.append(entry)
            elif DATA_OPERATORS.search(re.sub(r"\[[^\]]*\]", "", split_statement(code)[2])):
                datapath.append(entry)
    return control, datapath


def shuf(items, count):
    if not items or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def default_test(path, unit):
    """The unit tests whose file list holds the file, or else the unit's cases or every case."""
    tests = []
    for file_list in sorted((ROOT / BLOCK["unit_tests"]).glob("*/tb.f")):
        listed = [line.strip().removeprefix("./") for line in file_list.read_text().splitlines()]
        if path in listed:
            tests.append(f"{BLOCK['test_prefix']}unit/{file_list.parent.name}")
    cases = BLOCK.get("unit_cases", {}).get(unit)
    if not tests and cases:
        tests = [f"{BLOCK['test_prefix']}case/{case}" for case in cases.split()]
    return " ".join(tests) or f"{BLOCK['test_prefix']}case/*"


def is_control(text):
    return bool(CONTROL_WORDS.search(code_part(text)))


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    control, datapath = candidate_pools(taken)

    # Half the table is control logic, so a draw tops up whichever half is short
    control_rows = sum(1 for row in rows if is_control(row["old"]))
    control_count = min(args.count, max(0, (len(rows) + args.count) // 2 - control_rows))
    if len(control) < control_count or len(datapath) < args.count - control_count:
        sys.exit(f"too few candidate lines: {len(control)} control, {len(datapath)} datapath")
    picked = shuf(control, control_count) + shuf(datapath, args.count - control_count)
    owners = unit_files()
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    prefix = BLOCK["id"]
    for entry in picked:
        path, number = entry.rsplit(":", 1)
        old = (ROOT / path).read_text().splitlines()[int(number) - 1]
        options = faults(code_part(old))
        operator = shuf(sorted(options), 1)[0]
        rows.append({
            "id": f"{prefix}{next_id:02d}", "unit": owners[path], "file": path, "line": number,
            "operator": operator, "old": old.strip(), "new": options[operator].strip(),
            "test": default_test(path, owners[path]), "waiver": "",
        })
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} lines into {TABLE.relative_to(ROOT)}, {len(rows)} rows in all")


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, target / name)


def file_lines(path):
    source = ROOT / path
    return [text.strip() for text in source.read_text().splitlines()] if source.is_file() else []


def matches(row):
    """True when the row's recorded line holds exactly its old text."""
    lines = file_lines(row["file"])
    line = int(row["line"]) if row["line"].isdigit() else 0
    return 0 < line <= len(lines) and lines[line - 1] == row["old"]


def full_size_cases():
    """Cases that run only at the full size, which no mutant run may take."""
    found = set()
    for case in (ROOT / BLOCK["cases"]).glob("*.json"):
        if re.search(r'"size"\s*:\s*"full"', case.read_text()):
            found.add(f"{BLOCK['test_prefix']}case/{case.stem}")
    return found


def expand_tests(row):
    cases = sorted(p.stem for p in (ROOT / BLOCK["cases"]).glob("*.json"))
    every = f"{BLOCK['test_prefix']}case/*"
    full = full_size_cases()
    tests = []
    for test in row["test"].split():
        if test == every:
            tests += [t for t in (f"{BLOCK['test_prefix']}case/{c}" for c in cases) if t not in full]
        else:
            tests.append(test)
    return tests


class Slots:
    """Job slots of a calling make's job server, or a plain count when there is none.

    Under make -j the script holds one slot of its own and takes a token for every further test
    or mutant it runs at once, so it shares the cores with the targets beside it.
    """

    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        try:
            if fifo:
                self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK)
            elif pipe:
                os.fstat(int(pipe.group(2)))
                self.read_fd = os.open(f"/proc/self/fd/{pipe.group(1)}", os.O_RDONLY | os.O_NONBLOCK)
                self.write_fd = int(pipe.group(2))
        except OSError:
            self.read_fd = self.write_fd = None
        self.shared = self.read_fd is not None
        self.count = threading.Semaphore(jobs)

    def take(self):
        # A worker waits for the own slot and a token at once. Blocked on the job server alone, two
        # scripts under make -j2 each held a slot, left it idle and waited for the other's.
        self.count.acquire()
        while True:
            with self.lock:
                if self.own_free or not self.shared:
                    self.own_free = False
                    return b""
            ready, _, _ = select.select([self.read_fd], [], [], 0.2)
            if ready:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, token):
        if token:
            os.write(self.write_fd, token)
        else:
            with self.lock:
                self.own_free = True
        self.count.release()


def run_tests(tree, tests, sim, timeout):
    """Runs the tests in a tree and returns each verdict."""
    results = [f"build/tests/{sim}/{test}.result" for test in tests]
    # A mutant needs no coverage data, so Verilator runs take the plain build
    command = ["make", "-C", str(tree), "--no-print-directory", f"SIMS={sim}", "TEST_COVERAGE=",
               f"TEST_TIMEOUT={timeout}", "BUILD=build"] + results
    subprocess.run(command, capture_output=True, text=True)
    verdicts = {}
    for test, result in zip(tests, results):
        path = tree / result
        verdicts[test] = path.read_text().strip() if path.exists() else "FAIL no verdict"
    return verdicts


def run_proof(row, tree):
    """Runs the row's equivalence proof with the original RTL in gold/ and the mutated RTL in gate/."""
    name = PROVED.match(row["waiver"]).group(1)
    proof = ROOT / name
    if proof.suffix != ".eqy" or not proof.is_file():
        return "unproved", f"no equivalence proof at {name}"
    folder = tree / "proof"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir()
    shutil.copytree(ROOT / "rtl", folder / "gold")
    shutil.copytree(tree / "rtl", folder / "gate")
    log = folder / "eqy.log"
    try:
        with log.open("w") as handle:
            result = subprocess.run(["eqy", "-f", "-d", "eqy", str(proof)], cwd=folder, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT)
    except FileNotFoundError:
        return "unproved", "the equivalence checker eqy is not installed"
    except subprocess.TimeoutExpired:
        return "unproved", f"no verdict within {PROOF_TIMEOUT} s, see {log.relative_to(ROOT)}"
    if result.returncode == 0 and (folder / "eqy/PASS").exists():
        return "proved", ""
    verdicts = [verdict for verdict in ("FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if (folder / "eqy" / verdict).exists()]
    return "unproved", f"{' '.join(verdicts) or 'no verdict'}, see {log.relative_to(ROOT)}"


def run_mutant(row, tests, sim, timeout):
    line = int(row["line"])
    tree = WORK / row["id"]
    copy_tree(tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
    lines[line - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # The tests run in the row's order and the first kill ends the row, so a row names its
    # cheapest killing test first. A mutant that does not build fails every test alike.
    verdicts = {}
    for test in tests:
        verdicts.update(run_tests(tree, [test], sim, timeout))
        if verdicts[test].startswith(KILL_VERDICTS + ("FAIL build",)):
            break
    killers = [test for test, verdict in verdicts.items() if verdict.startswith(KILL_VERDICTS)]
    if killers and PROVED.match(row["waiver"]):
        return "error", f"killed by {' '.join(killers)} although its waiver says proved equivalent", line
    if killers:
        return "killed", " ".join(killers), line
    for status, prefix in (("nobuild", "FAIL build"), ("timeout", "FAIL timeout")):
        if any(verdict.startswith(prefix) for verdict in verdicts.values()):
            return status, "", line
    if all(verdict == "PASS" for verdict in verdicts.values()):
        if PROVED.match(row["waiver"]):
            return (*run_proof(row, tree), line)
        return ("waived" if row["waiver"] else "survived"), "", line
    return "error", "; ".join(f"{t}: {v}" for t, v in verdicts.items()), line


def run(args):
    rows = read_table()
    units = [unit.removeprefix(BLOCK["prefix"]) for unit in args.units.split()]
    if not units:
        sys.exit("no unit given (UNITS=\"...\")")
    if not rows:
        sys.exit(f"{TABLE.relative_to(ROOT)} has no mutants")
    missing = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
    if missing:
        sys.exit(f"no mutant in the table for: {' '.join(missing)}")
    selected = [row for row in rows if row["unit"] in units]
    failed = False
    waivers = sum(1 for row in rows if row["waiver"] and not PROVED.match(row["waiver"]))
    if waivers > MAX_WAIVED:
        print(f"{waivers} mutants are waived by reasoning, at most {MAX_WAIVED} may be")
        failed = True

    # A row runs only where its file, line and text match exactly
    block = "" if BLOCK is BLOCKS["tracker"] else " --block bf"
    moved = [row for row in selected if not matches(row)]
    for row in moved:
        print(f"{row['id']}: {row['file']}:{row['line']} does not hold its text")
    if moved:
        print(f"rows whose line has moved are re-found by: python3 scripts/mutants.py{block} refind")
        failed = True

    full = full_size_cases()
    for row in selected:
        named = sorted(set(expand_tests(row)) & full)
        if named:
            print(f"{row['id']}: full-size cases are not run on mutants: {' '.join(named)}")
            failed = True
    if failed:
        print("mutants: the table is not fit to run, no mutant was run")
        return 1

    # Baseline and time limits, the tests run side by side
    tests = sorted({test for row in selected for test in expand_tests(row)})
    copy_tree(WORK / "base")
    limits, broken = {}, set()

    slots = Slots(args.jobs)

    def baseline(test):
        token = slots.take()
        try:
            start = time.monotonic()
            verdict = run_tests(WORK / "base", [test], args.sim, args.timeout)[test]
            return test, verdict, time.monotonic() - start
        finally:
            slots.give(token)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, verdict, seconds in pool.map(baseline, tests):
            limits[test] = max(120, int(4 * seconds))
            if verdict != "PASS":
                print(f"baseline {args.sim}/{test}: {verdict}")
                broken.add(test)
    if broken:
        print("mutants: the baseline fails, no mutant was run")
        return 1

    def one(row):
        row_tests = expand_tests(row)
        if not row_tests:
            return row, "error", "no test", row["line"]
        timeout = max(limits[test] for test in row_tests)
        token = slots.take()
        try:
            return (row, *run_mutant(row, row_tests, args.sim, timeout))
        finally:
            slots.give(token)

    # Longest rows first, so that no worker is left with a long one at the end
    def cost(row):
        return sum(limits.get(test, 0) for test in expand_tests(row))

    selected.sort(key=cost, reverse=True)
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, detail, line in pool.map(one, selected):
            outcomes.append((row, status, detail))
            where = f"{row['file']}:{line}"
            note = f" by {detail}" if status == "killed" else (f" ({detail})" if detail else "")
            print(f"{row['id']} {row['unit']:5} {where:28} {row['operator']:10} {status}{note}")

    counts = {}
    for _, status, _ in outcomes:
        counts[status] = counts.get(status, 0) + 1
    with (WORK / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "status", "detail"])
        writer.writerows((row["id"], status, detail) for row, status, detail in outcomes)
    if counts.get("nobuild"):
        print(f"rows that do not build leave the table: python3 scripts/mutants.py{block} prune")
    summary = ", ".join(f"{counts.get(s, 0)} {s}" for s in
                        ("killed", "proved", "waived", "survived", "unproved", "timeout", "nobuild",
                         "error"))
    print(f"mutants: {summary}")
    failed |= any(status not in ("killed", "proved", "waived") for _, status, _ in outcomes)
    return 1 if failed else 0


def refind(args):
    """Moves each row to the one line of its file that holds its text."""
    rows = read_table()
    files = design_files().values()
    failures = 0
    moved = 0
    for row in rows:
        found = [n for n, text in enumerate(file_lines(row["file"]), 1) if text == row["old"]]
        path = row["file"]
        if not found:
            # The text may have gone to another file of the block
            elsewhere = [(other, n) for other in files if other != row["file"]
                         for n, text in enumerate(file_lines(other), 1) if text == row["old"]]
            if len(elsewhere) == 1:
                path, line = elsewhere[0]
                found = [line]
            elif elsewhere:
                print(f"{row['id']}: text gone from {row['file']} and found in "
                      f"{len(elsewhere)} places: {' '.join(f'{f}:{n}' for f, n in elsewhere)}")
                failures += 1
                continue
            else:
                print(f"{row['id']}: text gone from {row['file']}: {row['old']}")
                failures += 1
                continue
        if len(found) > 1:
            print(f"{row['id']}: text not unique in {path}, lines {' '.join(map(str, found))}")
            failures += 1
            continue
        if (path, str(found[0])) != (row["file"], row["line"]):
            print(f"{row['id']}: {row['file']}:{row['line']} -> {path}:{found[0]}")
            row["file"], row["line"] = path, str(found[0])
            moved += 1
    write_table(rows)
    print(f"refind: {len(rows) - failures} rows found, {moved} moved, {failures} failed")
    return 1 if failures else 0


def prune(args):
    """Drops the rows that did not build in the last run and those whose text is in no file."""
    results = WORK / "results.csv"
    if not results.exists():
        sys.exit("no results to prune by; run make mutants first")
    with results.open(newline="") as handle:
        dead = {row["id"] for row in csv.DictReader(handle) if row["status"] == "nobuild"}
    rows = read_table()
    texts = {text for path in design_files().values() for text in file_lines(path)}
    dead |= {row["id"] for row in rows if row["old"] not in texts}
    kept = [row for row in rows if row["id"] not in dead]
    write_table(kept)
    print(f"removed {len(rows) - len(kept)} rows: {' '.join(sorted(dead)) or 'none'}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="tracker")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw new lines and add their rows")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.set_defaults(action=draw)
    run_parser = commands.add_parser("run", help="run the mutants of some units")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--sim", default="simulator")
    run_parser.add_argument("--timeout", type=int, default=1200)
    run_parser.set_defaults(action=run)
    refind_parser = commands.add_parser("refind", help="move each row to the line that holds its text")
    refind_parser.set_defaults(action=refind)
    prune_parser = commands.add_parser("prune", help="drop rows that did not build or are gone")
    prune_parser.set_defaults(action=prune)
    args = parser.parse_args()
    global BLOCK, TABLE, WORK, UNITS
    BLOCK = BLOCKS[args.block]
    TABLE = ROOT / BLOCK["table"]
    WORK = ROOT / BLOCK["work"]
    UNITS = BLOCK["units"]
    sys.exit(args.action(args))


if __name__ == "__main__":
    main()
