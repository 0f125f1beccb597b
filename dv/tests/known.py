"""Reader of the known-issues list."""

from pathlib import Path


class KnownError(Exception):
    pass


def read_known(path: Path, kind: str) -> dict:
    """Names of the list's `<kind> <name> # reason` lines, with their reasons."""
    known = {}
    for line in Path(path).read_text().splitlines():
        entry, _, reason = line.partition("#")
        words = entry.split()
        if len(words) == 2 and words[0] == kind:
            known[words[1]] = reason.strip()
    return known


def read_known_checks(path: Path, kind: str, checks) -> dict:
    """The list's `<kind> <case> <check>... # reason` lines, as case -> (checks, reason).

    Every line of the kind must name at least one check and only checks of
    `checks`, so that a misspelt or stale line stops the run instead of
    excusing nothing or everything.
    """
    known = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        entry, _, reason = line.partition("#")
        words = entry.split()
        if not words or words[0] != kind:
            continue
        where = f"{path}:{number}"
        if len(words) < 3:
            raise KnownError(f"{where}: '{kind} <case>' names no check; "
                             f"give one or more of {', '.join(sorted(checks))}")
        case, named = words[1], words[2:]
        unknown = [name for name in named if name not in checks]
        if unknown:
            raise KnownError(f"{where}: no check {' '.join(unknown)} can be listed; "
                             f"the checks are {', '.join(sorted(checks))}")
        if case in known:
            raise KnownError(f"{where}: case {case} is listed twice")
        known[case] = (frozenset(named), reason.strip())
    return known


class NamedChecks:
    """Checks of a case as (name, label, passed), for a class with a `checks` list"""

    def check(self, name: str, label: str, passed: bool):
        self.checks.append((name, label, bool(passed)))

    @property
    def failed_names(self) -> set:
        return {name for name, _, passed in self.checks if not passed}

    @property
    def made(self) -> set:
        return {name for name, _, _ in self.checks}


def judge(failed: set, made: set, listed) -> tuple:
    """Verdict and note of a case from the names of its failed and made checks
    and its known-issues entry, None when it is not listed."""
    if listed is None:
        return ("FAIL" if failed else "PASS"), ""
    named, reason = listed
    unexcused = failed - named
    if unexcused:
        return "FAIL", (f"the known issue names {' '.join(sorted(named))}, not "
                        f"{' '.join(sorted(unexcused))}: {reason}")
    absent = named - made
    if absent:
        return "FAIL", (f"the known issue names {' '.join(sorted(absent))}, which the case "
                        f"does not check: {reason}")
    if not failed:
        return "XPASS", f"known issue now passes: {reason}"
    passing = named - failed
    now = f"{' '.join(sorted(passing))} now passing; " if passing else ""
    return "XFAIL", f"{now}known issue: {reason}"
