#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

PROOF_DIR = Path("dv/formal")
BUILD_DIR = Path("build/formal")
RESULTS = ("PASS", "FAIL", "ERROR", "UNKNOWN", "TIMEOUT")


def options(sby):
    section = None
    found = {}
    for line in sby.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        header = re.fullmatch(r"\[(\w+)\]", line)
        if header:
            section = header.group(1)
        elif section == "options" and line:
            words = line.split()
            found[words[0]] = words[1] if len(words) > 1 else ""
    return found


def mode_text(sby):
    found = options(sby)
    mode = found.get("mode")
    if mode == "prove":
        return "prove"
    if mode == "bmc" and found.get("depth", "").isdigit():
        return f"bmc depth {found['depth']}"
    return None


def run(sby, timeout):
    name = sby.stem
    workdir = BUILD_DIR / name
    log = BUILD_DIR / f"{name}.log"
    mode = mode_text(sby)
    if mode is None:
        return name, "-", "FAIL", "mode is neither prove nor bmc with a depth"
    try:
        with log.open("w") as out:
            subprocess.run(["sby", "-f", "-d", str(workdir), str(sby)], stdout=out,
                           stderr=subprocess.STDOUT, timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return name, mode, "FAIL", f"no result after {timeout} s, see {log}"
    except OSError as error:
        return name, mode, "FAIL", f"sby did not start: {error}"
    status = workdir / "status"
    if not status.exists():
        return name, mode, "FAIL", f"no status file, see {log}"
    words = status.read_text().split()
    if not words or words[0] not in RESULTS:
        return name, mode, "FAIL", f"status not understood, see {status}"
    if words[0] != "PASS":
        return name, mode, "FAIL", f"{words[0]}, see {workdir}/logfile.txt"
    return name, mode, "PASS", ""


def main():
    parser = argparse.ArgumentParser(description="run every proof of dv/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per proof")
    args = parser.parse_args()

    proofs = sorted(PROOF_DIR.glob("*.sby"))
    if not proofs:
        print(f"no proof found in {PROOF_DIR}", file=sys.stderr)
        return 1
    BUILD_DIR.mkdir(parents=True, exist_ok=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda sby: run(sby, args.timeout), proofs))

    width = max(len(name) for name, *_ in results)
    for name, mode, result, note in results:
        line = f"{name:{width}}  {mode:13}  {result}"
        print(f"{line} ({note})" if note else line)
    passed = sum(result == "PASS" for _, _, result, _ in results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
