#!/usr/bin/env python3
"""Run every row of the mutant table against its named test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests"))
from known import read_known  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test", "seed", "waiver"]
MAX_WAIVERS = 2
PROOF_TAG = "proved:"
EQUIV_DIR = ROOT / "dv/mutants/equiv"

# Verilator's own make must not join the jobserver of the make that called us
BUILD_ENV = {key: value for key, value in os.environ.items()
             if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


# A row's test runs on the top-level harness, or on the loop engine's unit
# bench when its name starts with loop_unit_. Each is built with its own
# make recipe into its own folder of the copy.
BENCHES = {
    "top": {"target": "tb", "variable": "TB_DIR", "folder": "obj", "binary": "Vtic_top"},
    "loop_unit": {"target": "{folder}/Vtic_loop_unit", "variable": "LOOP_UNIT_DIR",
                  "folder": "loop_unit", "binary": "Vtic_loop_unit"},
}


def shown(path):
    """A path inside the repository relative to it, any other as it is."""
    try:
        return path.relative_to(ROOT)
    except ValueError:
        return path


def bench_of(test):
    return "loop_unit" if test.startswith("loop_unit_") else "top"


def read_table(path):
    rows, problems = [], []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[:len(COLUMNS) - 1] == COLUMNS[:-1]:
            continue
        if len(fields) not in (len(COLUMNS) - 1, len(COLUMNS)):
            problems.append(f"line {number}: {len(fields)} fields, expected {len(COLUMNS)}")
            continue
        row = dict(zip(COLUMNS, fields + [""]))
        row["waiver"] = row["waiver"].strip()
        rows.append(row)
    ids = [row["id"] for row in rows]
    problems += [f"{name}: id used twice" for name in sorted(set(ids)) if ids.count(name) > 1]
    waived = [row["id"] for row in rows if row["waiver"] and not proof_job(row)]
    for row in rows:
        if proof_job(row) == "":
            problems.append(f"{row['id']}: the waiver column names no proof job")
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} rows waived ({', '.join(waived)}), at most {MAX_WAIVERS}")
    return rows, problems


def proof_job(row):
    """Job named by a proved: waiver, None when the row has no proof."""
    if not row["waiver"].startswith(PROOF_TAG):
        return None
    return row["waiver"][len(PROOF_TAG):].split(",")[0].strip()


def read_testlist(path):
    tests = {}
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if len(words) >= 2:
            tests[(words[0], words[1])] = words[2:]
    return tests


def copy_rtl(rtl_f, folder):
    """Copy the RTL named by the file list and write a list of the copies."""
    sources = [line.split("//")[0].strip() for line in (ROOT / rtl_f).read_text().splitlines()]
    sources = [source for source in sources if source]
    (folder / "rtl").mkdir(parents=True)
    copies = []
    for source in sources:
        copy = folder / "rtl" / Path(source).name
        shutil.copy(ROOT / source, copy)
        copies.append(shown(copy))
    (folder / "rtl.f").write_text("".join(f"{copy}\n" for copy in copies))


def plant(row, folder):
    """Apply the row's fault to the copy; None when its line is gone."""
    copy = folder / "rtl" / Path(row["file"]).name
    if not copy.exists():
        return None
    lines = copy.read_text().splitlines(keepends=True)
    stripped = [line.strip() for line in lines]
    number = int(row["line"])
    if not (0 < number <= len(lines) and stripped[number - 1] == row["old"]):
        # The line may have moved, but only an unambiguous match will do
        matches = [index + 1 for index, text in enumerate(stripped) if text == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + row["new"] + "\n"
    copy.write_text("".join(lines))
    return number


def build(folder, make, timeout, bench="top"):
    """Build the bench against the copy with its make target's own recipe."""
    spec = BENCHES[bench]
    relative = shown(folder)
    output = f"{relative}/{spec['folder']}"
    recipe = subprocess.run(
        [make, "--no-print-directory", "-n", "-B", spec["target"].format(folder=output),
         f"{spec['variable']}={output}", f"RTL_F={relative}/rtl.f", "JOBS=1"],
        cwd=ROOT, env=BUILD_ENV, capture_output=True, text=True)
    if recipe.returncode != 0 or "verilator" not in recipe.stdout:
        return "build-error", f"no {bench} recipe from make -n"

    # A lighter optimisation of the model code is the one change allowed
    script, count = re.subn(r"OPT_FAST=\S+", "OPT_FAST=-O1", recipe.stdout)
    if count != 1:
        return "build-error", f"{bench} recipe does not set OPT_FAST"
    log = folder / f"build_{bench}.log"
    try:
        with log.open("w") as output:
            done = subprocess.run(["bash", "-euo", "pipefail", "-c", script], cwd=ROOT,
                                  env=BUILD_ENV, stdout=output, stderr=subprocess.STDOUT,
                                  timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", f"build not finished after {timeout} s"
    if done.returncode != 0:
        return "build-error", f"see {shown(log)}"
    return None


def run_test(folder, test, seed, plusargs, timeout):
    """Run one test as make test does; PASS, FAIL or TIMEOUT with its last line."""
    log = folder / f"{test}.{seed}.log"
    spec = BENCHES[bench_of(test)]
    command = [str(folder / spec["folder"] / spec["binary"]), f"+test={test}", f"+seed={seed}",
               *plusargs, "+verilator+rand+reset+2"]
    try:
        with log.open("w") as output:
            done = subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                  timeout=timeout)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", f"not finished after {timeout} s"
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip()]
    last = lines[-1] if lines else "no output"
    if done.returncode == 0 and last.startswith("PASS"):
        return "PASS", last
    return "FAIL", f"exit {done.returncode}: {last}"


def baseline(args, tests):
    """Clean copy: every named test must pass, or its kills mean nothing."""
    folder = args.out / "clean"
    copy_rtl(args.rtl_f, folder)
    results = {}
    for bench in sorted({bench_of(test) for test, _ in tests}):
        failed = build(folder, args.make, args.build_timeout, bench)
        if failed:
            results.update({key: failed[1] for key in tests if bench_of(key[0]) == bench})
    for (test, seed), plusargs in tests.items():
        if (test, seed) in results:
            continue
        verdict, note = run_test(folder, test, seed, plusargs, args.test_timeout)
        results[(test, seed)] = None if verdict == "PASS" else note
    return results


def prove(args, row, folder):
    """Run the row's equivalence job on a renamed copy of the mutant unit."""
    job = proof_job(row)
    name, _, task = job.partition(":")
    script = EQUIV_DIR / f"{name}.sby"
    if not script.exists():
        return "proof-error", f"no {script.relative_to(ROOT)}"

    # The miter instantiates the unit and its mutant side by side
    module = Path(row["file"]).stem
    source = (folder / "rtl" / Path(row["file"]).name).read_text()
    renamed, count = re.subn(rf"^(\s*)module\s+{module}\b", rf"\1module {module}_mutant", source,
                             flags=re.MULTILINE)
    if count != 1:
        return "proof-error", f"module {module} not found once in the mutant copy"
    (folder / "equiv").mkdir()
    (folder / "equiv" / f"{module}_mutant.sv").write_text(renamed)

    work = job.replace(":", "_")
    log = folder / f"{work}.log"
    command = [args.sby, "-f", "-d", str(folder / work), str(script.relative_to(ROOT)),
               *([task] if task else [])]
    environment = {**BUILD_ENV, "MUTANT_RTL": str(folder / "equiv")}
    # Killing sby alone would leave its solvers running, so a late job loses its process group
    try:
        with log.open("w") as output:
            process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=output,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                returncode = process.wait(timeout=args.proof_timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "proof-timeout", f"{job} not finished after {args.proof_timeout} s"
    except OSError as error:
        return "proof-error", f"{job}: {error}"
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip()]
    last = lines[-1] if lines else "no output"
    if returncode == 0 and re.search(r"DONE \(PASS, rc=0\)$", last):
        return "proved", f"{job} passed"
    return "proof-fail", f"{job} exit {returncode}: {last}"


def mutant(args, row, plusargs):
    folder = args.out / row["id"]
    copy_rtl(args.rtl_f, folder)
    if plant(row, folder) is None:
        return "line-gone", f"{row['file']} no longer holds the line"
    failed = build(folder, args.make, args.build_timeout, bench_of(row["test"]))
    if failed:
        return failed
    verdict, note = run_test(folder, row["test"], row["seed"], plusargs, args.test_timeout)
    verdict = {"PASS": "survived", "FAIL": "killed", "TIMEOUT": "timeout"}[verdict]
    if verdict == "survived" and proof_job(row):
        return prove(args, row, folder)
    return verdict, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--testlist", type=Path, nargs="+",
                        default=[ROOT / "dv/tests/testlist.txt", ROOT / "dv/unit/tic_loop/testlist.txt"])
    parser.add_argument("--rtl-f", default="rtl/tic_rtl.f")
    parser.add_argument("--out", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--make", default="make")
    parser.add_argument("--build-timeout", type=int, default=300)
    parser.add_argument("--test-timeout", type=int, default=120)
    parser.add_argument("--known", type=Path,
                        help="known-issues list; its 'mutant <id>' lines name known survivors")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--proof-timeout", type=int, default=1200)
    parser.add_argument("--clean-only", nargs="+", metavar="ID",
                        help="build only the clean copy and run the named tests of these rows")
    args = parser.parse_args()
    args.out = args.out.resolve()

    rows, problems = read_table(args.table.resolve())
    testlist = {}
    for path in args.testlist:
        testlist.update(read_testlist(path.resolve()))
    for row in rows:
        if (row["test"], row["seed"]) not in testlist:
            problems.append(f"{row['id']}: {row['test']} {row['seed']} is not in the testlist")
    if args.clean_only:
        rows = [row for row in rows if row["id"] in args.clean_only]
        if len(rows) != len(set(args.clean_only)):
            problems.append("--clean-only names a row that is not in the table")
    if not rows:
        problems.append("the table holds no row")
    if problems:
        for problem in problems:
            print(f"mutants: {problem}")
        print(f"0 passed, {max(len(rows), 1)} failed")
        return 1

    for folder in ["clean"] + ([] if args.clean_only else [row["id"] for row in rows]):
        shutil.rmtree(args.out / folder, ignore_errors=True)
    args.out.mkdir(parents=True, exist_ok=True)
    tests = {(row["test"], row["seed"]): testlist[(row["test"], row["seed"])] for row in rows}
    print(f"mutants: {len(rows)} rows, {args.jobs} jobs, logs in {shown(args.out)}",
          flush=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        clean = pool.submit(baseline, args, tests)
        planted = {} if args.clean_only else {
            row["id"]: pool.submit(mutant, args, row, tests[(row["test"], row["seed"])])
            for row in rows}
        clean = clean.result()
        planted = {name: future.result() for name, future in planted.items()}

    known = read_known(args.known, "mutant") if args.known else {}
    passed = failed = waived = listed = 0
    for row in rows:
        test = f"{row['test']} {row['seed']}"
        if clean[(row["test"], row["seed"])]:
            verdict, note = "clean-fail", f"clean copy fails: {clean[(row['test'], row['seed'])]}"
        elif args.clean_only:
            verdict, note = "clean-pass", ""
        else:
            verdict, note = planted[row["id"]]
            if verdict == "survived" and row["waiver"]:
                verdict, note = "waived", row["waiver"]
            elif verdict == "killed" and proof_job(row):
                verdict, note = "killed", f"proved equivalent, yet killed: {note}"
            elif verdict == "killed" and row["waiver"]:
                verdict, note = "killed", f"waived as equivalent, yet killed: {note}"
            elif verdict == "survived" and row["id"] in known:
                # A listed survivor is reported and counted in neither total
                verdict, note = "known-survivor", known[row["id"]]
            elif verdict == "killed" and row["id"] in known:
                note = f"listed as a known survivor, now killed: {note}"
        good = (verdict in ("killed", "clean-pass") and not note.startswith(("waived", "proved"))
                or verdict == "proved")
        passed += good
        waived += verdict == "waived"
        listed += verdict == "known-survivor"
        failed += not good and verdict not in ("waived", "known-survivor")
        print(f"{row['id']} {verdict} {test}" + (f"  ({note[:160]})" if note else ""))

    if waived:
        print(f"{waived} waived row(s) survived and are waived, counted in neither total")
    if listed:
        print(f"{listed} survivor(s) listed as known issues, counted in neither total")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
