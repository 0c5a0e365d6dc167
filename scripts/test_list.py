#!/usr/bin/env python3
import re
import sys
from pathlib import Path

BUILDS = ("small", "large")
NAME = re.compile(r"[A-Za-z0-9_.-]+$")


def entries(path):
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if words:
            yield number, words


def main(known_path, lists):
    known = set()
    if Path(known_path).exists():
        known = {words[0] for _, words in entries(known_path)}

    errors = []
    seen = {}
    lines = []
    for path in lists:
        bench = str(Path(path).parent)
        for number, words in entries(path):
            where = f"{path}:{number}"
            if len(words) < 3:
                errors.append(f"{where}: expected 'name build seed [plusargs]'")
                continue
            name, build, seed, plusargs = words[0], words[1], words[2], words[3:]
            if not NAME.match(name):
                errors.append(f"{where}: bad test name '{name}'")
            elif name in seen:
                errors.append(f"{where}: '{name}' is already listed at {seen[name]}")
            if build not in BUILDS:
                errors.append(f"{where}: build must be one of {', '.join(BUILDS)}")
            if not seed.isdigit() or int(seed) == 0:
                errors.append(f"{where}: the seed must be a positive integer")
            bad_args = [word for word in plusargs if not word.startswith("+")]
            if bad_args:
                errors.append(f"{where}: not a plusarg: {' '.join(bad_args)}")
            seen[name] = where
            lines += [
                f"TESTS += {name}",
                f"MODELS += {bench}:{build}",
                f"{name}.bench := {bench}",
                f"{name}.build := {build}",
                f"{name}.seed := {seed}",
                f"{name}.args := {' '.join(plusargs)}".replace("$", "$$"),
                f"{name}.known := {'yes' if name in known else ''}",
            ]

    if errors:
        sys.exit("\n".join(errors))
    print("\n".join(lines))


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: test_list.py KNOWN_ISSUES [TEST_LIST ...]")
    main(sys.argv[1], sys.argv[2:])
