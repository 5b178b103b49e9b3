#!/usr/bin/env python3
"""Link separately synthesized netlists into one, and count cells by submodule."""
import re
import sys
from collections import Counter

MODULE = re.compile(r"^module\s+(\S+)\s*\(", re.M)
INSTANCE = re.compile(r"^[ \t]+(\\?\S+)\s+(#\((?:.|\n)*?\n\s*\)\s+)?(\\?\S+)\s*\($", re.M)


def split_modules(text):
    """Module name to body, in file order."""
    starts = [(m.start(), m.group(1)) for m in MODULE.finditer(text)]
    modules = {}
    for i, (start, name) in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        modules.setdefault(name, text[start:end])
    return modules


def link(out_path, part_names, paths):
    """Concatenate the netlists, keeping the first copy of a module.

    Yosys writes the parameters of a blackbox instance, and the timer's reader takes
    none, so they are dropped from the instances of the parts. A part is synthesized
    with its default parameters, which its instances must use.
    """
    modules = {}
    for path in paths:
        for name, body in split_modules(open(path).read()).items():
            modules.setdefault(name, body)

    def strip(match):
        if match.group(1) in part_names and match.group(2):
            return match.group(0).replace(match.group(2), "")
        return match.group(0)

    with open(out_path, "w") as out:
        for body in modules.values():
            out.write(INSTANCE.sub(strip, body) + "\n\n")


def cells(path, top):
    """Print the cells of each submodule kept in the netlist below top."""
    modules = split_modules(open(path).read())
    local = {}
    children = {}
    for name, body in modules.items():
        types = Counter(m.group(1) for m in INSTANCE.finditer(body))
        children[name] = {t: n for t, n in types.items() if t in modules}
        local[name] = sum(n for t, n in types.items() if t not in modules)

    total = {}

    def count(name):
        if name not in total:
            total[name] = local[name] + sum(n * count(t) for t, n in children[name].items())
        return total[name]

    count(top)
    print(f"cells {top} {total[top]} (own logic {local[top]})")
    for child, n in sorted(children[top].items()):
        print(f"cells {child} {n} x {total[child]}")


if __name__ == "__main__":
    if sys.argv[1] == "link":
        link(sys.argv[2], set(sys.argv[3].split()), sys.argv[4:])
    else:
        cells(sys.argv[2], sys.argv[3])
