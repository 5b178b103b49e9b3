#!/usr/bin/env python3
"""Wall time of a CI test pool on a smaller machine, from the entry times of a run"""
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Share of the top entry's CPU taken by each of its three builds, measured on two cores at
# -O1. A run that records each build's own time file replaces these.
TOP_SHARES = {"top": 0.35, "top_cov": 0.47, "top_intra": 0.18}

WAITS_FOR_TOP = {"case", "stages", "xinit", "xinit_small", "model"}


def read_list(path, regress):
    entries = []
    for line in open(path):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] == "regress":
            if not regress:
                continue
            words = words[1:]
        known = words[0] == "known"
        if known:
            words = words[1:]
        entries.append((known, words[0], words[1] if len(words) > 1 else "-"))
    return entries


def read_times(build):
    """Entry name to (wall, cpu), from the time files of a run or the time table of its log"""
    times = {}
    tests = os.path.join(build, "tests")
    if os.path.isdir(build):
        lists = [name for name in os.listdir(build) if name.endswith(".list")]
        if len(lists) != 1 or not os.path.isdir(tests):
            sys.exit(f"ci_estimate: {build} needs one .list file and a tests folder")
        for index, (_, kind, argument) in enumerate(read_list(os.path.join(build, lists[0]), True)):
            path = os.path.join(tests, f"{index}.time")
            if os.path.exists(path):
                fields = open(path).read().splitlines()[-1].split()
                times[f"{kind} {argument}"] = (float(fields[0]), float(fields[1]) + float(fields[2]))
        return times, os.path.join(build, lists[0]), tests
    for line in open(build):
        match = re.match(r"TIME (\S+) (\S+)\s+(\d+)\s+(\d+)\s*$", line)
        if match:
            times[f"{match[1]} {match[2]}"] = (float(match[3]), float(match[4]))
    return times, None, None


def top_shares(tests, coverage):
    shares = dict(TOP_SHARES)
    if tests:
        measured = {}
        for name in shares:
            path = os.path.join(tests, f"{name}_build.seconds")
            if os.path.exists(path):
                fields = open(path).read().splitlines()[-1].split()
                measured[name] = float(fields[1]) + float(fields[2])
        if len(measured) == len(shares):
            shares = measured
    if not coverage:
        shares.pop("top_cov")
    total = sum(shares.values())
    return {name: value / total for name, value in shares.items()}


def mutant_tests():
    tests = {}
    with open(os.path.join(ROOT, "dv/mutants/table.tsv")) as table:
        next(table)
        for line in table:
            fields = line.rstrip("\n").split("\t")
            kind, name = fields[7].split()
            tests[fields[0]] = f"unit {name}" if kind == "unit" else f"case dv/tests/cases/{name}.case"
    return tests


class Entry:
    def __init__(self, name, parts, after):
        self.name = name
        self.parts = parts          # [remaining CPU seconds, threads]
        self.after = after          # entry name that must finish first, or None
        self.start = self.end = None


def simulate(entries, jobs, cores):
    """Entries start in list order on free slots, hold the slot while they wait, and share
    the cores in proportion to their threads"""
    names = {entry.name for entry in entries}
    finished = {}
    waiting = list(entries)
    running = []
    now = 0.0
    idle = 0.0
    while waiting or running:
        while waiting and len(running) < jobs:
            entry = waiting.pop(0)
            entry.start = now
            running.append(entry)
        active = [entry for entry in running
                  if entry.after is None or entry.after in finished or entry.after not in names]
        demand = sum(part[1] for entry in active for part in entry.parts if part[0] > 0)
        if demand == 0:
            blocked = [entry.name for entry in running]
            sys.exit(f"ci_estimate: deadlock, every slot waits ({', '.join(blocked)})")
        scale = min(1.0, cores / demand)
        step = min(part[0] / (part[1] * scale) for entry in active for part in entry.parts
                   if part[0] > 0)
        idle += step * max(0.0, cores - demand)
        now += step
        for entry in active:
            for part in entry.parts:
                if part[0] > 0:
                    part[0] = max(0.0, part[0] - step * part[1] * scale)
        for entry in list(running):
            if all(part[0] <= 1e-9 for part in entry.parts):
                entry.end = now
                finished[entry.name] = now
                running.remove(entry)
    return now, idle


def main():
    parser = argparse.ArgumentParser(
        description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter,
        epilog="example, the list of this tree on two cores with the times of an earlier run:\n"
               "  KUL_LIST_ONLY=1 scripts/ci.sh build/next\n"
               "  scripts/ci_estimate.py build --list build/next/ci.list --jobs 2 --cores 2")
    parser.add_argument("run", help="build folder of a CI run, or its log")
    parser.add_argument("--list", help="test list to estimate (default: the run's own)")
    parser.add_argument("--jobs", type=int, default=2, help="pool size (KUL_JOBS)")
    parser.add_argument("--cores", type=float, default=2)
    parser.add_argument("--scale", type=float, default=1.0,
                        help="CPU time factor of the smaller machine")
    parser.add_argument("--no-coverage", action="store_true")
    parser.add_argument("--cpu", action="append", default=[], metavar="ENTRY=SECONDS",
                        help="replace the CPU time of one entry, for example 'unit kul_rec=300'")
    parser.add_argument("--build", action="append", default=[], metavar="BUILD=SECONDS",
                        help="replace the CPU time of one build of the top entry (top, top_cov or "
                             "top_intra), for example 'top_cov=600'")
    parser.add_argument("--show", type=int, default=10, help="entries listed at the end")
    args = parser.parse_args()

    times, own_list, tests = read_times(args.run)
    for item in args.cpu:
        name, seconds = item.rsplit("=", 1)
        wall = times.get(name, (float(seconds), float(seconds)))[0]
        times[name] = (wall, float(seconds))
    list_path = args.list or own_list
    if not list_path:
        sys.exit("ci_estimate: a log needs --list")
    listed = read_list(list_path, "regress" in os.path.basename(list_path))

    shares = top_shares(tests, not args.no_coverage)
    builds = {}
    for item in args.build:
        name, seconds = item.rsplit("=", 1)
        if name not in TOP_SHARES:
            sys.exit(f"ci_estimate: no build {name} in the top entry")
        builds[name] = float(seconds) * args.scale
    mutants = mutant_tests()
    entries = []
    coverage = None
    missing = []
    for _, kind, argument in listed:
        name = f"{kind} {argument}"
        if name not in times:
            missing.append(name)
            continue
        wall, cpu = times[name]
        cpu *= args.scale
        if kind == "top":
            # Three builds at once, each at the pool's job count
            parts = [[builds.get(build, cpu * share), args.jobs] for build, share in shares.items()]
        else:
            threads = min(args.cores, max(1.0, cpu / wall if wall > 0 else 1.0))
            parts = [[cpu, threads]]
        after = None
        if kind in WAITS_FOR_TOP:
            after = "top -"
        elif kind == "mutant":
            after = mutants.get(argument)
        entry = Entry(name, parts, after)
        if kind == "coverage":
            coverage = entry
        else:
            entries.append(entry)
    if missing:
        print(f"no time for {len(missing)} entries, left out: {'; '.join(missing)}")

    total_cpu = sum(part[0] for entry in entries for part in entry.parts)
    pool, idle = simulate(entries, args.jobs, args.cores)
    after_pool = coverage.parts[0][0] if coverage else 0.0
    print(f"entries {len(entries) + (coverage is not None)}, CPU {total_cpu + after_pool:.0f} s")
    print(f"{args.jobs} jobs on {args.cores:g} cores: pool {pool:.0f} s, coverage {after_pool:.0f} s, "
          f"total {pool + after_pool:.0f} s ({(pool + after_pool) / 60:.1f} minutes)")
    print(f"idle core-seconds in the pool {idle:.0f}, lower bound CPU/cores "
          f"{total_cpu / args.cores:.0f} s")
    if args.show > 0:
        print("last to finish (start and end, seconds):")
        for entry in sorted(entries, key=lambda entry: entry.end)[-args.show:]:
            print(f"  {entry.name:50s} {entry.start:7.0f} {entry.end:7.0f}")


if __name__ == "__main__":
    main()
