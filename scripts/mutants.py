#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL mutants
# ============================================================================
import argparse
import collections
import concurrent.futures
import csv
import hashlib
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

TABLE = Path("dv/mutants/table.rst")
SEED = Path("dv/mutants/seed")
WORK = Path("build/mutants")
PROOFS = Path("build/eqy")
RESULTS = WORK / "results.csv"
KNOWN_ISSUES = "doc/known_issues.rst"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "target", "result", "note"]
PER_CLASS = 15
MAX_JOBS = 4
BASE_JOBS = 2
BUILD_TIMEOUT = 1800
PROOF_TIMEOUT = 600

PREAMBLE = """\
Every row of this table is a deliberate test bug, never a switch, parameter or
mode of the product. Each is applied only to a copy of the repository in
build/mutants/<id>/, where the named tests must fail. The rows were drawn with
shuf and committed before any was run. A row leaves the table only if it does
not build or its line is gone, and later draws only add rows.

.. csv-table:: Mutants
   :header: "id", "file", "line", "old", "new", "operator", "class", "target", "result", "note"
   :widths: 4, 12, 4, 24, 24, 8, 6, 10, 8, 10

"""

LIB_TARGETS = {
    "el_fifo": ["test-lib-fifo"],
    "el_fifo_sram": ["test-lib-fifo_sram", "test-lib-fifo_sram_asap7"],
    "el_ram_sp": ["test-lib-ram", "test-lib-ram_asap7"],
    "el_ram_1r1w": ["test-lib-ram", "test-lib-ram_asap7"],
    "el_rr_arb": ["test-lib-rr_arb"],
    "el_axi_arb": ["test-lib-axi_arb"],
}

# ----------------------------------------------------------------------------
# Line patterns
# ----------------------------------------------------------------------------
SKIP_RE = re.compile(
    r"^\s*(module|endmodule|function|endfunction|task|endtask|generate|endgenerate|"
    r"endcase|case|casez|casex|always|initial|for\b|input|output|inout|parameter|"
    r"localparam|genvar|integer|`|\.|\)|#|begin\b|end\b\s*$|else\s*(begin)?\s*$|"
    r"end\s+else\s*(begin)?\s*$|default\s*:\s*;)"
)
DECL_RE = re.compile(r"^\s*(wire|reg)\b")
IF_RE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
ASSIGN_RE = re.compile(
    r"^(\s*(?:[\w'.]+(?:\s*,\s*[\w'.]+)*\s*:\s*)?(?:assign\s+|(?:wire|reg)\b(?:\s*\[[^\]]*\])?\s*)?"
    r"(\{[^}]*\}|\w+)(?:\s*\[[^\]]*\])*\s*)(<=|=)(?!=)"
)
RESET_IF_RE = re.compile(r"if\s*\(\s*[!~]\s*rst_n\w*\s*\)\s*begin")
CONTROL_RE = re.compile(
    r"state|valid|vld|ready|rdy|_en$|_en_|enable|cnt|count|ptr|busy|pend|full|empty|grant|"
    r"req|ack|start|done|stall|hold|lock|fire|push|pop|credit|timer|idle|head|tail|inflight|"
    r"take|accept|last|first|sel|issue|kick|flush|clear|retry|wait|owner|alloc|free|phase|"
    r"mode|active|lost|room|hit|miss|match|error|drop|_we$|_we_|_re$"
)
FAILURE_RE = re.compile(r"^(?!make|verilator|c\+\+|build/).*(\bFAIL\b|Assertion failed|watchdog)", re.M)
HANDSHAKE_RE = re.compile(r"valid|ready|vld|rdy")
COMPARE_RE = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])")
CONST_RE = re.compile(r"(?<![\w'{])(\d+)'([dhb])([0-9a-fA-F_]+)(?!\w|\s*,)")
OPERATORS = ["invert-condition", "eq-to-ne", "compare-bound", "plus-to-minus", "drop-term",
             "swap-bit", "off-by-one", "stuck-handshake", "drop-reset"]


def sh(cmd, cwd=None, log=None, timeout=None):
    with open(log, "a") if log else open(os.devnull, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True, shell=isinstance(cmd, str))
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def sh_watch(cmd, cwd, log, timeout):
    # The target is stopped at its first failure line, which decides the result anyway
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
    start = time.time()
    while proc.poll() is None:
        time.sleep(1)
        late = timeout is not None and time.time() - start > timeout
        if late or FAILURE_RE.search(Path(log).read_text(errors="replace")):
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None if late else -signal.SIGKILL
    return proc.returncode


def code_end(text):
    return text.find("//") if "//" in text else len(text)


def paren_span(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return start, index
    return None


def region(text, kind):
    end = code_end(text)
    if kind == "if":
        span = paren_span(text, text.index("("))
        return (span[0] + 1, span[1]) if span else (text.index("(") + 1, end)
    match = ASSIGN_RE.match(text)
    return (match.end(), end) if match else (0, end)


def bracket_depths(text):
    depths, depth = [], 0
    for char in text:
        depth -= char in "]}"
        depths.append(depth)
        depth += char in "[{"
    return depths


# ----------------------------------------------------------------------------
# Fault operators: each returns the new line or None
# ----------------------------------------------------------------------------
def mutate(text, operator, kind, in_reset):
    start, end = region(text, kind)
    part = text[start:end]

    def splice(offset, length, new):
        return text[:start + offset] + new + text[start + offset + length:]

    if operator == "invert-condition" and kind == "if":
        span = paren_span(text, text.index("("))
        if span:
            return text[:span[0] + 1] + "!(" + text[span[0] + 1:span[1]] + ")" + text[span[1]:]
    if operator == "eq-to-ne":
        match = re.search(r"(?<![=!<>])(==|!=)(?!=)", part)
        if match:
            return splice(match.start(), 2, "!=" if match.group(1) == "==" else "==")
    if operator == "compare-bound":
        match = COMPARE_RE.search(part)
        if match:
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
            return splice(match.start(), len(match.group(1)), swap)
    if operator == "plus-to-minus":
        depths = bracket_depths(part)
        for index, char in enumerate(part):
            before = part[:index].rstrip()
            if char in "+-" and depths[index] == 0 and before and (before[-1].isalnum() or
                                                                   before[-1] in "_)]}") \
                    and part[index + 1:index + 2] not in (":", "+", "-", "="):
                return splice(index, 1, "-" if char == "+" else "+")
    if operator == "drop-term":
        matches = list(re.finditer(r"\s*(&&|\|\|)\s*", part))
        if matches:
            match, depth, index = matches[-1], 0, matches[-1].end()
            while index < len(part):
                char = part[index]
                if char in "([{":
                    depth += 1
                elif char in ")]}":
                    if depth == 0:
                        break
                    depth -= 1
                elif depth == 0 and (char in ";,?:" or part[index:index + 2] in ("&&", "||")):
                    break
                index += 1
            if part[match.end():index].strip():
                return splice(match.start(), index - match.start(), "")
    if operator == "swap-bit":
        match = re.search(r"(?<!\{)1'b[01](?!\s*,)", part)
        if match:
            return splice(match.start(), 4, "1'b1" if match.group(0) == "1'b0" else "1'b0")
    if operator == "off-by-one":
        for match in CONST_RE.finditer(part):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3)
            if width == 1:
                continue
            value = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
            value = value + 1 if value + 1 < (1 << width) else value - 1
            new = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
            return splice(match.start(), len(match.group(0)), f"{width}'{base}{new}")
    if operator == "stuck-handshake" and kind == "assign":
        match = ASSIGN_RE.match(text)
        value = text[match.end():code_end(text)].strip()
        if (HANDSHAKE_RE.search(match.group(2)) and value.endswith(";")
                and not re.fullmatch(r"1'b[01];", value)):
            return text[:match.end()] + " 1'b1;"
    if operator == "drop-reset" and in_reset and re.fullmatch(r"\s*\w+\s*<=\s*[^;]+;\s*",
                                                             text[:code_end(text)]):
        return ""
    return None


# ----------------------------------------------------------------------------
# Candidate lines of the committed RTL
# ----------------------------------------------------------------------------
def git(*args):
    return subprocess.run(["git", *args], check=True, capture_output=True, text=True).stdout


def rtl_files():
    return [name for name in git("ls-files", "rtl").split()
            if name.endswith(".v") and not name.startswith(("rtl/top/", "rtl/include/", "rtl/lib/asap7/"))]


def candidates(name):
    in_comment, reset_depth, pending = False, 0, None
    for number, raw in enumerate(git("show", f"HEAD:{name}").splitlines(), 1):
        text = raw
        if in_comment:
            if "*/" not in text:
                continue
            text, in_comment = " " * (text.index("*/") + 2) + text[text.index("*/") + 2:], False
        text = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group(0)), text)
        if "/*" in text:
            text, in_comment = text[:text.index("/*")], True
        code = text[:code_end(text)]
        for word in re.findall(r"\b(begin|end)\b", code) if reset_depth else []:
            reset_depth += 1 if word == "begin" else -1
            if reset_depth == 0:
                break
        in_reset = reset_depth > 0
        if RESET_IF_RE.search(code):
            reset_depth = 1
            continue
        if not code.strip() or SKIP_RE.match(code) or "$" in code:
            pending = None if code.rstrip().endswith(";") else pending
            continue
        kind = "if" if IF_RE.match(code) else "assign" if ASSIGN_RE.match(code) else "cont"
        if DECL_RE.match(code) and kind != "assign":
            continue
        if kind == "if" or in_reset:
            group = "control"
        elif kind == "assign":
            group = "control" if CONTROL_RE.search(ASSIGN_RE.match(code).group(2)) else "data"
        else:
            group = pending or "data"
        if kind != "cont":
            pending = group
        if code.rstrip().endswith(";") or code.rstrip().endswith("begin"):
            pending = None
        ops = [op for op in OPERATORS if mutate(code, op, kind, in_reset) is not None]
        if ops:
            yield number, raw, code, kind, in_reset, group, ops


def unit_targets(folder):
    database = subprocess.run(["make", "-pn"], cwd=folder, capture_output=True, text=True).stdout
    tests = set(re.findall(r"^(test-[\w-]+):(?!=)", database, re.M))
    xfail = set()
    for line in re.findall(r"^XFAIL :?= (.*)$", database, re.M):
        xfail |= {"test-" + name for name in line.split()}
    return sorted(tests - xfail)


def targets_of(name, tests):
    unit, module = name.split("/")[1], Path(name).stem
    if unit == "lib":
        return [test for test in LIB_TARGETS.get(module, []) if test in tests]
    return [test for test in tests if test.startswith(f"test-{unit}-")]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def literal(text):
    return f"``{text}``" if text.strip() else "(removed)"


def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().split(".. csv-table::", 1)[1].splitlines()
    body = [line[3:] for line in lines if line.startswith("   ") and not line.startswith("   :")]
    rows = []
    for cells in csv.reader(body, skipinitialspace=True):
        row = dict(zip(COLUMNS, cells))
        for key in ("old", "new"):
            row[key] = "" if row[key] == "(removed)" else row[key][2:-2]
        rows.append(row)
    return rows


def write_table(rows):
    buffer = io.StringIO()
    writer = csv.writer(buffer, lineterminator="\n")
    for row in rows:
        writer.writerow([literal(row[key]) if key in ("old", "new") else row[key] for key in COLUMNS])
    body = "".join("   " + line + "\n" for line in buffer.getvalue().splitlines())
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text(PREAMBLE + body)


def read_results():
    if not RESULTS.exists():
        return {}
    with open(RESULTS) as handle:
        return {row["id"]: row for row in csv.DictReader(handle)}


def draw(_args):
    rows = read_table()
    last = read_results()
    copy_tree(WORK / "draw", "HEAD")
    commit = git("rev-parse", "HEAD").strip()
    reference = git("log", "-1", "--format=%H", commit, "--", str(TABLE)).strip() or commit
    for row in rows:
        row["at"] = str(moved_line(row, reference, commit))
        if locate(WORK / "draw", row) is None:
            last[row["id"]] = {"result": "gone"}
    dropped = [row for row in rows if last.get(row["id"], {}).get("result") in ("no-build", "gone")]
    rows = [row for row in rows if row not in dropped]
    for row in rows:
        row["line"] = str(locate(WORK / "draw", row))
    used = {(row["file"], row["line"]) for row in rows}
    for row in dropped:
        print(f"removed {row['id']} ({last[row['id']]['result']}): {row['file']}:{row['line']}")
    tests = unit_targets(WORK / "draw")
    pool = {"control": {}, "data": {}}
    for name in rtl_files():
        for number, raw, code, kind, in_reset, group, ops in candidates(name):
            pool[group][f"{name}:{number}"] = (name, number, raw, code, kind, in_reset, ops)
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random_source"
    source.write_bytes(hashlib.shake_256(SEED.read_bytes()).digest(1 << 20))
    next_id = max([int(row["id"][1:]) for row in rows + dropped] + [0]) + 1
    for group in ("control", "data"):
        need = PER_CLASS - sum(row["class"] == group for row in rows)
        order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(pool[group]) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()
        for key in order:
            name, number, raw, code, kind, in_reset, ops = pool[group][key]
            if need <= 0:
                break
            if (name, str(number)) in used:
                continue
            digest = int(hashlib.sha256(f"{SEED.read_text().strip()}:{key}".encode()).hexdigest(), 16)
            operator = ops[digest % len(ops)]
            new = mutate(code, operator, kind, in_reset) + raw[len(code):]
            rows.append({"id": f"m{next_id:02d}", "file": name, "line": str(number),
                         "old": raw.strip(), "new": new.strip(), "operator": operator,
                         "class": group, "target": " ".join(targets_of(name, tests)) or "none",
                         "result": "not run", "note": ""})
            used.add((name, str(number)))
            next_id += 1
            need -= 1
    write_table(rows)
    print(f"{TABLE}: {len(rows)} rows")


# ----------------------------------------------------------------------------
# Runs on copies
# ----------------------------------------------------------------------------
def copy_tree(folder, commit, paths=""):
    if folder.exists():
        subprocess.run(["rm", "-rf", str(folder)], check=True)
    folder.mkdir(parents=True)
    subprocess.run(f"git archive {commit} {paths} | tar -x -C {folder}", shell=True, check=True)


def prerequisites(folder):
    database = subprocess.run(["make", "-pn"], cwd=folder, capture_output=True, text=True).stdout
    found = {}
    for target, deps in re.findall(r"^(test-[\w-]+):(?![=:])(.*)$", database, re.M):
        if ":=" not in deps and "=" not in deps.split()[:1]:
            found.setdefault(target, deps.split())
    return found


def run_targets(folder, targets, deps, log, limits, baseline=None):
    # Binaries are built before each target runs, so that a build failure is never a kill
    for target in targets:
        if sh(["make", "--no-print-directory", *deps[target]], folder, log, BUILD_TIMEOUT) != 0:
            return "no-build", target, 0
        if baseline and baseline.check(target) is None:
            return "not run", target, 0
        limit = baseline.check(target) if baseline else limits.get(target)
        # A FAIL line, a failed assertion or a watchdog is a failure even at exit status 0
        start, part = time.time(), Path(f"{log}.{target}")
        part.unlink(missing_ok=True)
        status = sh_watch(["stdbuf", "-oL", "-eL", "make", "--no-print-directory", target], folder, part, limit)
        text = part.read_text(errors="replace")
        with open(log, "a") as out:
            out.write(text)
        part.unlink()
        if status is None:
            return "timeout", target, time.time() - start
        if status != 0 or FAILURE_RE.search(text):
            return "killed", target, time.time() - start
    return "passed", "", 0


class Baseline:
    """Unit test targets on the unmutated copy, each run once, on first use"""

    def __init__(self, folder, deps):
        self.folder, self.deps, self.limits = folder, deps, {}
        self.guard, self.locks = threading.Lock(), collections.defaultdict(threading.Lock)

    def check(self, target):
        with self.guard:
            lock = self.locks[target.split("-")[1]]
        with lock:
            if target not in self.limits:
                log = WORK / "logs" / f"base-{target}.log"
                log.unlink(missing_ok=True)
                start = time.time()
                passed = target in self.deps and run_targets(
                    self.folder, [target], self.deps, log, {target: BUILD_TIMEOUT})[0] == "passed"
                self.limits[target] = 10 * (time.time() - start) + 120 if passed else None
            return self.limits[target]


def evidence(log):
    pattern = re.compile(r"\bFAIL\b|Assertion failed|watchdog|%Fatal|%Error(?!: Exiting)|Segmentation")
    for line in Path(log).read_text(errors="replace").splitlines():
        if pattern.search(line) and not line.startswith(("make", "verilator", "c++", "build/")):
            return line.strip()[:160]
    return ""


def moved_line(row, reference, commit):
    # The table's line numbers hold at the commit that last changed the table
    number = int(row["line"])
    offset = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@",
                            git("diff", "-U0", reference, commit, "--", row["file"]), re.M):
        start, removed, added = int(hunk.group(1)), int(hunk.group(2) or 1), int(hunk.group(3) or 1)
        if removed == 0 and start < number:
            offset += added
        elif removed and start + removed <= number:
            offset += added - removed
        elif removed and start <= number:
            return 0
    return number + offset


def locate(folder, row):
    lines = (folder / row["file"]).read_text().split("\n") if (folder / row["file"]).exists() else []
    number = int(row.get("at", row["line"])) - 1

    # Reformatting changes only the spacing, so the line is looked up without it
    def same(line):
        return line.split() == row["old"].split()

    if number >= len(lines) or number < 0 or not same(lines[number]):
        found = [index for index, line in enumerate(lines) if same(line)]
        if len(found) != 1:
            return None
        number = found[0]
    return number + 1


def apply(folder, row):
    number = locate(folder, row)
    if number is None:
        return None
    path = folder / row["file"]
    lines = path.read_text().split("\n")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] if row["new"] else ""
    path.write_text("\n".join(lines))
    return number


def ordered_targets(row):
    # The target that killed the row last time runs first
    targets = row["target"].split()
    last = re.match(r"killed \((\S+)\)", row["result"])
    if last and last.group(1) in targets:
        targets.remove(last.group(1))
        targets.insert(0, last.group(1))
    return targets


def prove(row, commit):
    folder = PROOFS / row["id"]
    log = PROOFS / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    script = f"dv/mutants/{row['id']}.ys"
    if subprocess.run(["git", "cat-file", "-e", f"{commit}:{script}"], capture_output=True).returncode:
        return None, None
    copy_tree(folder / "gold", commit, "rtl dv/mutants")
    copy_tree(folder / "gate", commit, "rtl")
    script = folder / "gold" / script
    line = apply(folder / "gate", row)
    if line is None:
        return "gone", None
    for name in (script, folder / "gold" / "dv" / "mutants" / "eq_reset.sv"):
        shutil.copy(name, folder)
    if sh(["yosys", "-q", "-s", script.name], folder, log, PROOF_TIMEOUT) != 0:
        return "unproved", line
    if not (folder / "miter.aig").exists():
        return "proved", line
    # A miter written as AIGER is proved by signal correspondence and induction
    sh(["yosys-abc", "-c", "read miter.aig; fold; strash; dprove"], folder, log, PROOF_TIMEOUT)
    text = log.read_text(errors="replace")
    return ("proved" if "Networks are equivalent" in text else "unproved"), line


def run_mutant(row, commit, deps, baseline):
    start = time.time()
    outcome, line = prove(row, commit)
    if outcome in ("gone", "proved"):
        return row["id"], outcome, "", "", time.time() - start, line
    folder = WORK / row["id"]
    log = WORK / "logs" / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    copy_tree(folder, commit)
    line = apply(folder, row)
    if line is None:
        return row["id"], "gone", "", "", 0, None
    outcome, target, _ = run_targets(folder, ordered_targets(row), deps, log, {}, baseline)
    result = {"passed": "survived"}.get(outcome, outcome)
    if result in ("killed", "no-build"):
        subprocess.run(["rm", "-rf", str(folder)])
    proof = evidence(log) if result == "killed" else "fails on the unmutated tree" if result == "not run" else ""
    return row["id"], result, target, proof, time.time() - start, line


def record(_args):
    # Results of the last run written into the table
    results = read_results()
    rows = read_table()
    for row in rows:
        if row["id"] in results and results[row["id"]]["result"] != "waived":
            last = results[row["id"]]
            row["result"] = f"{last['result']} ({last['target']})" if last["result"] == "killed" else last["result"]
            row["line"] = last.get("line") or row["line"]
    write_table(rows)
    return 0


def known_issues(commit):
    # Row ids named in the weaknesses section of the committed known-issues list
    text = subprocess.run(["git", "show", f"{commit}:{KNOWN_ISSUES}"], capture_output=True,
                          text=True).stdout
    section = re.search(r"^3\.[^\n]*\n(.*?)(?=^\d+\.\s|\Z)", text, re.M | re.S)
    return set(re.findall(r"\bm\d{2,}\b", section.group(1))) if section else set()


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split()]
    commit = git("rev-parse", "HEAD").strip()
    (WORK / "logs").mkdir(parents=True, exist_ok=True)
    base = WORK / "base"
    copy_tree(base, commit)
    deps = prerequisites(base)
    baseline = Baseline(base, deps)
    reference = git("log", "-1", "--format=%H", commit, "--", str(TABLE)).strip() or commit
    for row in rows:
        row["at"] = str(moved_line(row, reference, commit))
    print(f"commit {commit[:12]}, {len(rows)} rows", flush=True)

    # The unmutated copy starts with the first target of each row, one job per unit
    first = collections.defaultdict(set)
    proofs = set(git("ls-tree", "--name-only", commit, "dv/mutants/").split())
    for row in rows:
        targets = ordered_targets(row)
        if targets and targets[0] in deps and f"dv/mutants/{row['id']}.ys" not in proofs:
            first[targets[0].split("-")[1]].add(targets[0])
    results = {row["id"]: (row["id"], "not run", "", "no unit test target", 0, None)
               for row in rows if row["target"] == "none"}
    # A waived row passes whatever its tests do, so CI does not run it
    if args.ci:
        results.update({row["id"]: (row["id"], "waived", "", "", 0, None)
                        for row in rows if row["note"].startswith("waived")})
    # The longest rows of the last run start first
    last = read_results()
    active = sorted((row for row in rows if row["id"] not in results),
                    key=lambda row: -float(last.get(row["id"], {}).get("seconds") or 0))
    with concurrent.futures.ThreadPoolExecutor(BASE_JOBS) as base_pool, \
            concurrent.futures.ThreadPoolExecutor(min(args.jobs, MAX_JOBS)) as pool:
        # The units of the longest rows start first
        cost = collections.Counter()
        for row in active:
            unit = row["file"].split("/")[1]
            cost[unit] = max(cost[unit], float(last.get(row["id"], {}).get("seconds") or 0))
        for unit in sorted(first, key=lambda unit: -cost[unit]):
            base_pool.submit(lambda names: [baseline.check(name) for name in sorted(names)], first[unit])
        jobs = [pool.submit(run_mutant, row, commit, deps, baseline) for row in active]
        for job in concurrent.futures.as_completed(jobs):
            outcome = job.result()
            results[outcome[0]] = outcome
            print(f"{outcome[0]} {outcome[1]} {outcome[2]} {outcome[4]:.0f}s {outcome[3]}", flush=True)

    with open(RESULTS, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "result", "target", "evidence", "seconds", "line"])
        for ident in sorted(results):
            writer.writerow([*results[ident][:4], f"{results[ident][4]:.0f}", results[ident][5] or ""])
    if args.record:
        record(args)

    outcome = {ident: results[ident][1] for ident in results}
    survivors = [row for row in rows if outcome[row["id"]] in ("survived", "timeout", "waived")]
    waived = [row for row in survivors if row["note"].startswith("waived")]
    listed = known_issues(commit)
    known = [row["id"] for row in survivors if row not in waived and row["id"] in listed]
    open_rows = [row["id"] for row in survivors if row not in waived and row["id"] not in listed]
    other = [f"{ident} {outcome[ident]}" for ident in sorted(outcome) if outcome[ident] not in
             ("killed", "survived", "timeout", "proved", "waived")]
    print(f"mutants: {list(outcome.values()).count('killed')} killed, {len(survivors) - len(waived)} "
          f"survived, {list(outcome.values()).count('proved')} proved, {len(waived)} waived")
    print(f"known issues: {' '.join(known) or 'none'}; open survivors: {' '.join(open_rows) or 'none'}; "
          f"not counted: {', '.join(other) or 'none'}")
    failed = open_rows or len(waived) > 2 or (not args.ci and other)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="one-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("draw")
    commands.add_parser("record")
    runner = commands.add_parser("run")
    runner.add_argument("--ci", action="store_true", help="rows of units whose tests pass")
    runner.add_argument("--record", action="store_true", help="write results into the table")
    runner.add_argument("--ids", default="", help="space-separated row ids")
    runner.add_argument("--jobs", type=int, default=MAX_JOBS)
    args = parser.parse_args()
    return {"draw": draw, "record": record, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
