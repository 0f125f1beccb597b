#!/usr/bin/env python3
"""Merge the coverage data of the passing runs and check it against the targets."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests"))
from known import read_known  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]

# Arms of a decision as Verilator's line coverage names them. Every other
# line point is a plain statement block.
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class ReportError(Exception):
    pass


def rtl_files(path):
    """Source files of a file list, relative to the project root."""
    files = []
    for line in path.read_text().splitlines():
        entry = line.split("//")[0].strip()
        if entry.endswith((".sv", ".svh", ".v")):
            files.append(Path(entry).as_posix())
    if not files:
        raise ReportError(f"{path} lists no source file")
    return files


def read_results(path, data):
    """Data files of the passing runs, and the result lines of the others."""
    passing, left_out = [], []
    if not path.exists():
        raise ReportError(f"no results file {path}")
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        words = line.split()
        if len(words) < 3 or words[0] not in ("PASS", "XPASS", "FAIL", "XFAIL"):
            raise ReportError(f"unparsed result line: {line}")
        if words[0] in ("PASS", "XPASS"):
            dat = data / f"{words[1]}.{words[2]}.dat"
            if not dat.is_file() or dat.stat().st_size == 0:
                raise ReportError(f"passing run {words[1]} {words[2]} wrote no coverage data")
            passing.append(dat)
        else:
            left_out.append(line)
    if not passing:
        raise ReportError("no passing run to take coverage from")
    return passing, left_out


def verilator_coverage(args):
    tool = shutil.which("verilator_coverage")
    if not tool:
        raise ReportError("verilator_coverage not found")
    done = subprocess.run([tool, *args], cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0:
        raise ReportError(f"verilator_coverage {args[0]} failed: {done.stderr.strip()[-400:]}")


def span(text, line):
    """Source lines of a point's S field, such as 12, 12-14 or 12-14,17."""
    if not text:
        return [line]
    lines = []
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ReportError(f"unparsed line span {text!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.extend(range(first, last + 1))
    return lines


def read_points(path):
    """Coverage points of a data file, counts summed over hierarchies."""
    points = defaultdict(int)
    text = path.read_text()
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path} is not a Verilator coverage file")
    for line in lines[1:]:
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"unparsed coverage line: {line[:120]}")
        fields = {}
        for item in match.group(1).split("\001")[1:]:
            key, sep, value = item.partition("\002")
            if not sep:
                raise ReportError(f"unparsed coverage key: {item[:80]}")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ReportError(f"coverage point without {key}: {line[:120]}")
        name = (Path(fields["f"]).resolve().relative_to(ROOT).as_posix()
                if Path(fields["f"]).is_absolute() and ROOT in Path(fields["f"]).resolve().parents
                else Path(fields["f"]).as_posix())
        key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"],
               fields.get("S", ""))
        points[key] += int(match.group(2))
    return points


def find_line(text, source, hint, start, what):
    """Line number of a source text, by its hint, its only match or its first match from start."""
    wanted = " ".join(source.split())
    if hint and 0 < hint <= len(text) and text[hint - 1] == wanted:
        return hint
    found = [index + 1 for index, row in enumerate(text) if row == wanted and index + 1 >= start]
    if start > 1 and found:
        return found[0]
    if len(found) != 1:
        raise ReportError(f"{what}: \"{source}\" matches {len(found)} lines, give the line number")
    return found[0]


def read_exclusions(path, sources):
    """Exclusions as (file, first line, last line, arm or None, reason, entry line).

    A single source line takes the points whose span starts on it. A range
    "<first>" .. "<last>" takes every point inside it, the last line being
    the first match at or after the first.
    """
    entries = []
    pattern = re.compile(r'(\S+?)(?::(\d+))?\s+"([^"]+)"(?:\s+\.\.\s+"([^"]+)")?(?:\s+(\w+))?'
                         r'\s*#\s*(\S.*)')
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = pattern.fullmatch(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: expected <file>[:<line>] \"<source>\" "
                              "[.. \"<last source>\"] [<arm>] # <reason>")
        name, hint, source, last_source, comment, reason = match.groups()
        if name not in sources:
            raise ReportError(f"{path}:{number}: {name} is not an RTL file")
        text = [" ".join(row.split()) for row in sources[name]]
        what = f"{path}:{number}"
        first = find_line(text, source, int(hint) if hint else 0, 1, what)
        last = find_line(text, last_source, 0, first, what) if last_source else None
        entries.append((name, first, last, comment, reason, number))
    return entries


def read_known_figures(path):
    """Reasons of the known-issues list's cover and coverage lines."""
    figures = read_known(path, "coverage")
    for kind in figures:
        if kind not in ("line", "branch"):
            raise ReportError(f"known issue 'coverage {kind}': expected line or branch")
    return read_known(path, "cover"), figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def fraction(hit, total):
    if not total:
        return f"{'-':>17}"
    return f"{hit:>5}/{total:<4} {percent(hit, total):5.1f}%"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", type=Path, required=True, help="result lines of the runs")
    parser.add_argument("--data", type=Path, required=True, help="folder of the runs' data files")
    parser.add_argument("--rtl-f", type=Path, required=True, help="RTL file list")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True, help="known-issues list")
    parser.add_argument("--target", type=float, required=True, help="line and branch target, %%")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    files = rtl_files(args.rtl_f)
    sources = {}
    for name in files:
        if not (ROOT / name).is_file():
            raise ReportError(f"RTL file {name} not found")
        sources[name] = (ROOT / name).read_text().splitlines()

    passing, left_out = read_results(args.results, args.data)
    merged.unlink(missing_ok=True)
    verilator_coverage(["--write", str(merged.resolve()), *[str(p.resolve()) for p in passing]])
    verilator_coverage(["--write-info", str((args.out / "merged.info").resolve()),
                        str(merged.resolve())])
    annotated = args.out / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    verilator_coverage(["--annotate", str(annotated.resolve()), "--annotate-all",
                        "--annotate-points", str(merged.resolve())])
    points = read_points(merged)

    # verilator_coverage passes over lines it cannot read, so every input is
    # read here as well and the merge must agree with their sum
    total = defaultdict(int)
    for path in passing:
        for key, count in read_points(path).items():
            total[key] += count
    if total != points:
        raise ReportError("merged data disagrees with the sum of the runs")
    exclusions = read_exclusions(args.exclusions, sources)
    covers_known, figures_known = read_known_figures(args.known)

    # Exclusions take the points whose span starts on their line, or lies
    # inside their range
    excluded = {}
    for name, first, last, comment, reason, number in exclusions:
        def inside(lines):
            if last is None:
                return lines[0] == first
            return all(first <= line <= last for line in lines)

        taken = [key for key in points
                 if key[0] == name and key[3] in ("line", "branch")
                 and inside(span(key[5], key[1])) and (comment is None or key[4] == comment)]
        if not taken:
            raise ReportError(f"{args.exclusions}:{number}: no coverage point at {name}:{first}"
                              + (f" to {last}" if last else "")
                              + (f" as {comment}" if comment else ""))
        for key in taken:
            excluded[key] = reason

    # Lines and branches of every RTL file
    line_count = {name: defaultdict(int) for name in files}
    line_excluded = {name: set() for name in files}
    branches = {name: [] for name in files}
    outside = 0
    for key, count in points.items():
        name, line, _, kind, comment, text = key
        if kind not in ("line", "branch"):
            continue
        if name not in line_count:
            outside += 1
            continue
        if key in excluded:
            line_excluded[name].update(span(text, line))
            continue
        for covered in span(text, line):
            line_count[name][covered] = max(line_count[name][covered], count)
        if kind == "branch" or comment in BRANCH_COMMENTS:
            branches[name].append((key, count))
        elif comment != "block":
            raise ReportError(f"line point of unknown kind {comment!r} at {name}:{line}")
    if outside:
        raise ReportError(f"{outside} line or branch point(s) outside the RTL, "
                          "the coverage configuration should leave them out")

    report = []
    holes = []
    empty = []
    report.append(f"{'File':<28} {'Lines':>15} {'Branches':>15}")
    totals = [0, 0, 0, 0]
    for name in files:
        counts = line_count[name]
        measured = set(counts)
        lines_hit = sum(1 for line in measured if counts[line] > 0)
        arms = branches[name]
        arms_hit = sum(1 for _, count in arms if count > 0)
        if not measured and not arms:
            empty.append(Path(name).name)
            continue
        totals = [totals[0] + lines_hit, totals[1] + len(measured), totals[2] + arms_hit,
                  totals[3] + len(arms)]
        low = min(percent(lines_hit, len(measured)), percent(arms_hit, len(arms))) < args.target
        report.append(f"{Path(name).name:<28} {fraction(lines_hit, len(measured))} "
                      f"{fraction(arms_hit, len(arms))}" + ("  (file under target)" if low else ""))
        for line in sorted(measured):
            if counts[line] == 0:
                holes.append(f"{name}:{line}: line  {sources[name][line - 1].strip()}")
        for (key, count) in sorted(arms, key=lambda item: (item[0][1], item[0][4])):
            if count == 0:
                holes.append(f"{name}:{key[1]}: {key[4]}  {sources[name][key[1] - 1].strip()}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(f"{'Total':<28} {fraction(totals[0], totals[1])} {fraction(totals[2], totals[3])}")
    if empty:
        report.append(f"No line or branch point in {', '.join(empty)}")

    report.append("")
    report.append(f"Excluded ({len(excluded)} point(s), from {args.exclusions})")
    for key, reason in sorted(excluded.items()):
        report.append(f"  {key[0]}:{key[1]} {key[4]} hit {points[key]}: {reason}")

    # Cover properties
    covers = {}
    for key, count in points.items():
        if key[3] != "user":
            continue
        name = key[4]
        if name == "cover":
            raise ReportError(f"cover property without a label at {key[0]}:{key[1]}")
        place = (key[0], key[1])
        if name in covers and covers[name][0] != place:
            raise ReportError(f"cover name {name} used at {covers[name][0]} and {place}")
        covers[name] = (place, covers.get(name, (place, 0))[1] + count)
    for name in covers_known:
        if name not in covers:
            raise ReportError(f"known issue 'cover {name}' names no cover property")
    if not covers:
        raise ReportError("no cover property in the data")

    verdicts = []
    report.append("")
    report.append("Cover points")
    for name in sorted(covers):
        count = covers[name][1]
        verdict = "PASS" if count > 0 else "FAIL"
        note = ""
        if name in covers_known:
            verdict = "X" + verdict
            note = f"  (known issue: {covers_known[name]})"
        verdicts.append(verdict)
        report.append(f"{verdict} cover {name} hit {count}{note}")

    report.append("")
    for kind, figure, hit, total in (("line", line_total, totals[0], totals[1]),
                                     ("branch", branch_total, totals[2], totals[3])):
        verdict = "PASS" if figure >= args.target else "FAIL"
        note = ""
        if kind in figures_known:
            verdict = "X" + verdict
            note = f"  (known issue: {figures_known[kind]})"
        verdicts.append(verdict)
        report.append(f"{verdict} coverage {kind} {figure:.1f}% ({hit}/{total}) "
                      f"against {args.target:g}%{note}")

    if left_out:
        report.append("")
        report.append("Runs left out of the figures:")
        report.extend(f"  {line}" for line in left_out)

    (args.out / "holes.txt").write_text("".join(f"{hole}\n" for hole in holes))
    report.append("")
    report.append(f"{len(holes)} unhit line(s) and arm(s) listed in {args.out / 'holes.txt'}, "
                  f"annotated sources in {annotated}")
    if "XPASS" in verdicts:
        report.append("XPASS: these known issues now pass, take them out of the list:")
        report.extend([line for line in report if line.startswith("XPASS ")])
    failed = verdicts.count("FAIL")
    xfail = verdicts.count("XFAIL")
    if xfail:
        report.append(f"XFAIL: {xfail} known issue(s) still fail, counted in neither total")
    report.append(f"{verdicts.count('PASS') + verdicts.count('XPASS')} passed, {failed} failed")
    text = "\n".join(report) + "\n"
    (args.out / "report.txt").write_text(text)
    print(text, end="")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
