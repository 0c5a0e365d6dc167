#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RESULT = re.compile(r"^(PASS|FAIL|KNOWN) (\S+) ")
POINT = re.compile(r"^C '(.*)' (\d+)$")
RACE = re.compile(r"^race cover (\w+) (\d+)$")
PLAN_NAME = re.compile(r"``([A-Za-z][A-Za-z0-9_.]*)``")
INDEX = re.compile(r"\[\d+\]$")
ARM_KINDS = {"if", "else", "elsif", "case"}
COVER_FILES = ("dv/tb/wf_tb_cover*.sv",)
DESIGN_FILES = ("rtl/*.sv",)


class CoverageError(Exception):
    pass


def read_results(summary):
    results = {}
    for line in Path(summary).read_text().splitlines():
        match = RESULT.match(line)
        if not match:
            raise CoverageError(f"{summary}: unparsed result line '{line}'")
        results[match.group(2)] = match.group(1)
    if not results:
        raise CoverageError(f"{summary}: no test result")
    return results


def parse_point(text, where):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, sep, value = item.partition("\x02")
        if not sep:
            raise CoverageError(f"{where}: unparsed coverage key '{item}'")
        fields[key] = value
    for key in ("t", "f", "l"):
        if key not in fields:
            raise CoverageError(f"{where}: coverage point without '{key}'")
    return fields


def read_data(path, merged):
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        merged[match.group(1)] += int(match.group(2))


def line_numbers(spec):
    numbers = set()
    for part in spec.split(","):
        if part:
            first, _, last = part.partition("-")
            numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def relative(name, root):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(root))
        except ValueError:
            return str(path)
    return str(path)


def read_exclusions(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not parts[0] or not parts[2]:
            raise CoverageError(f"{path}:{number}: expected 'files | text | reason'")
        rules.append({"where": f"{path}:{number}", "files": parts[0], "text": parts[1], "used": 0})
    return rules


# A rule whose text opens a function or a conditional compilation block covers the block.
BLOCKS = (("function", "endfunction"), ("`ifndef", "`endif"), ("`ifdef", "`endif"))


def excluded_lines(rules, file, source):
    lines = set()
    for rule in rules:
        if not fnmatch.fnmatch(file, rule["files"]):
            continue
        for number, text in enumerate(source, 1):
            if rule["text"] not in text:
                continue
            rule["used"] += 1
            lines.add(number)
            opening = text.strip()
            for start, end in BLOCKS:
                if rule["text"] and opening.startswith(start):
                    for later in range(number + 1, len(source) + 1):
                        lines.add(later)
                        if source[later - 1].strip().startswith(end):
                            break
    return lines


def read_source(cache, root, file):
    if file not in cache:
        path = root / file
        cache[file] = path.read_text().splitlines() if path.exists() else []
    return cache[file]


def source_line(cache, root, file, number):
    lines = read_source(cache, root, file)
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def code_coverage(merged, root, rules):
    lines = defaultdict(dict)  # file -> line -> hit
    arms = defaultdict(dict)  # file -> (line, column, kind) -> hit
    cache = {}
    skip = {}
    for text, count in merged.items():
        fields = parse_point(text, "merged data")
        if fields["t"] not in ("line", "branch"):
            continue
        file = relative(fields["f"], root)
        if not file.startswith("rtl/"):
            continue
        if file not in skip:
            skip[file] = excluded_lines(rules, file, read_source(cache, root, file))
        number = int(fields["l"])
        if number in skip[file]:
            continue
        for covered in line_numbers(fields.get("S", "")) - skip[file]:
            lines[file][covered] = lines[file].get(covered, False) or count > 0
        if fields["t"] == "branch" or fields.get("o") in ARM_KINDS:
            key = (number, fields.get("n", ""), fields.get("o", ""))
            arms[file][key] = arms[file].get(key, False) or count > 0
    return lines, arms


def cover_points(merged, root, patterns):
    points = {}
    for text, count in merged.items():
        fields = parse_point(text, "merged data")
        if fields["t"] not in ("user", "covergroup"):
            continue
        file = relative(fields["f"], root)
        if not any(fnmatch.fnmatch(file, pattern) for pattern in patterns):
            continue
        if fields["t"] == "user":
            name = fields.get("o", "")
        else:
            name = fields.get("h", "")
        if not name:
            raise CoverageError(f"{file}:{fields['l']}: cover point without a name")
        points[name] = points.get(name, 0) + count
    return points


def race_counters(logs):
    counters = defaultdict(int)
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            match = RACE.match(line)
            if match:
                counters[match.group(1)] += int(match.group(2))
    return counters


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="folder of the coverage run")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--worst", type=int, default=0, help="list the unreached points of this many files")
    args = parser.parse_args()
    root = Path.cwd().resolve()
    run = Path(args.run)
    problems = []

    # DATA FILES
    results = read_results(run / "summary.txt")
    files = []
    for test, result in sorted(results.items()):
        data = run / "data" / f"{test}.dat"
        if data.exists():
            files.append(data)
        elif result == "PASS":
            problems.append(f"no coverage file from passing test {test}")
        else:
            print(f"no coverage file from test {test}, which did not pass ({result})")
    merged = defaultdict(int)
    for data in files:
        read_data(data, merged)
    if not merged:
        raise CoverageError("no coverage point in any data file")
    subprocess.run(["verilator_coverage", "--write-info", str(run / "coverage.info")] +
                   [str(data) for data in files], check=True, stdout=subprocess.DEVNULL)

    # LINES AND BRANCHES
    rules = read_exclusions(args.exclusions)
    lines, arms = code_coverage(merged, root, rules)
    for rule in rules:
        if not rule["used"]:
            problems.append(f"{rule['where']}: exclusion matches no coverage point")
    print(f"{'file':32} {'lines':>16} {'branches':>16}")
    total = [0, 0, 0, 0]
    rows = []
    for file in sorted(set(lines) | set(arms)):
        counts = [sum(lines[file].values()), len(lines[file]),
                  sum(arms[file].values()), len(arms[file])]
        total = [a + b for a, b in zip(total, counts)]
        rows.append((file, counts))
        print(f"{file:32} {percent(counts[0], counts[1]):6.1f}% {counts[0]:4}/{counts[1]:<4} "
              f"{percent(counts[2], counts[3]):6.1f}% {counts[2]:4}/{counts[3]:<4}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':32} {line_pct:6.1f}% {total[0]:4}/{total[1]:<4} "
          f"{branch_pct:6.1f}% {total[2]:4}/{total[3]:<4}")
    if total[1] == 0 or total[3] == 0:
        problems.append("no RTL line or branch in the coverage data")
    if line_pct < LINE_TARGET:
        problems.append(f"line coverage {line_pct:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_pct < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% is below {BRANCH_TARGET:.0f}%")

    # UNREACHED
    if args.worst:
        rows.sort(key=lambda row: (row[1][0] - row[1][1]) + (row[1][2] - row[1][3]))
        cache = {}
        for file, counts in rows[:args.worst]:
            missed_lines = sorted(number for number, hit in lines[file].items() if not hit)
            missed_arms = sorted(key for key, hit in arms[file].items() if not hit)
            for number in missed_lines:
                print(f"unreached line {file}:{number}: {source_line(cache, root, file, number)}")
            for number, _, kind in missed_arms:
                print(f"unreached {kind} {file}:{number}: {source_line(cache, root, file, number)}")

    # COVER POINTS
    for name, count in sorted(cover_points(merged, root, DESIGN_FILES).items()):
        print(f"design cover {name} {count} (not counted)")
    points = cover_points(merged, root, COVER_FILES)
    for name, count in race_counters(sorted((run / "logs").glob("*.log"))).items():
        points[f"race.{name}"] = count
    planned = set(PLAN_NAME.findall(Path(args.plan).read_text()))
    for name in sorted(points):
        print(f"cover {name} {points[name]}")
        if points[name] == 0:
            problems.append(f"cover point {name} was not reached")
        if INDEX.sub("", name) not in planned:
            problems.append(f"cover point {name} is not named in {args.plan}")
    known = {INDEX.sub("", name) for name in points}
    for name in sorted(planned - known):
        if name.startswith(("cg_", "race.")):
            problems.append(f"{args.plan} names cover point {name}, which does not exist")
    print(f"{len(points)} cover points, {sum(1 for count in points.values() if count)} reached")

    for problem in problems:
        print(f"coverage: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        sys.exit(f"coverage: {error}")
