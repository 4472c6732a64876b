#!/usr/bin/env python3
# ============================================================================
# mutants.py : mutant table, line lookup and draw
# ============================================================================
import csv
import hashlib
import io
import re
import subprocess
import sys
from pathlib import Path

TABLE = "dv/mutants/table.rst"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "target", "result", "note"]
# Declarations, loop headers, the reset condition and simulation code
SKIP = re.compile(r"^\s*(input|output|inout|parameter|localparam|module|function|task|for\b|`)|"
                  r"[$]|/\*|;.*;|\(\s*!\s*rst_n\w*\s*\)")
SWAP = {"==": "!=", "!=": "==", "+": "-", "-": "+", "&": "|", "|": "&", "1'b0": "1'b1", "1'b1": "1'b0"}


# ----------------------------------------------------------------------------
# Fault operators: class, name, pattern, replacement of the first match
# ----------------------------------------------------------------------------
OPERATORS = [
    ("control", "invert-condition", r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?\s*)$", r"\1!(\2)\3"),
    ("control", "eq-to-ne", r"(?<![=!<>])[=!]=(?!=)", lambda match: SWAP[match.group(0)]),
    ("control", "compare-bound", r"(?<=\s)([<>])(?=\s)", r"\1="),
    ("control", "drop-term", r"\s*(&&|\|\|)\s*!?[\w.]+(\[[^\]]*\])?(?=\s*[);])", ""),
    ("control", "stuck-handshake", r"^(\s*(?:assign\s+)?\w*(valid|ready)\w*\s*<?=)(?!\s*1'b1;)\s*[^;]+;",
     r"\g<1> 1'b1;"),
    # replication counts, as in {(W - 1) {1'b0}}, are left alone
    ("data", "plus-to-minus", r"(?<=[\w)\]}] )[-+](?= )(?![^(]*\)\s*\{)", lambda match: SWAP[match.group(0)]),
    ("data", "and-to-or", r"(?<= )[&|](?= )", lambda match: SWAP[match.group(0)]),
    ("data", "swap-bit", r"(?<![\w'{])1'b[01](?!\w)", lambda match: SWAP[match.group(0)]),
    ("data", "off-by-one", r"(?<![\w'])([2-9]|\d\d+)'d(\d+)\b",
     lambda match: f"{match.group(1)}'d{(int(match.group(2)) + 1) % (1 << int(match.group(1)))}"),
]


def git(*args):
    return subprocess.run(["git", *args], capture_output=True, text=True).stdout


# ----------------------------------------------------------------------------
# Table, row lines and results
# ----------------------------------------------------------------------------
def read_rows(text):
    body = [line[3:] for line in text.split(".. csv-table::", 1)[1].splitlines()
            if line.startswith("   ") and not line.startswith("   :")]
    rows = [dict(zip(COLUMNS, cells)) for cells in csv.reader(body, skipinitialspace=True)]
    for row in rows:
        row["old"], row["new"] = (row[key][2:-2] if row[key].startswith("``") else "" for key in ("old", "new"))
    return rows


def format_rows(rows):
    buffer = io.StringIO()
    for row in rows:
        cells = dict(row, old=f"``{row['old']}``", new=f"``{row['new']}``" if row["new"] else "(removed)")
        csv.writer(buffer, lineterminator="\n").writerow([cells[key] for key in COLUMNS])
    return "".join("   " + line + "\n" for line in buffer.getvalue().splitlines())


def results(folder, ids):
    # A stamp holds the result, the target that decided it and its evidence
    return {ident: (Path(folder, f"{ident}.result").read_text().split(None, 2) + ["", ""])[:3] for ident in ids}


def locate(row, commit):
    # The line number holds at the commit that last wrote the row, and git
    # blame carries it forward; a line that blame loses is found by its text
    same = [number for number, text in enumerate(git("show", f"{commit}:{row['file']}").split("\n"), 1)
            if text.split() == row["old"].split()]
    written = git("log", "-1", "--format=%H", f"-G^   {row['id']},", commit, "--", TABLE).strip()
    blame = git("blame", "-s", "-n", f"{written}..{commit}", "--", row["file"]) if written else ""
    for before, after in re.findall(r"^\^\w+\s+(\d+)\s+(\d+)\)", blame, re.M):
        if before == row["line"] and int(after) in same:
            return int(after)
    return same[0] if len(same) == 1 else None


def apply(commit, ident, tree):
    row = next(row for row in read_rows(git("show", f"{commit}:{TABLE}")) if row["id"] == ident)
    number = locate(row, commit)
    if number:
        lines = Path(tree, row["file"]).read_text().split("\n")
        indent = re.match(r"\s*", lines[number - 1]).group(0)
        lines[number - 1] = indent + row["new"] if row["new"] else ""
        Path(tree, row["file"]).write_text("\n".join(lines))
    print(f"{row['file']}:{number}" if number else "gone")


def rows():
    table = read_rows(sys.stdin.read())
    print("MUTANT_ROWS :=", " ".join(row["id"] for row in table))
    for row in table:
        print(f"MUTANT_TESTS_{row['id']} :=", row["target"].replace("none", ""))


def summary(folder, commit, *ids):
    notes = {row["id"]: row["note"] for row in read_rows(git("show", f"{commit}:{TABLE}"))}
    found = {}
    for ident, (result, target, evidence) in results(folder, ids).items():
        result = "waived" if result in ("survived", "timeout") and notes[ident].startswith("waived") else result
        found.setdefault(result, []).append(ident)
        print(f"{ident:5} {result:9} {target:28} {evidence.strip()}")
    names = ["killed", "proved", "waived", "gone", "no-build", "survived", "timeout", "not-run"]
    print("mutants: " + ", ".join(f"{len(found.get(name, []))} {name}" for name in names))
    print("".join(f"{name}: {' '.join(found[name])}\n" for name in found if name not in names[:2]), end="")
    return 1 if set(found) - set(names[:5]) or len(found.get("waived", [])) > 2 else 0


def record(folder, *ids):
    text = Path(TABLE).read_text()
    table, found = read_rows(text), results(folder, ids)
    for row in (row for row in table if row["id"] in found):
        result, target, _ = found[row["id"]]
        row["result"] = f"killed ({target})" if result == "killed" else result
        row["line"] = (Path(folder, f"{row['id']}.line").read_text().strip().split(":") + [row["line"]])[1]
    Path(TABLE).write_text(text[:text.index("\n   m") + 1] + format_rows(table))


# ----------------------------------------------------------------------------
# Draw: slots dealt over the units by weight, classes alternated, lines by shuf
# ----------------------------------------------------------------------------
def candidates(unit, group, taken):
    for name in sorted(git("ls-files", f"rtl/{unit}/").split()):
        if name.endswith(".v") and Path(name).parent == Path("rtl", unit):
            for number, raw in enumerate(git("show", f"HEAD:{name}").split("\n"), 1):
                code = raw.split("//")[0]
                for klass, operator, pattern, replace in OPERATORS if code.strip() and not SKIP.search(code) else []:
                    new = re.sub(pattern, replace, code, count=1)
                    if klass == group and new != code and (name, raw.strip()) not in taken:
                        yield "\t".join([name, str(number), raw.strip(), (new + raw[len(code):]).strip(), operator])


def draw(count, weights, tests):
    deck = [name for item in weights.split() for name in [item.split("=")[0]] * int((item + "=1").split("=")[1])]
    table = read_rows(Path(TABLE).read_text())
    taken, added = {(row["file"], row["old"]) for row in table}, []
    first = max([int(row["id"][1:]) for row in table] + [0]) + 1
    source = Path("build/mutants/random")
    source.parent.mkdir(parents=True, exist_ok=True)
    for index, unit in enumerate(sorted(deck[index % len(deck)] for index in range(int(count)))):
        group = ("control", "data")[index % 2]
        source.write_bytes(hashlib.shake_256(Path("dv/mutants/seed").read_bytes() + b"%d" % index).digest(1 << 16))
        pool = "".join(line + "\n" for line in candidates(unit, group, taken))
        pick = subprocess.run(["shuf", "-n", "1", f"--random-source={source}"], input=pool, capture_output=True,
                              text=True, check=True).stdout.strip("\n").split("\t")
        if len(pick) < 5:
            sys.exit(f"rtl/{unit}: no {group} line left to draw")
        target = " ".join(f"test-{test}" for test in tests.split() if test.startswith(f"{unit}-")) or "none"
        added.append(dict(zip(COLUMNS, [f"m{first + index:02d}", *pick, group, target, "not run", ""])))
        taken.add((pick[0], pick[2]))
    with open(TABLE, "a") as handle:
        handle.write(format_rows(added))
    print(f"{TABLE}: {len(added)} rows added")


if __name__ == "__main__":
    sys.exit({"rows": rows, "apply": apply, "summary": summary, "record": record, "draw": draw}[sys.argv[1]](
        *sys.argv[2:]))
