#!/usr/bin/env python3
"""Draws rows of one-line RTL faults and appends them to the mutant table.

Candidate lines are the statements of always blocks and assigns in the unit
files, outside simulation-only code, that one of OPERATORS applies to. A line
is control when a '_'-separated part of one of its names is in CONTROL_WORDS,
and datapath otherwise. Each class is shuffled by shuf with a random source
made from the seed, half of the rows come from each, and lines already in the
table are passed over. The fault of a drawn line is picked among the operators
that apply to it by a hash of the seed, file and line.
"""

import argparse
import hashlib
import os
import re
import subprocess
import tempfile

import table

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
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

# the demodulator's own sequencing words, used for its files alone so that the
# decoder's draws stay as they were
DEMOD_CONTROL_WORDS = CONTROL_WORDS | {
    "restart", "strobe", "active", "running", "step", "steps", "cycle", "rep", "reps",
    "search", "acquire", "timeout", "armed", "finish", "complete", "written", "owed",
    "commit", "overflow", "resume", "rotating", "leaving", "dropping", "seen", "found",
    "failed", "detection", "marker",
}

# The demodulator's CORDIC and divider have no testbench of their own and are
# tested inside the decision unit, and its registers inside the control unit.
# The CN testbench compiles the check-node unit and its stages but not the
# message store, so the store's rows go to a top-level test.
UNIT_TESTS = [
    ("fk_dm_cordic", "dm-decide"),
    ("fk_dm_divider", "dm-decide"),
    ("fk_dm_regs", "dm-ctrl"),
    ("fk_dm_ctrl", "dm-ctrl"),
    ("fk_dm_front", "dm-front"),
    ("fk_dm_detect", "dm-detect"),
    ("fk_dm_timing", "dm-timing"),
    ("fk_dm_carrier", "dm-carrier"),
    ("fk_dm_corr", "dm-corr"),
    ("fk_dm_decide", "dm-decide"),
    ("fk_dm_out", "dm-out"),
    ("fk_cn_store", "random"),
    ("fk_cn_", "test-cn"),
    ("fk_seq_issue", "stall"),
    ("fk_term_out", "busyout"),
    ("fk_out_stream", "busyout"),
    ("fk_desc_pipe", "smoke"),
    ("fk_reset_sync", "smoke"),
    ("fk_", "random"),
]


def closing(code, start):
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] in "([{") - (code[index] in ")]}")
        if depth == 0:
            return index
    return -1


def swap(pattern, changes):
    return lambda code: ((m.start(), m.end(), changes[m.group(0)])
                         for m in re.finditer(pattern, code))


def flip(text):
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    width, digits = text.split("'")
    base, digits = digits[0], digits[1:].replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    if int(width) == 0 or value >= 1 << int(width):
        return None
    if base == "d":
        return f"{width}'d{value}"
    form = {"b": "b", "h": "X" if digits.isupper() else "x"}[base]
    return f"{width}'{base}{format(value, form).zfill(len(digits))}"


def constants(code):
    for pattern in (r"(?<![\w'$])\d+'[bdh][0-9a-fA-F_]+\b", r"(?<![\w)\]'])'[01](?!\w)"):
        for m in re.finditer(pattern, code):
            yield m.start(), m.end(), flip(m.group(0))


def invert(code):
    for m in re.finditer(r"[!~](?![=&|^])", code):
        yield m.start(), m.end(), ""
    m = re.search(r"\bif \(", code)
    close = closing(code, m.end() - 1) if m else -1
    if close > 0 and code[m.end()] != "!":
        yield m.end(), close, f"!({code[m.end():close]})"


def ternary(code):
    """Swap the branches of the one ?: of a line."""
    if code.count(" ? ") != 1:
        return
    start = code.index(" ? ") + 3
    depth, middle = 0, -1
    for index in range(start, len(code)):
        char = code[index]
        depth += (char in "([{") - (char in ")]}")
        if depth < 0 or (depth == 0 and middle >= 0 and char in ";,"):
            break
        if depth == 0 and middle < 0 and code.startswith(" : ", index - 1):
            middle = index
    else:
        if not code.rstrip().endswith(";"):
            return
        index = len(code)
    first, second = code[start:middle - 1], code[middle + 2:index].rstrip()
    if middle >= 0 and depth <= 0 and first and second and first != second:
        yield start, middle + 2 + len(second), f"{second} : {first}"


OPERATORS = [
    ("eq", swap(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})),
    ("logic", swap(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("arith", swap(r"(?<= )[+-](?= )", {"+": "-", "-": "+"})),
    ("rel", swap(r"(?<= )(<|>|>=)(?= )", {"<": "<=", ">": ">=", ">=": ">"})),
    ("shift", swap(r"(?<= )(<<|>>)(?= )", {"<<": ">>", ">>": "<<"})),
    ("bitwise", swap(r"(?<= )[&|^](?= )", {"&": "|", "|": "&", "^": "&"})),
    ("const", constants),
    ("invert", invert),
    ("ternary", ternary),
]


def faults(raw):
    """Each applicable operator with the new lines it can make."""
    code, _, comment = raw.partition("//")
    comment = "//" + comment if comment else ""
    found = {}
    for operator, sites in OPERATORS:
        for start, end, text in sites(code):
            new = (code[:start] + (text or "") + code[end:] + comment).strip()
            if text is not None and new != raw.strip():
                found.setdefault(operator, []).append(new)
    return found


def statements(path):
    """Line numbers and text of the statements of always blocks and assigns."""
    depth, inside, sim_only = 0, None, False
    with open(os.path.join(ROOT, path)) as handle:
        for number, raw in enumerate(handle.read().split("\n"), 1):
            text = re.sub(r"/\*.*?\*/", "", raw.partition("//")[0]).strip()
            if text.startswith("`ifndef SYNTHESIS") or text.startswith("`endif"):
                sim_only = text.startswith("`ifndef")
                continue
            if not text or text.startswith("`"):
                continue
            nesting = len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
            if inside is None and re.match(r"always(_ff|_comb|_latch)?\b", text):
                depth, inside = nesting, "block" if nesting > 0 else "single"
                continue
            if inside is None and not text.startswith("assign "):
                continue
            if inside == "block":
                depth += nesting
                if depth <= 0:
                    inside = None
                    continue
            elif inside is None:
                inside = None if text.endswith(";") else "assign"
            elif ";" in text:
                inside = None
            if not sim_only:
                yield number, raw


DECLARATION = r"(automatic\s+)?(logic|bit|int|integer|byte|shortint|longint|for)\b"


def candidates(files):
    pools = {"control": [], "datapath": []}
    for path in files:
        for number, raw in statements(path):
            code = raw.partition("//")[0].strip()
            if re.match(DECLARATION, code) or code == "if (!rst_n) begin" or not faults(raw):
                continue
            parts = {part for name in re.findall(r"[A-Za-z_][\w.]*", code)
                     for part in re.split(r"[_.]", name.lower())}
            words = DEMOD_CONTROL_WORDS if path.startswith("rtl/fk_dm_") else CONTROL_WORDS
            pools["control" if parts & words else "datapath"].append((path, number, raw))
    return pools


def shuffled(entries, seed):
    keys = {f"{path}:{number}": (path, number, raw) for path, number, raw in entries}
    with tempfile.NamedTemporaryFile() as source:
        for block in range(1 << 14):
            source.write(hashlib.sha256(f"{seed}|{block}".encode()).digest())
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"], check=True,
                               input="\n".join(sorted(keys)) + "\n", capture_output=True, text=True)
    return [keys[key] for key in order.stdout.split()]


def pick(seed, key, choices):
    digest = hashlib.sha256(f"{seed}|{key}".encode()).digest()
    return choices[int.from_bytes(digest[:8], "big") % len(choices)]


def draw(count, seed, files, test):
    rows = table.read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    number = max(int(row["id"][1:]) for row in rows) + 1
    pools = candidates(files)
    for kind, share in (("control", (count + 1) // 2), ("datapath", count // 2)):
        chosen = []
        for path, line, raw in shuffled(pools[kind], seed):
            if len(chosen) < share and (path, raw.strip()) not in taken:
                chosen.append((path, line, raw))
                taken.add((path, raw.strip()))
        if len(chosen) < share:
            raise SystemExit(f"draw: only {len(chosen)} {kind} lines left")
        for path, line, raw in chosen:
            found = faults(raw)
            operator = pick(seed, f"{path}:{line}:operator",
                            [name for name, _ in OPERATORS if name in found])
            unit = os.path.splitext(os.path.basename(path))[0]
            rows.append({"id": f"m{number:02d}", "unit": unit, "file": path, "line": str(line),
                         "class": kind, "operator": operator, "old": raw.strip(),
                         "new": pick(seed, f"{path}:{line}:site", found[operator]),
                         "test": test or next(name for prefix, name in UNIT_TESTS
                                              if unit.startswith(prefix)),
                         "builds": "", "status": "", "note": ""})
            number += 1
    table.write_table(rows)


def main():
    parser = argparse.ArgumentParser(description="draw rows and append them to the mutant table")
    parser.add_argument("count", type=int)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--files", nargs="+", help="unit files, the decoder's unless given")
    parser.add_argument("--test", help="the test of every drawn row, by unit name unless given")
    args = parser.parse_args()
    files = args.files
    if not files:
        files = []
        for listing in FILE_LISTS:
            with open(os.path.join(ROOT, listing)) as handle:
                files += [name for name in handle.read().split() if name.endswith(".sv")
                          and "/cfg/" not in name and name not in NOT_UNITS and name not in files]
    draw(args.count, args.seed, files, args.test)


if __name__ == "__main__":
    main()
