#!/usr/bin/env python3
"""Merged RTL coverage of a test run: coverage.py OUTDIR DATAFILE..."""
import collections
import os
import re
import subprocess
import sys

LIMIT = 90.0
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = os.path.join(ROOT, "dv/cover/exclusions.tsv")
KNOWN = os.path.join(ROOT, "dv/cover/known.tsv")
POINT_LIST = os.path.join(ROOT, "dv/cover/points.txt")

# Line points that stand for one arm of a decision
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

# Files that belong to a unit other than the one their name starts with
UNIT_OF = {
    "kul_mv_rowstore": "kul_ime",
    "kul_cavlc_len": "kul_ec",
    "kul_cavlc_pkg": "kul_ec",
    "kul_cavlc_tables_pkg": "kul_ec",
    "kul_cavlc_scan": "kul_ec",
    "kul_mb_slice": "kul_mb_ctrl",
    "kul_stream_pass": "kul_stream_in",
    "kul_ctrl": "top",
    "kul_enc_top": "top",
    "kul_enc_intra_top": "top",
}
BUILDS = {"kul_enc_top": "rtl/kul_enc.f", "kul_enc_intra_top": "rtl/kul_enc_intra.f"}
UNITS = ["kul_regs", "kul_mb_ctrl", "kul_rc", "kul_dma", "kul_fetch", "kul_refwin", "kul_ime",
         "kul_fme", "kul_ipe", "kul_rec", "kul_ec", "kul_nal", "kul_dbf", "kul_stream_in"]


def unit_of(path):
    name = os.path.basename(path)[:-3]
    if name in UNIT_OF:
        return UNIT_OF[name]
    for unit in sorted(UNITS, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return "common"


def file_list(path):
    """RTL files of a .f list, nested lists included"""
    files = set()
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        for row in handle:
            row = row.split("//")[0].strip()
            if row.startswith("-f "):
                files |= file_list(row[3:].strip())
            elif row.endswith(".sv"):
                files.add(row)
    return files


def rtl_path(path):
    """Repository path of an RTL file, or None for testbench files"""
    index = path.find("rtl/")
    return path[index:] if index >= 0 else None


def read_points(data):
    """Coverage points of a Verilator data file as (fields, count), and its unread lines"""
    points = []
    unread = []
    with open(data, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", line)
            if not match:
                unread.append(f"{data}:{number}")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points, unread


def read_tsv(path, columns):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.rstrip("\n").split("\t")
            if len(parts) != columns or not parts[-1].strip():
                sys.exit(f"{path}:{number}: expected {columns} tab-separated fields with a reason")
            rows.append(parts)
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) < 3:
        print("usage: coverage.py OUTDIR DATAFILE...", file=sys.stderr)
        print("TEST coverage FAIL (no coverage data)")
        return 1
    out = sys.argv[1]
    inputs = sys.argv[2:]
    os.makedirs(out, exist_ok=True)

    # Every data file named must hold points, so that a lost file never reads as zero
    bad = []
    for path in inputs:
        try:
            points, unread = read_points(path)
        except OSError as error:
            bad.append(f"{path} ({error.strerror})")
            continue
        if unread:
            bad.append(f"{path} (unparsed line {unread[0]})")
        elif not points:
            bad.append(f"{path} (no points)")
    if bad:
        print(f"TEST coverage FAIL (unreadable data: {', '.join(bad)})")
        return 1

    # Merge with the standard tool, and keep lcov data and annotated sources for reading
    merged = os.path.join(out, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + inputs,
                    ["verilator_coverage", "--write-info", os.path.join(out, "merged.info"), merged],
                    ["verilator_coverage", "--annotate-min", "1", "--annotate",
                     os.path.join(out, "annotated"), merged]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stderr[-2000:])
            print(f"TEST coverage FAIL ({command[0]} {command[1]} failed)")
            return 1
    print(f"coverage: {len(inputs)} data files merged into {merged}")

    # Exclusions: file, line, text on that line, reason. Edits elsewhere in a file move its
    # lines, so the rows of one text in one file take the lines that hold that text, in
    # order, when there are exactly as many. Otherwise each row must still stand on its line.
    excluded = set()
    stale = []
    moved = []
    groups = collections.defaultdict(list)
    for path, line, text, _reason in read_tsv(EXCLUSIONS, 4):
        groups[(path, text.strip())].append(line)
    for (path, text), rows in groups.items():
        try:
            with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
                source = handle.read().split("\n")
            numbers = sorted(int(line) for line in rows)
        except (OSError, ValueError):
            stale += [f"{path}:{line}" for line in rows]
            continue
        hits = [number for number, row in enumerate(source, 1) if text in row]
        if len(hits) == len(numbers):
            moved += [f"{path}:{old}->{new}" for old, new in zip(numbers, hits) if old != new]
            excluded |= {(path, number) for number in hits}
            continue
        for number in numbers:
            if number in hits:
                excluded.add((path, number))
            else:
                stale.append(f"{path}:{number}")

    # Lines from the lcov data, branches and cover points from the raw points
    lines = collections.defaultdict(dict)
    source_file = None
    with open(os.path.join(out, "merged.info"), encoding="utf-8") as handle:
        for row in handle:
            if row.startswith("SF:"):
                source_file = rtl_path(row[3:].strip())
            elif row.startswith("DA:") and source_file:
                match = re.match(r"DA:(\d+),(\d+)", row)
                if not match:
                    print(f"TEST coverage FAIL (unparsed lcov line: {row.strip()})")
                    return 1
                key = int(match.group(1))
                lines[source_file][key] = max(lines[source_file].get(key, 0), int(match.group(2)))

    arms = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    merged_points, unread = read_points(merged)
    if unread or not merged_points:
        print(f"TEST coverage FAIL (merged data unreadable at {unread[:1] or merged})")
        return 1
    for fields, count in merged_points:
        page = fields.get("page", "")
        path = rtl_path(fields.get("f", ""))
        if page.startswith("v_user/"):
            # A module specialized by its parameters carries a suffix (kul_cover_mb__I1)
            module = re.sub(r"__.*$", "", page.split("/", 1)[1])
            hier = fields.get("h", "")
            for code, text in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
                hier = hier.replace(code, text)
            name = re.sub(r"^.*u_cover_[a-z]+\W", "", hier)
            covers[(module, name)] += count
        elif path and (page.startswith("v_branch") or fields.get("o") in ARMS):
            arms[(path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))] += count

    # Per-unit tallies
    tally = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = []
    for path, counts in lines.items():
        for number, count in counts.items():
            if (path, number) in excluded:
                continue
            for unit in (unit_of(path), "all"):
                tally[unit][0] += count > 0
                tally[unit][1] += 1
            if count == 0:
                missed_lines.append(f"{path}:{number}")
    missed_arms = []
    for (path, number, _column, kind), count in arms.items():
        if (path, number) in excluded:
            continue
        for unit in (unit_of(path), "all"):
            tally[unit][2] += count > 0
            tally[unit][3] += 1
        if count == 0:
            missed_arms.append(f"{path}:{number} {kind}")

    with open(os.path.join(out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(sorted(set(missed_lines))) + "\n")
        handle.write("\n".join(sorted(set(missed_arms))) + "\n")

    # Per file, with the line numbers that no test reaches
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0, set(), set()])
    for path, counts in lines.items():
        for number, count in counts.items():
            if (path, number) not in excluded:
                per_file[path][0] += count > 0
                per_file[path][1] += 1
                if not count:
                    per_file[path][4].add(number)
    for (path, number, _column, _kind), count in arms.items():
        if (path, number) not in excluded:
            per_file[path][2] += count > 0
            per_file[path][3] += 1
            if not count:
                per_file[path][5].add(number)
    with open(os.path.join(out, "files.txt"), "w", encoding="utf-8") as handle:
        for path in sorted(per_file):
            line_hit, line_total, arm_hit, arm_total, line_set, arm_set = per_file[path]
            handle.write(f"{path}\tlines {line_hit}/{line_total} "
                         f"{percent(line_hit, line_total):.1f}%\tbranches {arm_hit}/{arm_total} "
                         f"{percent(arm_hit, arm_total):.1f}%\tmissed lines "
                         f"{','.join(map(str, sorted(line_set))) or '-'}\tmissed branch lines "
                         f"{','.join(map(str, sorted(arm_set))) or '-'}\n")

    # Each build over the files of its list, counted from every test. A file of a list
    # without a single point in the data is named, so that it cannot drop out unseen.
    absent_files = set()
    for build, listing in BUILDS.items():
        members = file_list(listing)
        absent_files |= {path for path in members if path not in lines}
        for path, counts in lines.items():
            if path not in members:
                continue
            for number, count in counts.items():
                if (path, number) not in excluded:
                    tally[build][0] += count > 0
                    tally[build][1] += 1
        for (path, number, _column, _kind), count in arms.items():
            if path in members and (path, number) not in excluded:
                tally[build][2] += count > 0
                tally[build][3] += 1

    print(f"{'unit':<18} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6}")
    for unit in sorted(tally, key=lambda name: (name == "all", name in BUILDS, name)):
        line_hit, line_total, arm_hit, arm_total = tally[unit]
        print(f"{unit:<18} {line_hit:>6} / {line_total:<6}{percent(line_hit, line_total):>6.1f}"
              f" {arm_hit:>6} / {arm_total:<6}{percent(arm_hit, arm_total):>6.1f}")

    # Cover points against the plan's list, in its order
    known = {row[0]: row[1] for row in read_tsv(KNOWN, 2)}
    with open(POINT_LIST, encoding="utf-8") as handle:
        plan = [row.strip() for row in handle if row.strip() and not row.startswith("#")]
    counts = collections.defaultdict(int)
    for (module, name), count in covers.items():
        counts[f"{module.replace('kul_cover_', '')}.{name}"] += count
    # Files of only continuous assignments and instances carry no points, so the check is
    # that every unit and both builds' testbenches are in the data
    missing_units = [unit for unit in UNITS if not tally[unit][1]]
    benches = {fields.get("h", "").split(".")[0] for fields, _count in merged_points}
    missing_units += [bench for bench in ("tb_enc_top", "tb_enc_intra_top") if bench not in benches]
    if absent_files:
        print(f"RTL files without coverage points: {', '.join(sorted(absent_files))}")
    print("cover points:")
    unhit = []
    known_unhit = []
    absent = []
    for label in plan:
        if label not in counts:
            print(f"  {label:<48} {'-':>10}  NO DATA")
            absent.append(label)
            continue
        count = counts[label]
        state = "hit" if count else ("not hit, known" if label in known else "NOT HIT")
        print(f"  {label:<48} {count:>10}  {state}")
        if not count:
            (known_unhit if label in known else unhit).append(label)
    unlisted = sorted(set(counts) - set(plan))
    stale_known = sorted(label for label in known if label not in plan or counts.get(label))

    failed = False
    # No RTL in the data is a failure, never 100%
    all_lines = percent(tally["all"][0], tally["all"][1]) if tally["all"][1] else 0.0
    all_arms = percent(tally["all"][2], tally["all"][3]) if tally["all"][3] else 0.0
    print(f"TEST coverage_lines {'PASS' if all_lines >= LIMIT else 'FAIL'} "
          f"({all_lines:.1f}% of {tally['all'][1]} RTL lines, limit {LIMIT:.0f}%)")
    print(f"TEST coverage_branches {'PASS' if all_arms >= LIMIT else 'FAIL'} "
          f"({all_arms:.1f}% of {tally['all'][3]} RTL branches, limit {LIMIT:.0f}%)")
    failed |= all_lines < LIMIT or all_arms < LIMIT
    if missing_units:
        print(f"TEST coverage_units FAIL (no data from {', '.join(missing_units)})")
        failed = True
    if stale:
        print(f"TEST coverage_exclusions FAIL (text not found at {', '.join(stale)})")
        failed = True
    if moved:
        print(f"NOTE exclusions found on moved lines: {', '.join(moved)}")
    hit = len(plan) - len(absent) - len(unhit) - len(known_unhit)
    if absent or unhit or unlisted:
        reasons = ([f"no data for {', '.join(absent)}"] if absent else []) + \
                  ([f"not hit: {', '.join(unhit)}"] if unhit else []) + \
                  ([f"not in the plan's list: {', '.join(unlisted)}"] if unlisted else [])
        print(f"TEST cover_points FAIL ({hit} of {len(plan)} hit; {'; '.join(reasons)})")
        failed = True
    else:
        print(f"TEST cover_points PASS ({hit} of {len(plan)} hit, "
              f"{len(known_unhit)} known not hit)")
    if stale_known:
        print(f"NOTE dv/cover/known.tsv lists points that are hit or not in the plan: "
              f"{', '.join(stale_known)}")
    for label in known_unhit:
        print(f"KNOWN cover_{label} FAIL ({known[label]})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
