#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

GOAL = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)$")
SUMMARY = re.compile(r"^\s+(\w+)\s*:\s*([0-9.]+)% \(\s*(\d+)/\s*(\d+)\)$")


class Failure(Exception):
    pass


def run(*command):
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise Failure(f"{' '.join(command)} exited with {result.returncode}:\n{result.stderr}")
    return result.stdout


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
            fields = dict(pair.split("\x02") for pair in match.group(1).split("\x01")[1:])
            if not {"f", "l", "t"} <= fields.keys():
                raise Failure(f"{path}:{number}: no f, l or t field")
            points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as data:
        data.write(HEADER + "\n")
        for fields, count in points:
            text = "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
            data.write(f"C '{text}' {count}\n")


# the simulator's own figures
def summary(path):
    lines = run("verilator_coverage", "--report", "summary", path).splitlines()
    if not lines or lines[0].strip() != "Coverage Summary:":
        raise Failure(f"summary of {path}: no 'Coverage Summary:' heading")
    figures = {}
    for line in lines[1:]:
        match = SUMMARY.match(line)
        if not match:
            raise Failure(f"summary of {path}: unparsed line '{line}'")
        figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in figures:
            raise Failure(f"summary of {path}: no {kind} figure")
    return figures


def check(label, figures, failures):
    text = []
    for kind in ("line", "branch"):
        hit, total = figures[kind]
        value = 100.0 * hit / total if total else 0.0
        text.append(f"{kind} {value:5.1f}% ({hit}/{total})")
        if total == 0:
            failures.append(f"{label}: no {kind} points")
        elif value < GOAL:
            failures.append(f"{label}: {kind} coverage {value:.1f}% is under {GOAL:.0f}%")
    print(f"{label:8s} " + ", ".join(text))


def read_exclusions(path):
    """Each entry names its source line by text, and a line that opens a function
    takes the whole function."""
    entries = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            where = f"{path}:{number}"
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(\S+)\s+(line|branch|any)\s+"([^"]+)"\s+(\S.*)$', text)
            if not match:
                raise Failure(f"{where}: expected a file, line, branch or any, "
                              "the source text in quotes and a reason")
            source, kind, quoted = match.group(1, 2, 3)
            try:
                with open(source, encoding="utf-8") as design:
                    lines = design.read().splitlines()
            except OSError as error:
                raise Failure(f"{where}: {error}") from error
            found = [index for index, line in enumerate(lines) if quoted in line]
            if len(found) != 1:
                raise Failure(f"{where}: the text is on {len(found)} lines of {source}, not one")
            last = found[0]
            if re.match(r"^\s*function\b", lines[last]):
                while last < len(lines) and not re.match(r"^\s*endfunction\b", lines[last]):
                    last += 1
                if last == len(lines):
                    raise Failure(f"{where}: no endfunction after line {found[0] + 1} of {source}")
            entries.append({"file": source, "lines": range(found[0] + 1, last + 2),
                            "kinds": ("line", "branch") if kind == "any" else (kind,),
                            "used": 0, "where": where})
    return entries


def read_cover_list(path):
    entries = {}
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text, marker, gap = text.strip().partition(" gap:")
            fields = text.split()
            if not fields or fields[0].startswith("#"):
                continue
            if marker and not gap.strip():
                raise Failure(f"{path}:{number}: a known gap needs its reason")
            if len(fields) != 2:
                raise Failure(f"{path}:{number}: expected 'point builds [gap: reason]'")
            entries[fields[0]] = (fields[1].split(","), gap.strip())
    return entries


def build_data(spec):
    """Coverage files of one build, each newer than its binary: every test of the
    list and the CN unit test."""
    name, top_dir, cn_dir, test_list = spec.split(":")
    binary = os.path.join(top_dir, "obj", "Vfk_tb")
    logs = os.path.join(top_dir, "logs")
    if not os.path.isfile(binary):
        raise Failure(f"{name}: no testbench binary {binary}")
    stamp = os.path.getmtime(binary)
    entries = sorted(os.listdir(logs)) if os.path.isdir(logs) else []
    current = [entry for entry in entries if entry.endswith(".dat")
               and os.path.getmtime(os.path.join(logs, entry)) >= stamp]
    stale = sum(entry.endswith(".dat") for entry in entries) - len(current)
    with open(test_list, encoding="utf-8") as listing:
        for text in listing:
            test = text.split("#", 1)[0].split("known:", 1)[0].split()[:1]
            if test and not any(entry == f"{test[0]}.dat" or entry.startswith(f"{test[0]}_")
                                for entry in current):
                raise Failure(f"{name}: no coverage data of test {test[0]} newer than {binary}")
    cn_binary = os.path.join(cn_dir, "obj", "Vfk_cn_unit_tb")
    cn_data = os.path.join(cn_dir, "coverage.dat")
    if not os.path.isfile(cn_binary) or not os.path.isfile(cn_data):
        raise Failure(f"{name}: no CN unit binary or coverage data in {cn_dir}")
    if os.path.getmtime(cn_data) < os.path.getmtime(cn_binary):
        raise Failure(f"{name}: {cn_data} is older than its binary")
    print(f"{name}: {len(current)} top-level runs, CN unit run"
          + (f", {stale} older data files ignored" if stale else ""))
    return [os.path.join(logs, entry) for entry in current] + [cn_data]


def list_tests(test_list):
    """Names of the list's tests, each with whether it is a listed known issue."""
    tests = []
    with open(test_list, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("#", 1)[0]
            test = text.split("known:", 1)[0].split()[:1]
            if test:
                tests.append((test[0], "known:" in text))
    return tests


def run_data(name, folder, stamp, tests, binary, missing):
    """Coverage files of one folder of runs that are newer than the binary. A run that
    fails ends before it writes its data, so a listed known issue may have none, and is
    counted in missing; every other test must have data."""
    entries = sorted(os.listdir(folder)) if os.path.isdir(folder) else []
    current = [entry for entry in entries if entry.endswith(".dat")
               and os.path.getmtime(os.path.join(folder, entry)) >= stamp]
    for test, known in tests:
        if any(entry == f"{test}.dat" or entry.startswith(f"{test}_") for entry in current):
            continue
        if not known:
            raise Failure(f"{name}: no coverage data of test {test} in {folder} "
                          f"newer than {binary}")
        missing.append(f"{test} in {folder}")
    stale = sum(entry.endswith(".dat") for entry in entries) - len(current)
    return [os.path.join(folder, entry) for entry in current], stale


def demod_data(spec, seeds):
    """Coverage files of the demodulator: every test of the list from the top-level run
    and from the run of each seed of the sweep."""
    name, tb_dir, test_list = spec.split(":")
    binary = os.path.join(tb_dir, "obj", "Vfk_demod_tb")
    if not os.path.isfile(binary):
        raise Failure(f"{name}: no testbench binary {binary}")
    stamp = os.path.getmtime(binary)
    tests = list_tests(test_list)
    missing = []
    files, stale = run_data(name, os.path.join(tb_dir, "logs"), stamp, tests, binary, missing)
    for seed in seeds:
        more, older = run_data(name, os.path.join(tb_dir, "sweep", seed), stamp, tests, binary,
                               missing)
        files += more
        stale += older
    print(f"{name}: {len(files)} runs, the top-level run and {len(seeds)} sweep seeds"
          + (f", {stale} older data files ignored" if stale else ""))
    for entry in missing:
        print(f"{name}: no data of the known issue {entry}, whose run failed")
    return files


def split_points(points, exclusions):
    """Points of the design's files, one a source position over all instances,
    and the hits of each cover property."""
    design, cover = {}, {}
    for fields, count in points:
        path = os.path.normpath(os.path.relpath(fields["f"]) if os.path.isabs(fields["f"])
                                else fields["f"])
        kind = fields["t"]
        if kind in ("user", "covergroup"):
            name = fields["page"].split("/", 1)[1] + "." + fields.get("o", fields.get("bin", ""))
            cover[name] = cover.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/") \
                or path.startswith("rtl/check/"):
            continue
        line = int(fields["l"])
        matched = [entry for entry in exclusions if entry["file"] == path
                   and line in entry["lines"] and kind in entry["kinds"]]
        for entry in matched:
            entry["used"] += 1
        if matched:
            continue
        module = os.path.splitext(os.path.basename(path))[0]
        key = (path, fields["l"], fields.get("n", ""), kind, fields.get("o", ""))
        if key not in design:
            design[key] = (dict(fields, f=path, page=f"v_{kind}/{module}", h=module), 0)
        design[key] = (design[key][0], design[key][1] + count)
    return list(design.values()), cover


def design_figures(name, files, exclusions, out, failures):
    """Design points of one build over all its runs, and the hits of its cover points."""
    raw = os.path.join(out, f"{name}-raw.dat")
    run("verilator_coverage", "--write", raw, *files)
    points = read_points(raw)
    design, hits = split_points(points, exclusions)
    design_file = os.path.join(out, f"{name}.dat")
    write_points(design_file, design)
    check(name, summary(design_file), failures)
    sources = {os.path.normpath(os.path.relpath(fields["f"]) if os.path.isabs(fields["f"])
                                else fields["f"]) for fields, _ in points}
    return design_file, hits, sources


def annotate(out, name, design_files):
    folder = os.path.join(out, name)
    run("verilator_coverage", "--annotate", folder, "--annotate-all", "--annotate-min", "1",
        *design_files)
    print(f"annotated sources in {folder}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--build", action="append", default=[],
                        help="name:top_dir:cn_dir:test_list, a decoder build")
    parser.add_argument("--demod", help="name:tb_dir:test_list, the demodulator")
    parser.add_argument("--sweep-seeds", default="",
                        help="seeds of the demodulator's sweep, each with its own folder")
    parser.add_argument("--partial", action="store_true",
                        help="accept a run without every build that the lists name")
    args = parser.parse_args()
    if not args.build and not args.demod:
        raise Failure("no build given")

    failures = []
    os.makedirs(args.out, exist_ok=True)
    exclusions = read_exclusions(args.exclusions)
    cover_list = read_cover_list(args.points)
    hits = {}
    seen_files = set()

    # decoder: each build's design points, then the two merged
    if args.build:
        print("decoder")
        design_files = []
        for spec in args.build:
            name = spec.split(":")[0]
            design_file, hits[name], files = design_figures(name, build_data(spec), exclusions,
                                                            args.out, failures)
            design_files.append(design_file)
            seen_files |= files
        merged = os.path.join(args.out, "merged.dat")
        run("verilator_coverage", "--write", merged, *design_files)
        check("merged", summary(merged), failures)
        annotate(args.out, "annotated", [merged])

    # demodulator: its RTL and the shared modules it uses
    if args.demod:
        print("\ndemodulator")
        name = args.demod.split(":")[0]
        design_file, hits[name], files = design_figures(
            name, demod_data(args.demod, args.sweep_seeds.split()), exclusions, args.out,
            failures)
        seen_files |= files
        annotate(args.out, f"annotated-{name}", [design_file])

    # exclusions; in a partial run, those of a file that no build read are not checked
    unchecked = 0
    for entry in exclusions:
        if entry["used"] == 0:
            if args.partial and entry["file"] not in seen_files:
                unchecked += 1
            else:
                failures.append(f"{entry['where']}: exclusion matches no point")
    print(f"\n{len(exclusions)} exclusions, "
          f"{sum(entry['used'] for entry in exclusions)} points excluded"
          + (f", {unchecked} not checked, their files are in no build read" if unchecked else ""))

    # cover points
    print("\ncover points: " + " ".join(f"{name:>8s}" for name in hits) + "     total")
    for point in sorted(set().union(*hits.values()) - set(cover_list)):
        failures.append(f"cover point {point} is not in {args.points}")
    not_read = 0
    for point, (builds, gap) in cover_list.items():
        if not set(builds) & set(hits):
            if not args.partial:
                failures.append(f"cover point {point}: no build of {','.join(builds)} was read")
            not_read += 1
            continue
        counts = []
        for name in hits:
            if name not in builds:
                counts.append("")
            elif point not in hits[name]:
                failures.append(f"{name}: no data for cover point {point}")
                counts.append("-")
            else:
                counts.append(str(hits[name][point]))
        total = sum(int(count) for count in counts if count not in ("", "-"))
        note = "  hit, listed as a known gap" if total and gap else ""
        if total == 0 and gap:
            note = f"  known gap: {gap}"
        elif total == 0:
            failures.append(f"cover point {point} has no hits and is not a known gap")
            note = "  MISSED"
        print(f"  {point:48s} " + " ".join(f"{count:>8s}" for count in counts)
              + f" {total:9d}{note}")
    if not_read:
        print(f"  {not_read} points of builds not read")

    partial = " (partial run: " + ", ".join(sorted(hits)) + " only)" if args.partial else ""
    if failures:
        print(f"\ncoverage: FAIL{partial}\n" + "\n".join(f"  {failure}" for failure in failures))
        return 1
    print(f"\ncoverage: pass{partial}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError) as error:
        print(f"coverage: FAIL\n  {error}")
        sys.exit(1)
