"""Summarize a synthesis run: total cells, cells per unit and WC setup slack."""

import re
import sys


def fail(message):
    sys.exit(f"synth report: {message}")


def read_stat(path, top):
    """Local cell counts and submodule instances of every module in synth_stat.txt."""
    local = {}
    children = {}
    hierarchy_total = None
    module = None
    in_submodules = False
    with open(path) as stat:
        for line in stat:
            header = re.match(r"=== (.+) ===$", line.strip())
            if header:
                module = header.group(1)
                in_submodules = False
                if module != "design hierarchy":
                    children[module] = []
                continue
            if module is None:
                continue
            fields = line.split()
            if module == "design hierarchy":
                if len(fields) == 3 and fields[2] == top and fields[0].isdigit():
                    hierarchy_total = int(fields[0])
                continue
            if len(fields) == 3 and fields[2] == "cells" and fields[0].isdigit():
                local[module] = int(fields[0])
            elif len(fields) == 3 and fields[1:] == ["-", "submodules"]:
                in_submodules = True
            elif in_submodules and len(fields) == 3 and fields[1] == "-":
                children[module].append((fields[2], int(fields[0])))
            elif not fields:
                in_submodules = False
    # Yosys prints no cell line for a module that only instantiates others
    for name, instances in children.items():
        if name not in local and instances:
            local[name] = 0
    if top not in local:
        fail(f"no statistics for {top} in {path}")
    if hierarchy_total is None:
        # Yosys prints no hierarchy for a top without submodules
        if children[top]:
            fail(f"no design hierarchy total for {top} in {path}")
        hierarchy_total = local[top]
    return local, children, hierarchy_total


def unit_totals(local, children, top):
    """Cells below each unit, summed over its instances, in depth-first order."""
    def cells_below(module):
        if module not in local:
            fail(f"no statistics for submodule {module}")
        return local[module] + sum(count * cells_below(child) for child, count in children[module])

    units = {}

    def walk(module, depth, copies):
        unit = module.split("$")[0]
        entry = units.setdefault(unit, [depth, 0, 0])
        entry[1] += copies
        entry[2] += copies * cells_below(module)
        for child, count in children[module]:
            walk(child, depth + 1, copies * count)

    walk(top, 0, 1)
    return units


def read_slack(path, may_be_empty=False):
    """Worst setup slack from the slack-only table of the timing report, or
    None where the tool says the group has no path and may_be_empty is set"""
    slacks = []
    no_paths = False
    with open(path) as report:
        table = False
        for line in report:
            fields = line.split()
            if fields == ["Group", "Slack"]:
                table = True
            elif line.strip() == "No paths found.":
                no_paths = True
            elif table and len(fields) == 2:
                try:
                    slacks.append(float(fields[1]))
                except ValueError:
                    fail(f"unparsed slack line: {line.strip()}")
    if slacks:
        return min(slacks)
    if no_paths and may_be_empty:
        return None
    fail(f"no setup slack table in {path}")


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: report.py SYNTH_STAT TIMING_REPORT CORE_TIMING_REPORT TOP")
    stat_path, timing_path, core_path, top = sys.argv[1:]

    local, children, hierarchy_total = read_stat(stat_path, top)
    units = unit_totals(local, children, top)
    total = units[top][2]
    if total != hierarchy_total:
        fail(f"cells per unit add up to {total}, Yosys counts {hierarchy_total}")
    slack = read_slack(timing_path)
    # A unit whose inputs or outputs are its only registers has no
    # register-to-register path
    core_slack = read_slack(core_path, may_be_empty=top != "tic_top")

    print(f"{'unit':<24}{'instances':>10}{'cells':>10}")
    for unit, (depth, instances, cells) in units.items():
        print(f"{'  ' * depth + unit:<24}{instances:>10}{cells:>10}")
    print(f"total cells: {total}")
    print(f"worst setup slack at WC: {slack:.1f} ps")
    if core_slack is None:
        print("worst register-to-register setup slack at WC: no such path")
    else:
        print(f"worst register-to-register setup slack at WC: {core_slack:.1f} ps")


if __name__ == "__main__":
    main()
