#!/usr/bin/env python3
# ============================================================================
# hier_cells.py : cells per submodule from a hierarchical stat
# ============================================================================
"""Reads the statistics that the flow writes after hierarchical synthesis
(synth_stat.txt) and prints, for the top and every module below it, the
number of instances and the cells of one instance with its whole subtree.
Macros count as cells, as in the flat run. Exits non-zero when the report
holds no module section, a section has no cell total, or the top is
missing."""

import re
import sys

SECTION_RE = re.compile(r"^=== (.+) ===$")
TOTAL_RE = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
TYPE_RE = re.compile(r"^\s*(\d+)\s+\S+\s+(\S+)$")
LINE_FORMAT = "{:<52} {:>6} {:>10} {:>10}"


def fail(message):
    print(f"FAIL hier cells: {message}")
    sys.exit(1)


def parse(path):
    modules = {}
    name = None
    with open(path) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            section = SECTION_RE.match(line)
            if section:
                name = section.group(1)
                if name == "design hierarchy":
                    name = None
                else:
                    modules[name] = {"total": None, "types": {}}
                continue
            if name is None:
                continue
            total = TOTAL_RE.match(line)
            if total:
                modules[name]["total"] = int(total.group(1))
                continue
            cell_type = TYPE_RE.match(line)
            if cell_type and cell_type.group(2) == "submodules":
                modules[name]["submodules"] = int(cell_type.group(1))
            elif cell_type:
                modules[name]["types"][cell_type.group(2)] = int(cell_type.group(1))

    # A module that holds only submodules has no cell total of its own
    for module in modules.values():
        if module["total"] is None and "submodules" in module:
            module["total"] = module["submodules"]
    return modules


def split_name(name):
    # The slang front end names each elaborated module <module>$<instance
    # path>; other front ends use $paramod$<hash>\<module>
    name = name.lstrip("\\")
    if name.startswith("$paramod"):
        parts = [part for part in name.split("\\") if part]
        return (parts[1] if len(parts) > 1 else name), ""
    module, _, path = name.partition("$")
    return module, path


def short_name(name, parent):
    module, path = split_name(name)
    parent_module, parent_path = split_name(parent) if parent else ("", "")
    parent_path = parent_path or parent_module
    if path and parent_path and path.startswith(parent_path + "."):
        return f"{path[len(parent_path) + 1:]} ({module})"
    if path and parent:
        return f"{path} ({module})"
    return module


def main():
    if len(sys.argv) != 3:
        fail("usage: hier_cells.py <top> <synth_stat.txt>")
    top, path = sys.argv[1], sys.argv[2]
    try:
        modules = parse(path)
    except OSError as error:
        fail(str(error))
    if not modules:
        fail(f"no module section in {path}")
    for name, module in modules.items():
        if module["total"] is None:
            fail(f"no cell total for {name}")
    lookup = {name.lstrip("\\"): name for name in modules}
    if top not in lookup:
        fail(f"top {top} not in {path}")

    flat = {}

    def flat_cells(name):
        if name not in flat:
            module = modules[name]
            cells = module["total"]
            for cell_type, count in module["types"].items():
                sub = lookup.get(cell_type.lstrip("\\"))
                if sub is not None:
                    cells += count * (flat_cells(sub) - 1)
            flat[name] = cells
        return flat[name]

    rows = []

    def walk(name, depth, count, parent=None):
        module = modules[name]
        children = [(lookup[cell_type.lstrip("\\")], number)
                    for cell_type, number in module["types"].items()
                    if cell_type.lstrip("\\") in lookup]
        own = module["total"] - sum(number for _, number in children)
        rows.append(("  " * depth + short_name(name, parent), count, flat_cells(name), own))
        for child, number in sorted(children, key=lambda item: -flat_cells(item[0]) * item[1]):
            walk(child, depth + 1, number, name)

    walk(lookup[top], 0, 1)
    print(LINE_FORMAT.format("Instance (module)", "Count", "Cells", "Own"))
    for row in rows:
        print(LINE_FORMAT.format(*row))
    print(f"PASS hier cells {top}: {flat_cells(lookup[top])} cells in {len(modules)} modules")


if __name__ == "__main__":
    main()
