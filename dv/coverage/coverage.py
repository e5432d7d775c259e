#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from collections import OrderedDict

GOAL = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)$")
SUMMARY = re.compile(r"^\s+(\w+)\s*:\s*([0-9.]+)% \(\s*(\d+)/\s*(\d+)\)$")
FIGURES = ("line", "branch")


class Failure(Exception):
    pass


def read_points(path):
    points = []
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text == HEADER:
                continue
            match = POINT.match(text)
            if not match:
                raise Failure(f"{path}:{number}: unparsed line")
            fields = OrderedDict()
            for pair in match.group(1).split("\x01")[1:]:
                key, value = pair.split("\x02")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise Failure(f"{path}:{number}: no '{key}' field")
            points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as data:
        data.write(HEADER + "\n")
        for fields, count in points:
            text = "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
            data.write(f"C '{text}' {count}\n")


def run(command):
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise Failure(f"{' '.join(command)} exited with {result.returncode}:\n{result.stderr}")
    return result.stdout


def summary(path):
    text = run(["verilator_coverage", "--report", "summary", path])
    figures = {}
    lines = text.splitlines()
    if not lines or lines[0].strip() != "Coverage Summary:":
        raise Failure(f"summary of {path}: no 'Coverage Summary:' heading")
    for line in lines[1:]:
        match = SUMMARY.match(line)
        if not match:
            raise Failure(f"summary of {path}: unparsed line '{line}'")
        figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in FIGURES:
        if kind not in figures:
            raise Failure(f"summary of {path}: no {kind} figure")
    return figures


def relative(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


def is_design(path):
    return path.startswith("rtl/") and not path.startswith("rtl/check/")


def read_exclusions(path):
    """Entries name a source line by its text, so that they follow edits of the file.
    A line that opens a function takes the whole function."""
    entries = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(\S+)\s+(line|branch|any)\s+"([^"]+)"\s+(\S.*)$', text)
            if not match:
                raise Failure(f"{path}:{number}: expected a file, line, branch or any, "
                              "the source text in quotes and a reason")
            where = f"{path}:{number}"
            source = match.group(1)
            try:
                with open(source, encoding="utf-8") as design:
                    lines = design.read().splitlines()
            except OSError as error:
                raise Failure(f"{where}: {error}") from error
            found = [index for index, line in enumerate(lines) if match.group(3) in line]
            if len(found) != 1:
                raise Failure(f"{where}: the text is on {len(found)} lines of {source}, not one")
            first = last = found[0] + 1
            if re.match(r"^\s*function\b", lines[found[0]]):
                while last <= len(lines) and not re.match(r"^\s*endfunction\b", lines[last - 1]):
                    last += 1
                if last > len(lines):
                    raise Failure(f"{where}: no endfunction after line {first} of {source}")
            entries.append({"file": source, "first": first, "last": last,
                            "type": match.group(2), "reason": match.group(4), "used": 0,
                            "where": where})
    return entries


def read_cover_list(path):
    entries = OrderedDict()
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            gap = None
            if " gap:" in text:
                text, gap = text.split(" gap:", 1)
                gap = gap.strip()
                if not gap:
                    raise Failure(f"{path}:{number}: a known gap needs its reason")
            fields = text.split()
            if len(fields) != 2:
                raise Failure(f"{path}:{number}: expected 'point builds [gap: reason]'")
            entries[fields[0]] = {"builds": fields[1].split(","), "gap": gap}
    return entries


def newer(path, reference):
    return os.path.getmtime(path) >= os.path.getmtime(reference)


def build_data(spec, root):
    """Coverage files of one build: its top-level tests and its CN unit test."""
    name, top_dir, cn_dir, test_list = spec.split(":")
    files = []
    binary = os.path.join(top_dir, "obj", "Vfk_tb")
    logs = os.path.join(top_dir, "logs")
    if not os.path.isfile(binary):
        raise Failure(f"{name}: no testbench binary {binary}")
    tests = []
    with open(test_list, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("#", 1)[0].split("known:", 1)[0].split()
            if text:
                tests.append(text[0])
    current = []
    stale = 0
    if os.path.isdir(logs):
        for entry in sorted(os.listdir(logs)):
            if entry.endswith(".dat"):
                path = os.path.join(logs, entry)
                if newer(path, binary):
                    current.append(entry)
                    files.append(path)
                else:
                    stale += 1
    for test in tests:
        if not any(entry == f"{test}.dat" or entry.startswith(f"{test}_") for entry in current):
            raise Failure(f"{name}: no coverage data of test {test} newer than {binary}")
    cn_binary = os.path.join(cn_dir, "obj", "Vfk_cn_unit_tb")
    cn_data = os.path.join(cn_dir, "coverage.dat")
    if not os.path.isfile(cn_binary) or not os.path.isfile(cn_data):
        raise Failure(f"{name}: no CN unit binary or coverage data in {cn_dir}")
    if not newer(cn_data, cn_binary):
        raise Failure(f"{name}: {cn_data} is older than its binary")
    files.append(cn_data)
    print(f"{name}: {len(current)} top-level runs, CN unit run"
          + (f", {stale} older data files ignored" if stale else ""))
    return name, files


def split_points(points, root, exclusions):
    """Design points, collapsed over instances, and the cover property points."""
    design = OrderedDict()
    cover = OrderedDict()
    for fields, count in points:
        path = relative(fields["f"], root)
        kind = fields["t"]
        if kind in ("user", "covergroup"):
            name = fields["page"].split("/", 1)[1] + "." + fields.get("o", fields.get("bin", ""))
            cover[name] = cover.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not is_design(path):
            continue
        line = int(fields["l"])
        excluded = False
        for entry in exclusions:
            if (entry["file"] == path and entry["first"] <= line <= entry["last"]
                    and entry["type"] in (kind, "any")):
                entry["used"] += 1
                excluded = True
        if excluded:
            continue
        module = os.path.splitext(os.path.basename(path))[0]
        key = (path, fields["l"], fields.get("n", ""), kind, fields.get("o", ""))
        if key in design:
            design[key] = (design[key][0], design[key][1] + count)
        else:
            collapsed = OrderedDict(fields)
            collapsed["f"] = path
            collapsed["page"] = f"v_{kind}/{module}"
            collapsed["h"] = module
            design[key] = (collapsed, count)
    return list(design.values()), cover


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def check_figures(label, figures, failures):
    text = []
    for kind in FIGURES:
        hit, total = figures[kind]
        value = percent(hit, total)
        text.append(f"{kind} {value:5.1f}% ({hit}/{total})")
        if total == 0:
            failures.append(f"{label}: no {kind} points")
        elif value < GOAL:
            failures.append(f"{label}: {kind} coverage {value:.1f}% is under {GOAL:.0f}%")
    print(f"{label:8s} " + ", ".join(text))


def own_count(points):
    figures = {kind: [0, 0] for kind in FIGURES}
    for fields, count in points:
        figures[fields["t"]][1] += 1
        figures[fields["t"]][0] += count > 0
    return {kind: tuple(value) for kind, value in figures.items()}


def file_table(points):
    files = OrderedDict()
    for fields, count in points:
        entry = files.setdefault(fields["f"], {"line": [0, 0], "branch": [0, 0], "missed": []})
        entry[fields["t"]][1] += 1
        if count > 0:
            entry[fields["t"]][0] += 1
        else:
            entry["missed"].append(int(fields["l"]))
    rows = sorted(files.items(), key=lambda item: -len(item[1]["missed"]))
    print("\nmissed points by file, merged")
    for path, entry in rows:
        if not entry["missed"]:
            continue
        missed = sorted(set(entry["missed"]))
        shown = ", ".join(str(line) for line in missed[:12]) + (" ..." if len(missed) > 12 else "")
        print(f"  {path}: {len(entry['missed'])} missed "
              f"(line {entry['line'][0]}/{entry['line'][1]}, "
              f"branch {entry['branch'][0]}/{entry['branch'][1]}), lines {shown}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--build", action="append", required=True,
                        help="name:top_dir:cn_dir:test_list")
    args = parser.parse_args()

    root = os.getcwd()
    failures = []
    os.makedirs(args.out, exist_ok=True)
    exclusions = read_exclusions(args.exclusions)
    cover_list = read_cover_list(args.points)

    design_files = []
    cover_hits = OrderedDict()
    for spec in args.build:
        name, files = build_data(spec, root)
        raw = os.path.join(args.out, f"{name}-raw.dat")
        run(["verilator_coverage", "--write", raw] + files)
        design, cover = split_points(read_points(raw), root, exclusions)
        path = os.path.join(args.out, f"{name}.dat")
        write_points(path, design)
        design_files.append(path)
        cover_hits[name] = cover
        figures = summary(path)
        if own_count(design) != {kind: figures[kind] for kind in FIGURES}:
            failures.append(f"{name}: summary disagrees with the points read")
        check_figures(name, figures, failures)

    merged = os.path.join(args.out, "merged.dat")
    run(["verilator_coverage", "--write", merged] + design_files)
    check_figures("merged", summary(merged), failures)
    annotated = os.path.join(args.out, "annotated")
    run(["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-min", "1",
         merged])
    print(f"annotated sources in {annotated}")

    for entry in exclusions:
        if entry["used"] == 0:
            failures.append(f"{entry['where']}: exclusion matches no point")
    print(f"\n{len(exclusions)} exclusions, "
          f"{sum(entry['used'] for entry in exclusions)} points excluded")

    file_table(read_points(merged))

    names = list(cover_hits)
    print("\ncover points: " + " ".join(f"{name:>8s}" for name in names) + "    merged")
    seen = set()
    for name in names:
        seen.update(cover_hits[name])
    for point in sorted(seen - set(cover_list)):
        failures.append(f"cover point {point} is not in {args.points}")
    for point, entry in cover_list.items():
        counts = []
        for name in names:
            if name in entry["builds"]:
                if point not in cover_hits[name]:
                    failures.append(f"{name}: no data for cover point {point}")
                    counts.append("-")
                else:
                    counts.append(str(cover_hits[name][point]))
            else:
                counts.append("")
        total = sum(int(count) for count in counts if count not in ("", "-"))
        note = ""
        if total and entry["gap"]:
            note = "  hit, listed as a known gap"
        if total == 0:
            if entry["gap"]:
                note = f"  known gap: {entry['gap']}"
            else:
                failures.append(f"cover point {point} has no hits and is not a known gap")
                note = "  MISSED"
        print(f"  {point:48s} " + " ".join(f"{count:>8s}" for count in counts)
              + f" {total:9d}{note}")

    if failures:
        print("\ncoverage: FAIL")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\ncoverage: pass")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError) as error:
        print(f"coverage: FAIL\n  {error}")
        sys.exit(1)
