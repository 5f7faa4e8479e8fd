#!/usr/bin/env python3
"""Merge the simulator's coverage of passing tests and report lines, branches and covergroup bins."""

import argparse
import collections
import os
import re
import subprocess
import sys


def read_list(path):
    """RTL files of the shipped build, from its .f list."""
    files = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith("-") and line.endswith(".sv"):
                files.append(os.path.normpath(line))
    return files


def unit_of(path):
    parts = os.path.normpath(path).split(os.sep)
    if len(parts) >= 3 and parts[0] == "rtl":
        return parts[1]
    return None


def read_exclusions(path):
    """Rows of file, lines or bin, kind and reason. Every row needs a reason.

    Line and branch rows give a line or line range. Bin rows (kind bin, or waiting for a
    bin whose design logic is not built yet) give the covergroup bin as group.point.bin.
    """
    rows = []
    bins = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip():
                sys.exit(f"{path}:{number}: want file, lines or bin, kind and reason, tab separated")
            file, lines, kind, reason = (field.strip() for field in fields)
            if kind in ("bin", "waiting"):
                if lines.count(".") < 2:
                    sys.exit(f"{path}:{number}: a bin is named group.point.bin")
                bins[lines] = {"file": os.path.normpath(file), "kind": kind, "reason": reason}
                continue
            if kind not in ("line", "branch", "both"):
                sys.exit(f"{path}:{number}: kind must be line, branch, both, bin or waiting")
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if not match:
                sys.exit(f"{path}:{number}: lines must be N or N-M")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            rows.append({"file": os.path.normpath(file), "first": first, "last": last,
                         "kind": kind, "reason": reason, "used": 0})
    return rows, bins


def excluded(rows, file, line, kind):
    for row in rows:
        if row["file"] == file and row["first"] <= line <= row["last"] and row["kind"] in (kind, "both"):
            row["used"] += 1
            return True
    return False


def read_info(path):
    """Line and branch points of an lcov file, keyed by source file."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                current = os.path.normpath(raw[3:])
            elif raw.startswith("DA:"):
                number, count = raw[3:].split(",")[:2]
                lines[current][int(number)] = lines[current].get(int(number), 0) + int(count)
            elif raw.startswith("BRDA:"):
                # Points are counted by source line and kind, so the parameter sets of a
                # module share them, as they share its lines.
                number, block, name, count = raw[5:].split(",")
                key = (int(number), block, name)
                hits = 0 if count == "-" else int(count)
                branches[current][key] = branches[current].get(key, 0) + hits
            elif raw in ("end_of_record", "TN:verilator_coverage") or raw[:3] in ("LF:", "LH:", "BRF", "BRH"):
                continue
            elif raw.startswith(("FN", "TN")):
                continue
            elif raw:
                sys.exit(f"{path}: unexpected line: {raw}")
    return lines, branches


def read_records(path, kind):
    """Fields and count of every point of one kind in a coverage data file."""
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, count = raw[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") == kind:
                yield fields, int(count)


def read_user_points(path):
    """Cover points written by the tests (SVA cover properties), by file."""
    points = collections.defaultdict(lambda: [0, 0])
    for fields, count in read_records(path, "user"):
        file = os.path.normpath(fields.get("f", ""))
        points[file][1] += 1
        points[file][0] += count > 0
    return points


def read_cover_bins(path):
    """Covergroup bins, as group.point.bin with the file and the count summed over instances."""
    bins = collections.OrderedDict()
    for fields, count in read_records(path, "covergroup"):
        name = fields.get("h", "")
        if name.count(".") < 2:
            sys.exit(f"{path}: covergroup bin without a group.point.bin name: {name!r}")
        entry = bins.setdefault(name, {"file": os.path.normpath(fields.get("f", "")), "count": 0})
        entry["count"] += count
    return bins


def declared_groups(files):
    """Covergroup names declared in the cover modules, so that a group no test reached is named."""
    groups = {}
    for path in files:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(r"\s*covergroup\s+(\w+)", line)
                if match:
                    groups[match.group(1)] = os.path.normpath(path)
    return groups


def report_bins(bins, rows, out):
    """Table of cover points with hit, missed, waiting and excluded bins. Returns the number
    of cover points and a line for each that has a missed or waiting bin."""
    names = list(bins) + sorted(name for name in rows if name not in bins)
    points = collections.OrderedDict()
    for name in names:
        group, point, label = name.split(".", 2)
        entry = points.setdefault(f"{group}.{point}", {"hit": 0, "total": 0, "missed": [], "waiting": [],
                                                       "excluded": 0})
        count = bins[name]["count"] if name in bins else None
        row = rows.get(name)
        if row and row["kind"] == "bin":
            entry["excluded"] += 1
            if count:
                print(f"coverage: excluded bin {name} was hit {count} times")
            continue
        if row and row["kind"] == "waiting":
            entry["waiting"].append(label)
            if count:
                print(f"coverage: waiting bin {name} was hit {count} times, its row can go")
            continue
        entry["total"] += 1
        if count:
            entry["hit"] += 1
        else:
            entry["missed"].append(label)

    table = [("cover point", "bins hit", "waiting", "excluded", "result")]
    failing = []
    for point, entry in points.items():
        point_ok = not entry["missed"] and not entry["waiting"]
        if not point_ok:
            waiting = f", {len(entry['waiting'])} waiting" if entry["waiting"] else ""
            failing.append(f"{point}: {entry['hit']} of {entry['total']} bins hit{waiting}")
        result = "pass" if point_ok else ("waiting" if not entry["missed"] else "fail")
        table.append((point, f"{entry['hit']}/{entry['total']}", str(len(entry["waiting"])),
                      str(entry["excluded"]), result))
    widths = [max(len(str(row[i])) for row in table) for i in range(len(table[0]))]
    with open(os.path.join(out, "cover_points.txt"), "w", encoding="utf-8") as handle:
        for row in table:
            text = "  ".join(str(cell).ljust(width) for cell, width in zip(row, widths))
            print(text)
            handle.write(text + "\n")
        handle.write("\n")
        for point, entry in points.items():
            for label in entry["missed"]:
                handle.write(f"{point}.{label} missed\n")
            for label in entry["waiting"]:
                handle.write(f"{point}.{label} waiting: {rows[point + '.' + label]['reason']}\n")
        for name in names:
            if name in bins:
                handle.write(f"{name} {bins[name]['count']}\n")
    hit = sum(entry["hit"] for entry in points.values())
    total = sum(entry["total"] for entry in points.values())
    waiting = sum(len(entry["waiting"]) for entry in points.values())
    print(f"coverage: {hit} of {total} cover bins hit, {waiting} waiting, "
          f"missed and waiting bins in {os.path.join(out, 'cover_points.txt')}")
    return len(points), failing


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True, help="test names, space separated")
    parser.add_argument("--extra", default="", help="tests outside make test, merged when their own status is pass")
    parser.add_argument("--build", required=True, help="test build folder")
    parser.add_argument("--list", required=True, help="file list of the shipped build")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--cover-files", required=True, help="cover module sources, space separated")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--check", required=True, help="line and branch verdict, pass or fail")
    parser.add_argument("--points-check", required=True, help="cover point verdict, with its log beside it")
    args = parser.parse_args()

    # The cover point check writes its log in the form of a test's, so that the CI summary can match
    # the failing cover points against the known-issues list.
    def write(ok, points, failing, problems):
        name = os.path.basename(args.points_check)
        points_ok = points > 0 and not failing and not problems
        with open(args.check, "w", encoding="utf-8") as handle:
            handle.write("pass\n" if ok else "fail\n")
        with open(args.points_check, "w", encoding="utf-8") as handle:
            handle.write("pass\n" if points_ok else "fail\n")
        with open(args.points_check + ".log", "w", encoding="utf-8") as handle:
            handle.write(f"{name}: {'pass' if points_ok else 'fail'}\n")
            handle.writelines(f"{name}: CHECK FAILED: {line}\n" for line in failing)
            handle.writelines(f"{name}: FAIL: {line}\n" for line in problems)
            if failing:
                handle.write(f"{name}: FAIL: {len(failing)} of {points} checks failed\n")
        return points_ok

    def verdict(ok, points=0, failing=(), problems=("no cover point data",)):
        points_ok = write(ok, points, failing, problems)
        print(f"coverage: lines and branches {'pass' if ok else 'fail'}, cover points {'pass' if points_ok else 'fail'}")
        return 0 if ok and points_ok else 1

    # Both checks fail until the report has finished.
    write(False, 0, (), ("the report did not finish",))

    # PASSING TESTS
    inputs = []
    skipped = []
    # A test outside make test has only the status file of its own run.
    runs = [(test, os.path.join(args.build, "results", test)) for test in args.tests.split()]
    runs += [(test, os.path.join(args.build, test, "status")) for test in args.extra.split()]
    for test, result in runs:
        data = os.path.join(args.build, test, "coverage.dat")
        status = open(result, encoding="utf-8").read().strip() if os.path.exists(result) else "did not run"
        if status != "pass":
            skipped.append((test, status))
        elif not os.path.exists(data):
            print(f"coverage: {test} passed but wrote no coverage file {data}")
            return verdict(False)
        else:
            inputs.append(data)
    for test, status in skipped:
        print(f"coverage: {test} left out ({status})")
    if not inputs:
        print("coverage: no passing test with coverage data")
        return verdict(False)

    # MERGE
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + inputs,
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                     "--annotate-min", "1", merged]):
        run = subprocess.run(command, capture_output=True, text=True, check=False)
        if run.returncode != 0:
            print(f"coverage: {command[0]} {command[1]} failed\n{run.stdout}{run.stderr}")
            return verdict(False)

    lines, branches = read_info(info)
    users = read_user_points(merged)
    exclusions, bin_rows = read_exclusions(args.exclude)
    cover_bins = read_cover_bins(merged)
    groups = declared_groups(args.cover_files.split())
    seen_groups = {name.split(".", 1)[0] for name in cover_bins}
    absent = sorted(group for group in groups if group not in seen_groups)
    if not groups:
        print("coverage: no covergroup declared in the cover files")
        return verdict(False)

    # PER UNIT
    # Every file of the shipped list counts, and so does any other design file that a test
    # ran. A package with no coverage point holds types and constants only and is left out.
    files = read_list(args.list)
    files += sorted(file for file in set(lines) | set(branches) if unit_of(file) and file not in files)
    units = collections.OrderedDict()
    missing = []
    uncovered = []
    for file in files:
        unit = unit_of(file)
        if unit is None:
            continue
        if file not in lines and file not in branches:
            if file.endswith("_pkg.sv"):
                continue
            missing.append(file)
        row = units.setdefault(unit, [0, 0, 0, 0, 0, 0, 0, 0])
        for number, count in lines.get(file, {}).items():
            if excluded(exclusions, file, number, "line"):
                row[2] += 1
                continue
            row[1] += 1
            row[0] += count > 0
            if count == 0:
                uncovered.append(f"{file}:{number} line")
        for (number, _, name), count in sorted(branches.get(file, {}).items()):
            if excluded(exclusions, file, number, "branch"):
                row[5] += 1
                continue
            row[4] += 1
            row[3] += count > 0
            if count == 0:
                uncovered.append(f"{file}:{number} branch {name}")
        row[6] += users[file][0]
        row[7] += users[file][1]

    table = [("unit", "lines", "line %", "branches", "branch %", "excluded", "cover points", "result")]
    total = [0] * 8
    ok = True
    for unit, row in units.items():
        total = [a + b for a, b in zip(total, row)]
        line_pct = percent(row[0], row[1])
        branch_pct = percent(row[3], row[4])
        unit_ok = row[1] > 0 and line_pct >= args.target and (row[4] == 0 or branch_pct >= args.target)
        ok = ok and unit_ok
        table.append((unit, f"{row[0]}/{row[1]}", f"{line_pct:.1f}", f"{row[3]}/{row[4]}",
                      f"{branch_pct:.1f}" if row[4] else "-", f"{row[2]}+{row[5]}",
                      f"{row[6]}/{row[7]}" if row[7] else "-", "pass" if unit_ok else "fail"))
    # The whole design passes only when every unit does.
    total_ok = ok and percent(total[0], total[1]) >= args.target and percent(total[3], total[4]) >= args.target
    ok = total_ok
    table.append(("total", f"{total[0]}/{total[1]}", f"{percent(total[0], total[1]):.1f}",
                  f"{total[3]}/{total[4]}", f"{percent(total[3], total[4]):.1f}", f"{total[2]}+{total[5]}",
                  f"{total[6]}/{total[7]}" if total[7] else "-", "pass" if total_ok else "fail"))

    widths = [max(len(str(row[i])) for row in table) for i in range(len(table[0]))]
    with open(os.path.join(args.out, "coverage.txt"), "w", encoding="utf-8") as handle:
        for row in table:
            text = "  ".join(str(cell).ljust(width) for cell, width in zip(row, widths))
            print(text)
            handle.write(text + "\n")

    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("".join(point + "\n" for point in uncovered))

    print()
    points, failing = report_bins(cover_bins, bin_rows, args.out)
    problems = [f"covergroup {group} of {groups[group]} has no data in any passing test" for group in absent]
    for problem in problems:
        print(f"coverage: {problem}")
    ok = ok and not absent

    for file in missing:
        print(f"coverage: no data for {file}")
    for row in exclusions:
        if row["used"] == 0:
            print(f"coverage: exclusion {row['file']}:{row['first']}-{row['last']} matches no point")
    print(f"coverage: {len(inputs)} tests merged, target {args.target:g}% of lines and branches a unit")
    return verdict(ok, points, failing, problems)


if __name__ == "__main__":
    sys.exit(main())
