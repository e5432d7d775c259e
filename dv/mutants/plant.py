#!/usr/bin/env python3
"""Plants every row of the mutant table in a copy of the repository.

Each drawn line of the copy is rewritten so that it behaves as its old text
unless the plusarg +MUTANT names its row, in which case it behaves as its new
text. The selector is a variable of the package fk_mutant_pkg, which is
appended to the copies of rtl/fk_pkg.sv and rtl/fk_dm_pkg.sv, the first file
of every decoder and demodulator build, and reads the plusarg once. Line numbers
of the copy stay those of the product, so that messages of the tools point at
the product's lines.

A row's line is found by its old text, nearest to the line number drawn. One
result line is printed per row: id, state (planted, line-gone or error), the
line found and a reason.
"""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import ROOT, closing  # noqa: E402
from table import read_table  # noqa: E402

PACKAGE_FILE = "rtl/fk_pkg.sv"
DEMOD_PACKAGE_FILE = "rtl/fk_dm_pkg.sv"

# lint_off: the package shares a file with fk_pkg in the copy only
PACKAGE = """
// verilator lint_off DECLFILENAME
package fk_mutant_pkg;

  function automatic int unsigned from_plusarg();
    string name;
    if (!$value$plusargs("MUTANT=%s", name) || name.len() < 2) begin
      return 0;
    end
    return name.substr(1, name.len() - 1).atoi();
  endfunction

  int unsigned selected = from_plusarg();
  bit listing = $test$plusargs("MUTANT_SITES");

endpackage
// verilator lint_on DECLFILENAME
"""


def number_of(ident):
    if not re.fullmatch(r"m\d+", ident) or int(ident[1:]) == 0:
        raise ValueError(f"row id {ident} is not m followed by a number")
    return int(ident[1:])


def condition_parts(code):
    """Split an if line into text before the condition, the condition and the rest."""
    match = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    end = closing(code, match.end() - 1)
    if end < 0:
        return None
    return code[:match.end()], code[match.end():end], code[end:]


def assignment_parts(code):
    """Split an assignment into its left side with the operator, and the right side."""
    if not code.endswith(";"):
        return None
    depth = 0
    index = 0
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index):
            return code[:index + 2], code[index + 2:-1].strip()
        elif depth == 0 and char == "=" and code[index - 1] not in "=!<>" \
                and not code.startswith("==", index):
            return code[:index + 1], code[index + 1:-1].strip()
        index += 1
    return None


def case_item_parts(code):
    """Split a case item into its label, a sized constant or a name, and the rest."""
    match = re.match(r"(\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|[A-Za-z_][\w:]*)\s*:(?!:)(.*)$", code)
    if not match or match.group(1) == "default":
        return None
    return match.group(1), match.group(2)


def operand_parts(old_code, new_code):
    """The one constant in which old and new differ, with the text around it."""
    start = 0
    while start < min(len(old_code), len(new_code)) and old_code[start] == new_code[start]:
        start += 1
    end = 0
    while end < min(len(old_code), len(new_code)) - start \
            and old_code[-1 - end] == new_code[-1 - end]:
        end += 1
    while start > 0 and re.match(r"[\w']", old_code[start - 1]):
        start -= 1
    while end > 0 and re.match(r"[\w']", old_code[-end]):
        end -= 1
    constant = r"\d*'[sS]?[bBdDhH]?[0-9a-fA-F_]+"
    old_token, new_token = old_code[start:len(old_code) - end], new_code[start:len(new_code) - end]
    if not (re.fullmatch(constant, old_token) and re.fullmatch(constant, new_token)):
        return None
    return old_code[:start], old_token, new_token, old_code[len(old_code) - end:]


def rewrite(old, new, number):
    """The line that behaves as old, or as new when row number is selected."""
    old_code, _, comment = old.partition("//")
    new_code = new.partition("//")[0].strip()
    old_code = old_code.strip()
    comment = "//" + comment if comment else ""
    chosen = f"fk_mutant_pkg::selected == {number}"

    old_parts = condition_parts(old_code)
    new_parts = condition_parts(new_code)
    if old_parts and new_parts and old_parts[0] == new_parts[0] and old_parts[2] == new_parts[2]:
        text = f"{old_parts[0]}({chosen}) ? ({new_parts[1]}) : ({old_parts[1]}){old_parts[2]}"
        return text + (" " + comment if comment else "")

    old_parts = assignment_parts(old_code)
    new_parts = assignment_parts(new_code)
    if old_parts and new_parts and old_parts[0] == new_parts[0]:
        text = f"{old_parts[0]} ({chosen}) ? ({new_parts[1]}) : ({old_parts[1]});"
        return text + (" " + comment if comment else "")

    # a case item label, which may be any expression in a plain case statement
    old_parts = case_item_parts(old_code)
    new_parts = case_item_parts(new_code)
    if old_parts and new_parts and old_parts[1] == new_parts[1]:
        text = f"({chosen}) ? ({new_parts[0]}) : ({old_parts[0]}):{old_parts[1]}"
        return text + (" " + comment if comment else "")

    # a constant inside a statement that spans lines
    parts = operand_parts(old_code, new_code)
    if parts:
        text = f"{parts[0]}(({chosen}) ? ({parts[2]}) : ({parts[1]})){parts[3]}"
        return text + (" " + comment if comment else "")

    raise ValueError("old and new differ outside one condition, right-hand side, case label "
                     "or constant")


def locate(lines, old, drawn):
    """Index of the line reading old that is nearest to the drawn line number."""
    hits = [index for index, line in enumerate(lines) if line.strip() == old]
    if not hits:
        return None
    distance = sorted(abs(index + 1 - drawn) for index in hits)
    if len(distance) > 1 and distance[0] == distance[1]:
        raise ValueError(f"two lines read the old text at the same distance from line {drawn}")
    return min(hits, key=lambda index: abs(index + 1 - drawn))


def module_end(lines, index):
    for after in range(index + 1, len(lines)):
        if re.match(r"\s*endmodule\b", lines[after]):
            return after
    raise ValueError("no endmodule after the line")


def marker(ident, number):
    # printed at time 0 by every instance of the module that holds the line
    return (f"initial begin if (fk_mutant_pkg::listing) $display(\"MUTANT SITE {ident} %m\"); "
            f"if (fk_mutant_pkg::selected == {number}) $display(\"MUTANT {ident} live %m\"); end ")


def plant(tree, rows):
    results = []
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)

    for path, file_rows in sorted(by_file.items()):
        full = os.path.join(tree, path)
        if not os.path.exists(full):
            results += [(row["id"], "line-gone", "", f"{path} is gone") for row in file_rows]
            continue
        with open(full) as handle:
            lines = handle.read().split("\n")
        product = list(lines)
        used = {}
        markers = {}
        for row in file_rows:
            try:
                number = number_of(row["id"])
                index = locate(product, row["old"], int(row["line"]))
                if index is None:
                    results.append((row["id"], "line-gone", "",
                                    f"{path} no longer holds {row['old']!r}"))
                    continue
                if index in used:
                    raise ValueError(f"line {index + 1} is also the line of {used[index]}")
                text = rewrite(row["old"], row["new"], number)
                end = module_end(product, index)
            except ValueError as error:
                results.append((row["id"], "error", "", str(error)))
                continue
            used[index] = row["id"]
            raw = product[index]
            lines[index] = raw[:len(raw) - len(raw.lstrip())] + text
            markers[end] = markers.get(end, "") + marker(row["id"], number)
            moved = "" if index + 1 == int(row["line"]) else f"drawn at line {row['line']}"
            results.append((row["id"], "planted", str(index + 1), moved))
        for end, text in markers.items():
            raw = lines[end]
            lines[end] = raw[:len(raw) - len(raw.lstrip())] + text + raw.lstrip()
        with open(full, "w") as handle:
            handle.write("\n".join(lines))

    for path in (PACKAGE_FILE, DEMOD_PACKAGE_FILE):
        with open(os.path.join(tree, path), "a") as handle:
            handle.write(PACKAGE)
    return results


def main():
    parser = argparse.ArgumentParser(description="plant the mutant table in a copy")
    parser.add_argument("tree")
    parser.add_argument("--skip", default="", help="row ids left out, separated by commas")
    args = parser.parse_args()
    tree = os.path.realpath(args.tree)
    if tree == ROOT or not os.path.exists(os.path.join(tree, PACKAGE_FILE)):
        raise SystemExit(f"plant: {args.tree} is not a copy of the repository")
    skipped = set(filter(None, args.skip.split(",")))
    rows = [row for row in read_table() if row["id"] not in skipped]
    order = {row["id"]: position for position, row in enumerate(rows)}
    for ident, state, line, reason in sorted(plant(tree, rows), key=lambda r: order[r[0]]):
        print(f"{ident}\t{state}\t{line}\t{reason}")


if __name__ == "__main__":
    main()
