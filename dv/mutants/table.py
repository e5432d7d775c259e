#!/usr/bin/env python3
import argparse
import csv
import io
import os
import re
import sys

TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "table.rst")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "builds",
           "status", "note"]
ROW = re.compile(r"^   m\d+,")


def read_table():
    with open(TABLE) as handle:
        text = handle.read().split("\n")
    if "   " + ",".join(COLUMNS) not in text:
        raise SystemExit(f"table: no header line {','.join(COLUMNS)}")
    lines = [line[3:] for line in text if ROW.match(line)]
    rows = []
    for cells in csv.reader(lines):
        if len(cells) != len(COLUMNS):
            raise SystemExit(f"table: row {cells[0]} has {len(cells)} cells, not {len(COLUMNS)}")
        row = dict(zip(COLUMNS, cells))
        for column in ("old", "new"):
            row[column] = row[column].removeprefix("``").removesuffix("``")
        rows.append(row)
    return rows


def write_table(rows):
    """Write the rows in place of the table's rows, new ones after the last."""
    with open(TABLE) as handle:
        lines = handle.read().split("\n")
    at = [index for index, line in enumerate(lines) if ROW.match(line)]
    text = []
    for row in rows:
        out = io.StringIO()
        cells = dict(row, old=f"``{row['old']}``", new=f"``{row['new']}``")
        csv.writer(out, lineterminator="").writerow([cells[column] for column in COLUMNS])
        text.append("   " + out.getvalue())
    lines[at[0]:at[-1] + 1] = text
    with open(TABLE + ".tmp", "w") as handle:
        handle.write("\n".join(lines))
    os.replace(TABLE + ".tmp", TABLE)


def kind_of(row):
    if row["test"].startswith("dm-"):
        return "dm"
    return "cn" if row["test"] == "test-cn" else "top"


# a demodulator row runs on the build of its own unit testbench alone
def own_builds(row, names):
    if kind_of(row) == "dm":
        return [name for name in names if name == row["test"]]
    return [name for name in names if name.startswith(kind_of(row) + "-")]


# the waiver limit holds for each block's rows
def block_of(row):
    return "demodulator" if kind_of(row) == "dm" else "decoder"


def command_dm_builds(args):
    print(" ".join(sorted({row["test"] for row in read_table() if kind_of(row) == "dm"})))


def read_tsv(path, width):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        found = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    for cells in found:
        if len(cells) != width:
            raise SystemExit(f"table: {path} has the line {cells}, not {width} fields")
    return found


def read_builds(folder, names):
    """Planting results, failed builds and the rows each build elaborates."""
    planted = {cells[0]: cells for cells in read_tsv(os.path.join(folder, "plant.tsv"), 4)}
    failed = {cells[0].split(":")[0]
              for cells in read_tsv(os.path.join(folder, "builds-failed.txt"), 1)}
    sites = {}
    for name in names:
        path = os.path.join(folder, f"sites-{name}.txt")
        sites[name] = set(open(path).read().split()) if os.path.exists(path) else set()
    return planted, failed, sites


# runs of a build folder, the unchanged copy first
def command_jobs(args):
    planted, _, sites = read_builds(args.dir, args.builds)
    baseline, runs = [], []
    for row in read_table():
        if planted.get(row["id"], ["", ""])[1] != "planted":
            continue
        for name in own_builds(row, args.builds):
            if row["id"] in sites[name]:
                if f"none {name} {row['test']}" not in baseline:
                    baseline.append(f"none {name} {row['test']}")
                runs.append(f"{row['id']} {name} {row['test']}")
    print("\n".join(baseline + runs))


# rows whose planted line a build error names
def command_culprits(args):
    rows = {row["id"]: row for row in read_table()}
    lines = {(rows[ident]["file"], line): ident
             for ident, state, line, _ in read_tsv(args.plant, 4) if state == "planted"}
    found = []
    for log in args.logs:
        with open(log, errors="replace") as handle:
            for path, line in re.findall(r"%Error[^:]*: (\S+?):(\d+):", handle.read()):
                for (file, planted), ident in lines.items():
                    if path.endswith(file) and line == planted and ident not in found:
                        found.append(ident)
    print(",".join(found))


def command_equivalent(args):
    print("\n".join(row["id"] for row in read_table() if row["note"].startswith("equivalent:")))


def verdict(row, planted, failed, sites, results, names):
    """Status of a row, the result on each of its builds and the evidence."""
    cells = planted.get(row["id"])
    if cells is None:
        return "error", "", "the row was not planted"
    if cells[1] != "planted":
        return cells[1].replace("line-gone", "line gone"), "", cells[3]
    own = own_builds(row, names)
    broken = [name for name in own if name in failed]
    if broken:
        return "no-build", "", "the builds " + " ".join(broken) + " failed"
    runs = []
    for name in own:
        if row["id"] not in sites[name]:
            continue
        base = results.get(("none", name, row["test"]))
        if base is None or base[0] != "pass":
            runs.append((name, "error", "the unchanged copy did not pass"))
        else:
            result = results.get((row["id"], name, row["test"]), ("error", "no result"))
            runs.append((name, *result))
    if not runs:
        return "error", "", "no build elaborates the line"
    statuses = [status for _, status, _ in runs]
    status = next(s for s in ("killed", "timeout", "error", "survived") if s in statuses)
    evidence = next(evidence for _, state, evidence in runs if state == status)
    return status, ", ".join(f"{name} {state}" for name, state, _ in runs), evidence


def proofs_of(folder, ident):
    found = []
    prove = os.path.join(folder, "prove")
    for name in sorted(os.listdir(prove)) if os.path.isdir(prove) else []:
        if name.startswith(ident + "-") and name.endswith(".result"):
            with open(os.path.join(prove, name)) as handle:
                found.append((name[len(ident) + 1:-len(".result")], handle.read().strip()))
    return found


# results of a run, failing on survivors and runs without a verdict
def command_summary(args):
    planted, failed, sites = read_builds(args.dir, args.builds)
    results = {tuple(cells[:3]): (cells[3], cells[5])
               for cells in read_tsv(os.path.join(args.dir, "results.tsv"), 6)}
    kinds = {name.split("-")[0] for name in args.builds}
    failing = [f"the unchanged copy gives {status} on {ident[1]} {ident[2]}: {evidence}"
               for ident, (status, evidence) in sorted(results.items())
               if ident[0] == "none" and status != "pass"]
    counts = {}
    waived = {}
    rows = read_table()
    for row in rows:
        if kind_of(row) not in kinds or not own_builds(row, args.builds):
            continue
        status, detail, evidence = verdict(row, planted, failed, sites, results, args.builds)
        counts[status] = counts.get(status, 0) + 1
        note = row["note"]
        if note.startswith("waived:"):
            waived[block_of(row)] = waived.get(block_of(row), 0) + 1
        print(f"mutants: {row['id']} {row['test']} {status} ({detail or 'not run'}) "
              f"{evidence}".rstrip())
        if note.startswith("equivalent:"):
            proofs = proofs_of(args.dir, row["id"])
            print(f"mutants: {row['id']} equivalence "
                  + (", ".join(" ".join(proof) for proof in proofs) or "not proved"))
        if status in ("no-build", "timeout", "error"):
            failing.append(f"{row['id']} ended without a verdict ({status})")
        elif status == "survived" and note.startswith("equivalent:"):
            if not proofs or any(result != "proved" for _, result in proofs):
                failing.append(f"{row['id']} survived and its equivalence was not proved")
        elif status == "survived" and not note.startswith("waived:"):
            failing.append(f"{row['id']} survived")
        if args.record:
            row["status"], row["builds"] = status, detail
    if args.record:
        write_table(rows)
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    if not counts.get("killed"):
        failing.append("no row was killed")
    for block, count in sorted(waived.items()):
        if count > 2:
            failing.append(f"{count} rows of the {block} waived, at most 2 are allowed")
    for line in failing:
        print(f"mutants: FAIL {line}")
    sys.exit(1 if failing else 0)


def main():
    parser = argparse.ArgumentParser(description="mutant table and the results of its runs")
    sub = parser.add_subparsers(dest="command", required=True)
    jobs = sub.add_parser("jobs")
    jobs.add_argument("dir")
    jobs.add_argument("builds", nargs="+")
    culprits = sub.add_parser("culprits")
    culprits.add_argument("plant")
    culprits.add_argument("logs", nargs="*")
    sub.add_parser("equivalent")
    sub.add_parser("dm-builds")
    summary = sub.add_parser("summary")
    summary.add_argument("dir")
    summary.add_argument("builds", nargs="+")
    summary.add_argument("--record", action="store_true", help="write status and builds")
    args = parser.parse_args()
    globals()["command_" + args.command.replace("-", "_")](args)


if __name__ == "__main__":
    main()
