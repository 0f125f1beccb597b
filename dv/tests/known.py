"""Reader of the known-issues list."""

from pathlib import Path


def read_known(path: Path, kind: str) -> dict:
    """Names of the list's `<kind> <name> # reason` lines, with their reasons."""
    known = {}
    for line in Path(path).read_text().splitlines():
        entry, _, reason = line.partition("#")
        words = entry.split()
        if len(words) == 2 and words[0] == kind:
            known[words[1]] = reason.strip()
    return known
