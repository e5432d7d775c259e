#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table, and reads and updates it.

Candidate lines are the statement lines of always_ff, always_comb and assign
in the unit files, outside simulation-only code. Declarations, loop headers,
reset conditions and lines that no operator applies to are left out. A line is
control when one of its identifiers has a '_'-separated part in CONTROL_WORDS,
and datapath otherwise. Each class is one pool, shuffled by shuf with a random
source made from the seed, and half of the rows come from each pool, so the
share of a file follows its number of candidate lines. The fault of a drawn
line is picked from OPERATORS, among those that apply to it, by a hash of the
seed, file and line.
"""

import argparse
import csv
import fcntl
import hashlib
import io
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.rst")
SEED = "fk-nbldpc-mutants-1"
COUNT = 30

# units: every RTL file of the simulation lists except packages and the top
FILE_LISTS = ["rtl/fk_gf32.f", "rtl/fk_gf64.f"]
NOT_UNITS = {"rtl/fk_pkg.sv", "rtl/fk_nbldpc.sv"}

CONTROL_WORDS = {
    "valid", "ready", "state", "count", "counter", "cnt", "stop", "stopped", "stops",
    "issue", "issuing", "hold", "en", "enable", "start", "started", "done", "busy",
    "full", "empty", "first", "last", "wrap", "wait", "load", "release", "stall",
    "squash", "hazard", "ptr", "live", "pending", "open", "fire", "accept", "psel",
    "penable", "pready", "sel", "tag", "phase", "ring", "head", "tail", "iter", "beat", "rd",
    "wr",
}

# the CN testbench compiles the check-node unit and its three stages, not the
# message store, so the store's rows go to a top-level test
UNIT_TESTS = [
    ("fk_cn_store", "random"),
    ("fk_cn_", "test-cn"),
    ("fk_seq_issue", "stall"),
    ("fk_seq", "random"),
    ("fk_desc_pipe", "smoke"),
    ("fk_reset_sync", "smoke"),
    ("fk_term_out", "busyout"),
    ("fk_out_stream", "busyout"),
    ("fk_", "random"),
]

OPERATORS = ["eq", "logic", "arith", "rel", "shift", "bitwise", "const", "invert", "ternary"]

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "builds",
           "status", "note"]

HEADING = """Mutants
=======

Every row of this table is a deliberate test bug, a one-line fault of the RTL
that shows whether the named test fails when the line is wrong. The faults are
never placed in the product files. ``run.sh`` copies the repository into the
build folder and rewrites each drawn line of the copy, so that the line
behaves as its old text unless the plusarg ``+MUTANT`` names the row
(``+MUTANT=m12``), in which case it behaves as its new text. The selector is a
variable of the package ``fk_mutant_pkg``, which exists only in the copy. A
rewritten line keeps its line number.

Drawing
-------

The rows were drawn by ``draw.py`` before any of them was run. Half of them
come from control logic and half from the datapath. A row leaves the table
only when its copy does not build or its line is gone, and later draws only
add rows. A row's line is found by its old text, at the occurrence nearest to
the line number drawn.

Runs
----

``make mutants`` builds the copy once per testbench and variant:

============ ============================ ====================
Build        Testbench                    Rows
============ ============================ ====================
``cn-gf32``  check-node unit, GF(32)      test ``test-cn``
``cn-gf64``  check-node unit, GF(64)      test ``test-cn``
``top-gf32`` full design, GF(32)          every other test
``top-gf64`` full design, GF(64)          every other test
============ ============================ ====================

Every build lists the rows whose lines it elaborates, and a row runs only on
those builds of its testbench (the single-port RAM wrapper is used by gf64
alone). Each test named by a row first runs on every build without a
selector and must pass, which shows that the copy behaves as the product.
Then each row runs against its test on each of its builds, six runs at once
unless ``MUT_JOBS`` is given. The logs stay in ``build/mut/runs`` and the
summary in ``build/mut/summary.txt``.

Results
-------

The builds column gives the result on each build, and the status column the
row's verdict:

============= ===============================================================
Status        Meaning
============= ===============================================================
killed        The test failed on at least one build, by a checker, a
              comparison against the model, an assertion or the testbench's
              cycle watchdog.
survived      The test passed on every build.
no-build      A build of the copy failed.
timeout       A run passed its wall-clock limit (900 s unless
              ``MUT_RUN_LIMIT`` is given).
error         A run ended without a verdict of the testbench, or the test
              failed without a selector.
line gone     The old text is no longer in its file.
============= ===============================================================

A build error or a time-out is never a kill. A survivor gets a new test or an
equivalence proof, and at most two rows are waived. The note of a waived row
begins with ``waived:`` and that of a row proved equivalent with
``equivalent:``, each followed by the reason. ``prove.sh`` holds the eqy proof
of every row noted as equivalent, and ``make mutants`` runs it again on each
variant that uses the line. ``make mutants`` fails when a row survives that is
neither waived nor proved equivalent, or when a row ends as no-build, timeout
or error. A row whose line is gone is reported and does not fail the run.

.. csv-table::
   :header-rows: 1

"""


# sources

def unit_files():
    files = []
    for listing in FILE_LISTS:
        with open(os.path.join(ROOT, listing)) as handle:
            for name in handle.read().split():
                if (name.endswith(".sv") and "/cfg/" not in name and name not in NOT_UNITS
                        and name not in files):
                    files.append(name)
    return files


def unit_of(path):
    return os.path.splitext(os.path.basename(path))[0]


def test_of(unit):
    for prefix, test in UNIT_TESTS:
        if unit.startswith(prefix):
            return test
    raise SystemExit(f"draw: no test for unit {unit}")


def split_comment(line):
    index = line.find("//")
    if index < 0:
        return line, ""
    return line[:index], line[index:]


def words(code, word):
    return len(re.findall(r"\b" + word + r"\b", code))


DECLARATION = re.compile(r"^(automatic\s+)?(logic|bit|int|integer|byte|shortint|longint|for)\b")
RESET_ONLY = re.compile(r"^if \(!rst_n\) begin$")


def statement_lines(path):
    """Yield (line number, text) of the statements in always blocks and assigns."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    block = None
    depth = 0
    sim_only = False
    for number, raw in enumerate(lines, 1):
        code, _ = split_comment(raw)
        code = re.sub(r"/\*.*?\*/", "", code)
        text = code.strip()
        if text.startswith("`ifndef SYNTHESIS"):
            sim_only = True
            continue
        if text.startswith("`endif"):
            sim_only = False
            continue
        if not text or text.startswith("`"):
            continue
        if block is None:
            if re.match(r"always(_ff|_comb|_latch)?\b", text):
                depth = words(text, "begin") - words(text, "end")
                block = "always" if depth > 0 else "single"
                continue
            if text.startswith("assign "):
                if not sim_only:
                    yield number, raw
                if not text.endswith(";"):
                    block = "assign"
            continue
        if block == "always":
            depth += words(text, "begin") - words(text, "end")
            if depth <= 0:
                block = None
                continue
        elif ";" in text:
            block = None
        if not sim_only:
            yield number, raw


def is_control(code):
    for name in re.findall(r"[A-Za-z_][A-Za-z0-9_.]*", code):
        for part in re.split(r"[_.]", name.lower()):
            if part in CONTROL_WORDS:
                return True
    return False


# operators, each giving the lines it can make from one line

def matching_close(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] in "([{":
            depth += 1
        elif code[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return -1


def flip_literal(match):
    width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    if int(width) == 0 or value >= 1 << int(width):
        return None
    if base == "b":
        text = format(value, "b").zfill(len(digits))
    elif base == "h":
        text = format(value, "X" if digits.isupper() else "x").zfill(len(digits))
    else:
        text = str(value)
    return f"{width}'{base}{text}"


def sites(code, operator):
    """Yield (start, end, replacement) for every place the operator applies."""
    if operator == "eq":
        for m in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
            yield m.start(), m.end(), "!=" if m.group(1) == "==" else "=="
    elif operator == "logic":
        for m in re.finditer(r"&&|\|\|", code):
            yield m.start(), m.end(), "||" if m.group(0) == "&&" else "&&"
    elif operator == "arith":
        for m in re.finditer(r" ([+-]) ", code):
            yield m.start(1), m.end(1), "-" if m.group(1) == "+" else "+"
    elif operator == "rel":
        for m in re.finditer(r" (<|>|>=) ", code):
            yield m.start(1), m.end(1), {"<": "<=", ">": ">=", ">=": ">"}[m.group(1)]
    elif operator == "shift":
        for m in re.finditer(r" (<<|>>) ", code):
            yield m.start(1), m.end(1), ">>" if m.group(1) == "<<" else "<<"
    elif operator == "bitwise":
        for m in re.finditer(r" ([&|^]) ", code):
            yield m.start(1), m.end(1), {"&": "|", "|": "&", "^": "&"}[m.group(1)]
    elif operator == "const":
        for m in re.finditer(r"(?<![\w'$])(\d+)'([bdh])([0-9a-fA-F_]+)\b", code):
            text = flip_literal(m)
            if text is not None:
                yield m.start(), m.end(), text
        for m in re.finditer(r"(?<![\w)\]'])'([01])(?!\w)", code):
            yield m.start(), m.end(), "'0" if m.group(1) == "1" else "'1"
    elif operator == "invert":
        for m in re.finditer(r"[!~](?![=&|^])", code):
            yield m.start(), m.end(), ""
        m = re.search(r"\bif \(", code)
        if m:
            close = matching_close(code, m.end() - 1)
            condition = code[m.end():close]
            if close > 0 and not condition.startswith("!"):
                yield m.end(), close, f"!({condition})"
    elif operator == "ternary":
        if code.count(" ? ") != 1:
            return
        start = code.index(" ? ") + 3
        depth = 0
        middle = -1
        index = start
        while index < len(code):
            char = code[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and code.startswith(" : ", index - 1) and middle < 0:
                middle = index
            elif depth == 0 and char in ";," and middle >= 0:
                break
            index += 1
        else:
            if middle < 0 or not code.rstrip().endswith(";"):
                return
        if middle < 0 or depth > 0:
            return
        first = code[start:middle - 1]
        second = code[middle + 2:index].rstrip()
        end = middle + 2 + len(second)
        if first and second and first != second:
            yield start, end, f"{second} : {first}"
    else:
        raise ValueError(operator)


def mutants_of(raw):
    """Map each applicable operator to the new lines it can make."""
    code, comment = split_comment(raw)
    found = {}
    for operator in OPERATORS:
        for start, end, text in sites(code, operator):
            new = (code[:start] + text + code[end:] + comment).strip()
            if new != raw.strip():
                found.setdefault(operator, []).append(new)
    return found


def pick(seed, key, count):
    digest = hashlib.sha256(f"{seed}|{key}".encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def candidates():
    pools = {"control": [], "datapath": []}
    for path in unit_files():
        for number, raw in statement_lines(path):
            code = split_comment(raw)[0].strip()
            if DECLARATION.match(code) or RESET_ONLY.match(code):
                continue
            if not mutants_of(raw):
                continue
            pools["control" if is_control(code) else "datapath"].append((path, number, raw))
    return pools


def shuffled(entries, seed):
    keys = [f"{path}:{number}" for path, number, _ in entries]
    by_key = {f"{path}:{number}": (path, number, raw) for path, number, raw in entries}
    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "source")
        listing = os.path.join(scratch, "lines")
        with open(source, "wb") as handle:
            for block in range(1 << 14):
                handle.write(hashlib.sha256(f"{seed}|{block}".encode()).digest())
        with open(listing, "w") as handle:
            handle.write("\n".join(sorted(keys)) + "\n")
        result = subprocess.run(["shuf", f"--random-source={source}", listing],
                                check=True, capture_output=True, text=True)
    return [by_key[key] for key in result.stdout.split()]


def make_row(seed, number, path, line, raw, kind):
    found = mutants_of(raw)
    operators = sorted(found, key=OPERATORS.index)
    operator = operators[pick(seed, f"{path}:{line}:operator", len(operators))]
    news = found[operator]
    new = news[pick(seed, f"{path}:{line}:site", len(news))]
    unit = unit_of(path)
    return {"id": f"m{number:02d}", "unit": unit, "file": path, "line": str(line),
            "class": kind, "operator": operator, "old": raw.strip(), "new": new,
            "test": test_of(unit), "builds": "", "status": "", "note": ""}


def draw_rows(count, seed, taken, first_number):
    pools = candidates()
    rows = []
    number = first_number
    for kind, share in (("control", (count + 1) // 2), ("datapath", count // 2)):
        chosen = 0
        for path, line, raw in shuffled(pools[kind], seed):
            if chosen == share:
                break
            if (path, raw.strip()) in taken:
                continue
            rows.append(make_row(seed, number, path, line, raw, kind))
            taken.add((path, raw.strip()))
            number += 1
            chosen += 1
        if chosen < share:
            raise SystemExit(f"draw: only {chosen} {kind} lines left")
    return rows


# table

def literal(text):
    return f"``{text}``" if text else ""


def unliteral(text):
    return text[2:-2] if text.startswith("``") and text.endswith("``") else text


def read_table(path=TABLE):
    with open(path) as handle:
        lines = handle.read().split("\n")
    start = lines.index(".. csv-table::") + 1
    body = []
    for line in lines[start:]:
        if line.startswith("   :") or (not body and not line.strip()):
            continue
        if not line.startswith("   "):
            if line.strip():
                break
            continue
        body.append(line[3:])
    reader = csv.reader(io.StringIO("\n".join(body)))
    header = next(reader)
    if header != COLUMNS and header != [column for column in COLUMNS if column != "builds"]:
        raise SystemExit(f"draw: table columns are {header}, expected {COLUMNS}")
    rows = []
    for cells in reader:
        if len(cells) != len(header):
            raise SystemExit(f"draw: table row {cells} has {len(cells)} cells")
        row = dict(zip(header, cells))
        row.setdefault("builds", "")
        row["old"] = unliteral(row["old"])
        row["new"] = unliteral(row["new"])
        rows.append(row)
    return rows


def row_text(row, header=False):
    out = io.StringIO()
    cells = row if header else dict(row, old=literal(row["old"]), new=literal(row["new"]))
    csv.writer(out, lineterminator="").writerow([cells[column] for column in COLUMNS])
    return "   " + out.getvalue()


def heading(path):
    if not os.path.exists(path):
        return HEADING
    with open(path) as handle:
        text = handle.read()
    start = text.index(".. csv-table::")
    return text[:start] + ".. csv-table::\n   :header-rows: 1\n\n"


def write_table(rows, path=TABLE):
    text = heading(path) + row_text(dict(zip(COLUMNS, COLUMNS)), header=True) + "\n"
    text += "".join(row_text(row) + "\n" for row in rows)
    scratch = path + ".tmp"
    with open(scratch, "w") as handle:
        handle.write(text)
    os.replace(scratch, path)


def find_row(rows, ident):
    for row in rows:
        if row["id"] == ident:
            return row
    raise SystemExit(f"draw: no row {ident} in the table")


# the table is replaced whole, so the lock is taken on its folder
class TableLock:
    def __enter__(self):
        self.handle = os.open(os.path.dirname(TABLE), os.O_RDONLY)
        fcntl.flock(self.handle, fcntl.LOCK_EX)
        return self

    def __exit__(self, *args):
        fcntl.flock(self.handle, fcntl.LOCK_UN)
        os.close(self.handle)


# commands

def command_draw(args):
    if os.path.exists(TABLE):
        raise SystemExit("draw: the table exists, use add to append rows")
    write_table(draw_rows(args.count, args.seed, set(), 1))


def command_add(args):
    with TableLock():
        rows = read_table()
        taken = {(row["file"], row["old"]) for row in rows}
        first = max(int(row["id"][1:]) for row in rows) + 1
        write_table(rows + draw_rows(args.count, args.seed, taken, first))


def command_ids(args):
    printed = []
    for row in read_table():
        if args.equivalent and not row["note"].startswith("equivalent:"):
            continue
        if (args.test is None or row["test"] == args.test) and args.id in (None, row["id"]):
            if row[args.field] not in printed:
                printed.append(row[args.field])
    print("\n".join(printed))


def command_row(args):
    row = find_row(read_table(), args.id)
    for column in ("file", "line", "old", "new", "test"):
        print(row[column])


def command_status(args):
    with TableLock():
        rows = read_table()
        find_row(rows, args.id)["status"] = args.status
        write_table(rows)


def command_note(args):
    with TableLock():
        rows = read_table()
        find_row(rows, args.id)["note"] = args.text
        write_table(rows)


def read_tsv(path, width):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    for cells in rows:
        if len(cells) != width:
            raise SystemExit(f"draw: {path} has the line {cells}, not {width} fields")
    return rows


def kind_of(row):
    return "cn" if row["test"] == "test-cn" else "top"


def build_state(folder, names):
    """Planting, failed builds and the rows each build elaborates."""
    planted = {cells[0]: cells for cells in read_tsv(os.path.join(folder, "plant.tsv"), 4)}
    failed = set()
    path = os.path.join(folder, "builds-failed.txt")
    if os.path.exists(path):
        with open(path) as handle:
            failed = {line.split(":")[0] for line in handle.read().split()}
    sites = {}
    for name in names:
        path = os.path.join(folder, f"sites-{name}.txt")
        with open(path) if os.path.exists(path) else io.StringIO() as handle:
            sites[name] = set(handle.read().split())
    return planted, failed, sites


def command_jobs(args):
    planted, failed, sites = build_state(args.dir, args.builds)
    rows = [row for row in read_table() if planted.get(row["id"], [""] * 2)[1] == "planted"]
    baseline = []
    runs = []
    for row in rows:
        for name in args.builds:
            if name.startswith(kind_of(row) + "-") and row["id"] in sites[name]:
                if (name, row["test"]) not in baseline:
                    baseline.append((name, row["test"]))
                runs.append((row["id"], name, row["test"]))
    for name, test in baseline:
        print(f"none {name} {test}")
    for ident, name, test in runs:
        print(f"{ident} {name} {test}")


def command_culprits(args):
    planted = read_tsv(args.plant, 4)
    lines = {}
    for ident, state, line, _ in planted:
        if state == "planted":
            row = find_row(read_table(), ident)
            lines[(row["file"], line)] = ident
    found = []
    for log in args.logs:
        with open(log, errors="replace") as handle:
            for match in re.finditer(r"%Error[^:]*: (\S+?):(\d+):", handle.read()):
                for (path, line), ident in lines.items():
                    if match.group(1).endswith(path) and match.group(2) == line \
                            and ident not in found:
                        found.append(ident)
    print(",".join(found))


def row_verdict(row, planted, failed, sites, results, names):
    """Status of a row and the result of each of its runs."""
    cells = planted.get(row["id"])
    if cells is None:
        return "error", "", "the row was not planted"
    if cells[1] != "planted":
        return {"line-gone": "line gone"}.get(cells[1], cells[1]), "", cells[3]
    own = [name for name in names if name.startswith(kind_of(row) + "-")]
    broken = [name for name in own if name in failed]
    if broken:
        return "no-build", "", "the builds " + " ".join(broken) + " failed"
    runs = []
    for name in own:
        if row["id"] not in sites[name]:
            continue
        base = results.get(("none", name, row["test"]))
        result = results.get((row["id"], name, row["test"]))
        if result is None:
            status, evidence = "error", "no result"
        elif base is None or base[0] != "pass":
            status, evidence = "error", "the unchanged copy did not pass"
        else:
            status, evidence = result
        runs.append((name, status, evidence))
    if not runs:
        return "error", "", "no build elaborates the line"
    statuses = [status for _, status, _ in runs]
    for status in ("killed", "timeout", "error", "survived"):
        if status in statuses:
            break
    detail = ", ".join(f"{name} {status}" for name, status, _ in runs)
    evidence = next((evidence for _, state, evidence in runs if state == status), "")
    return status, detail, evidence


def proof_results(folder, ident):
    found = []
    prove = os.path.join(folder, "prove")
    if os.path.isdir(prove):
        for name in sorted(os.listdir(prove)):
            if name.startswith(ident + "-") and name.endswith(".result"):
                with open(os.path.join(prove, name)) as handle:
                    variant = name[len(ident) + 1:-len(".result")]
                    found.append(f"{variant} {handle.read().strip()}")
    return found


def command_summary(args):
    planted, failed, sites = build_state(args.dir, args.builds)
    results = {}
    for cells in read_tsv(os.path.join(args.dir, "results.tsv"), 6):
        results[tuple(cells[:3])] = (cells[3], cells[5])
    rows = read_table()
    kinds = {name.split("-")[0] for name in args.builds}
    counts = {}
    failing = []
    waived = 0
    for (ident, name, test), (status, evidence) in sorted(results.items()):
        if ident == "none" and status != "pass":
            failing.append(f"the unchanged copy gives {status} on {name} {test}: {evidence}")
    verdicts = {}
    for row in rows:
        if kind_of(row) not in kinds:
            continue
        status, detail, evidence = row_verdict(row, planted, failed, sites, results, args.builds)
        verdicts[row["id"]] = (status, detail)
        counts[status] = counts.get(status, 0) + 1
        note = row["note"]
        waived += note.startswith("waived:")
        print(f"mutants: {row['id']} {row['test']} {status} ({detail or 'not run'}) {evidence}"
              .rstrip())
        proofs = proof_results(args.dir, row["id"])
        if note.startswith("equivalent:"):
            print(f"mutants: {row['id']} equivalence " + (", ".join(proofs) or "not proved"))
        if status in ("no-build", "timeout", "error"):
            failing.append(f"{row['id']} ended without a verdict ({status})")
        elif status == "survived" and note.startswith("equivalent:"):
            if not proofs or any(proof.split(" ", 1)[1] != "proved" for proof in proofs):
                failing.append(f"{row['id']} survived and its equivalence was not proved")
        elif status == "survived" and not note.startswith("waived:"):
            failing.append(f"{row['id']} survived")
    if args.record:
        with TableLock():
            rows = read_table()
            for row in rows:
                if row["id"] in verdicts:
                    row["status"], row["builds"] = verdicts[row["id"]]
            write_table(rows)
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    if not counts.get("killed"):
        failing.append("no row was killed")
    if waived > 2:
        failing.append(f"{waived} rows waived, at most 2 are allowed")
    for line in failing:
        print(f"mutants: FAIL {line}")
    sys.exit(1 if failing else 0)


def main():
    parser = argparse.ArgumentParser(description="mutant table")
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw", help="write the table, refused if it exists")
    draw.add_argument("--count", type=int, default=COUNT)
    draw.add_argument("--seed", default=SEED)
    add = sub.add_parser("add", help="draw more rows and append them")
    add.add_argument("count", type=int)
    add.add_argument("--seed", default=SEED)
    ids = sub.add_parser("ids", help="row ids or another column, once each")
    ids.add_argument("--test")
    ids.add_argument("--id")
    ids.add_argument("--equivalent", action="store_true", help="rows noted as equivalent")
    ids.add_argument("--field", default="id", choices=COLUMNS)
    row = sub.add_parser("row", help="file, line, old, new and test, one a line")
    row.add_argument("id")
    jobs = sub.add_parser("jobs", help="runs of a build folder, baseline first")
    jobs.add_argument("dir")
    jobs.add_argument("builds", nargs="+")
    culprits = sub.add_parser("culprits", help="rows named by errors of build logs")
    culprits.add_argument("plant")
    culprits.add_argument("logs", nargs="*")
    status = sub.add_parser("status", help="fill the status column of a row")
    status.add_argument("id")
    status.add_argument("status")
    note = sub.add_parser("note", help="fill the note column of a row")
    note.add_argument("id")
    note.add_argument("text")
    summary = sub.add_parser("summary", help="results of a run, failing on survivors")
    summary.add_argument("dir")
    summary.add_argument("builds", nargs="+")
    summary.add_argument("--record", action="store_true", help="write status and builds")
    args = parser.parse_args()
    {"draw": command_draw, "add": command_add, "ids": command_ids, "row": command_row,
     "jobs": command_jobs, "culprits": command_culprits, "status": command_status,
     "note": command_note, "summary": command_summary}[args.command](args)


if __name__ == "__main__":
    main()
