#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "reason"]
HEADER = [
    "# Deliberate test bugs. Each row is one fault that is applied to a copy of rtl/ and run against its",
    "# test, and none of them is ever part of the design.",
    "# Rows are only added. A row leaves only if it does not build or its line is gone.",
    "# A unit is enabled once its own tests pass. A survivor is kept only with a reason in the last column,",
    "# either 'equivalent:' and what its proof shows or 'waived:' and why, and at most two rows are waived.",
    "# The proofs of row ID are dv/mutants/ID.eqy and ID_*.eqy, and make mutants runs them on its faulty copy.",
]
MAX_WAIVERS = 2

UNITS = {
    "req_ingress": ["wf_req_ingress", "wf_req_fifo", "wf_wait_queue", "wf_hazard_cam"],
    "tracker_table": ["wf_tracker_table", "wf_trk_entry", "wf_cw_table", "wf_trk_cpl",
                      "wf_trk_pools", "wf_trk_timeout", "wf_trk_epochs", "wf_trk_release",
                      "wf_trk_read", "wf_trk_wb_rsv", "wf_trk_progress",
                      "wf_trk_replay", "wf_rr_arb"],
    "sf_pipeline": ["wf_sf_pipeline", "wf_sf_bank", "wf_sf_bypass", "wf_sf_decode", "wf_sf_decide",
                    "wf_sf_encode", "wf_plru", "wf_secded_enc", "wf_secded_dec"],
    "sharer_codec": ["wf_sharer_codec"],
    "snoop_unit": ["wf_snoop_unit", "wf_snp_issue", "wf_snp_rsp_check", "wf_snp_timeout", "wf_snp_query"],
    "mem_path": ["wf_mem_path", "wf_mem_read", "wf_dat_out", "wf_wb_buffer", "wf_wb_write"],
    "ras": ["wf_ras", "wf_apb_regs", "wf_err_log", "wf_scrubber", "wf_err_inject"],
}

# The sharer codec is built only into the pipeline bench, so the pipeline tests are its own.
TESTS = {
    "sf_pipeline": "sf_pipeline_small",
    "sharer_codec": "sf_pipeline_small",
    "wf_wait_queue": "top_hot_lines",
    "wf_hazard_cam": "top_hot_lines",
    "wf_trk_replay": "top_err_slice",
    "wf_wb_buffer": "top_putx_crossing",
    "wf_wb_write": "top_putx_crossing",
    "ras": "top_err_slice",
}
KEYWORD_TESTS = [
    (re.compile(r"poison"), {"wf_mem_read": "top_poison_mem"}, "top_poison_wb"),
    (re.compile(r"\b[rb]resp|slverr|axi_err", re.I), {"wf_mem_read": "top_axi_rd_err"}, "top_axi_wr_err"),
]
LARGE_ONLY = {"wf_sharer_codec": "begin : g_pointer"}  # lines past this marker exist only in the large build

# CANDIDATE LINES
SKIP = re.compile(r"^(//|/\*|\*|`|\.|\)|module\b|endmodule|import\b|typedef\b|localparam\b|parameter\b|"
                  r"input\b|output\b|logic\b|wire\b|reg\b|int\b|bit\b|genvar\b|automatic\b|function\b|"
                  r"for\b|always|case\b|unique\b|priority\b|endcase|begin\b|end\b\s*$|end\s*:|default:\s*begin)")
ASSIGN = re.compile(r"^(?:assign\s+|[A-Z_0-9]+\s*:\s*)?([\w.]+)(?:\[[^=]*\])?(?:\.[\w.]+)?\s*(<=|=|\|=|&=|\^=)\s*(.+);$")
COND = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
CONTROL = re.compile(r"valid|ready|_en\b|_en_|enable|state|phase|push|pop|gnt|grant|ack|stall|busy|full|"
                     r"empty|commit|take|fire|done|start|pending|wait|credit|issue|kill|retry|wake|block|apply|"
                     r"hit|match|sel|write|_we|last|ok\b|_ok|go\b|avail|need", re.I)
CONTINUES = re.compile(r"(;|\bbegin|\bend|\belse|\*/|\)|:)\s*(//.*)?$")


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def region(code):
    """Span of the expression a fault may touch, and the line's kind."""
    if COND.match(code):
        start = code.index("(")
        depth = 0
        for pos in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[pos], 0)
            if depth == 0:
                return start + 1, pos, "control"
        return None
    match = ASSIGN.match(code)
    if match and balanced(match.group(3)) and "assert" not in code:
        kind = "control" if CONTROL.search(match.group(1)) else "data"
        return match.start(3), match.end(3), kind
    return None


def candidates(path):
    lines = path.read_text().splitlines()
    result = []
    previous = ";"
    reset = 0  # begin depth inside a reset branch, whose values are not drawn
    for number, line in enumerate(lines, 1):
        code = code_of(line).strip()
        if not code:
            continue
        if reset:
            reset -= len(re.findall(r"\bend\b", code))
            if reset > 0:
                reset += len(re.findall(r"\bbegin\b", code))
                previous = code
                continue
            reset = 0
        if re.match(r"if \(!rst_ni\) begin", code):
            reset = 1
        ok = not SKIP.match(code) and CONTINUES.search(previous) and not previous.endswith(("?", ":", "(")) \
            and "$" not in code and "begin :" not in code and "rst_ni" not in code
        previous = code
        if ok and (span := region(code)):
            result.append((number, span[2]))
    return result


def locate(path, row):
    """Line of the row's old text, the drawable one nearest the recorded line if there are several."""
    lines = path.read_text().splitlines() if path.exists() else []
    found = [number for number, line in enumerate(lines, 1) if code_of(line).strip() == row["old"]]
    drawable = {number for number, _ in candidates(path)} if found else set()
    found = [number for number in found if number in drawable] or found
    return min(found, key=lambda number: abs(number - int(row["line"])), default=None)


# OPERATORS
def operand_end(text, pos):
    depth = 0
    while pos < len(text):
        char = text[pos]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return pos
        elif depth == 0 and (text.startswith(("&&", "||", "? ", ": ", ";"), pos) or text[pos] in "&|?:;"):
            return pos
        pos += 1
    return pos


def invert_cond(expr):
    return f"!({expr})"


def and_or(expr):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in expr:
            return expr.replace(old, new, 1)


def eq_ne(expr):
    match = re.search(r"[=!]=", expr)
    if match:
        return expr[:match.start()] + ("!=" if match.group() == "==" else "==") + expr[match.end():]


def const_flip(expr):
    match = re.search(r"1'b[01]|(?<![\w)])'[01]\b", expr)
    if match:
        flipped = match.group()[:-1] + ("1" if match.group()[-1] == "0" else "0")
        return expr[:match.start()] + flipped + expr[match.end():]


def off_by_one(expr):
    match = re.search(r" (<=|>=|<|>) ", expr)
    if match:
        new = {"<=": "<", ">=": ">", "<": "<=", ">": ">="}[match.group(1)]
        return expr[:match.start()] + f" {new} " + expr[match.end():]
    match = re.search(r"([+-]) (\w+'\()?1\b", expr)
    if match:
        return expr[:match.end() - 1] + "2" + expr[match.end():]


def drop_or_term(expr):
    for match in reversed(list(re.finditer(r" (\|\||\|) ", expr))):
        end = operand_end(expr, match.end())
        if end > match.end():
            return expr[:match.start()] + expr[end:]


def mux_swap(expr):
    question = expr.find(" ? ")
    if question < 0:
        return None
    colon = operand_end(expr, question + 3)
    if not expr.startswith(":", colon):
        return None
    end = operand_end(expr, colon + 1)
    first, second = expr[question + 3:colon].strip(), expr[colon + 1:end].strip()
    if "?" in first + second or first == second or expr[end:].lstrip().startswith("?"):
        return None
    return f"{expr[:question]} ? {second} : {first}{expr[end:]}"


def stuck_reset(expr):
    # A constant may already be the reset value, so only a signal is stuck.
    return None if re.fullmatch(r"[A-Z][A-Z0-9_]*|[\d']\S*", expr.strip()) else "'0"


OPERATORS = {
    "invert_cond": invert_cond,
    "and_or": and_or,
    "eq_ne": eq_ne,
    "const_flip": const_flip,
    "off_by_one": off_by_one,
    "drop_or_term": drop_or_term,
    "mux_swap": mux_swap,
    "stuck_reset": stuck_reset,
}


def mutations(code):
    start, end, _ = region(code)
    conditional = bool(COND.match(code))
    result = []
    for name, operator in OPERATORS.items():
        if (name == "invert_cond") != conditional or (name == "stuck_reset" and conditional):
            continue
        new = operator(code[start:end])
        if new and new != code[start:end]:
            result.append((name, code[:start] + new + code[end:]))
    return result


# TABLE
def read_table():
    header, rows = [], []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#"):
            header.append(line)
        elif line.strip() and not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, line.split("\t") + [""] * len(COLUMNS))))
    return header, rows


def write_table(header, rows):
    body = ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(header + body) + "\n")


def enabled_units(header):
    for line in header:
        if line.startswith("# enabled:"):
            return line.split(":", 1)[1].split()
    return []


def test_for(unit, module, path, number, code):
    test = TESTS.get(module, TESTS.get(unit, "top_random_bp_1"))
    for pattern, by_module, default in KEYWORD_TESTS:
        if unit not in ("sf_pipeline", "sharer_codec") and pattern.search(code):
            test = by_module.get(module, default)
    marker = LARGE_ONLY.get(module)
    if marker and any(marker in line for line in path.read_text().splitlines()[:number - 1]):
        test = test.replace("_small", "_large")
    return test


def shuffled(items, seed, label):
    """Order items with shuf, fed from a byte stream fixed by the seed and label."""
    source = WORK / "draw" / f"{seed}_{label}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest() for block in range(4096))
    source.write_bytes(stream)
    text = "".join(f"{item}\n" for item in items)
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                         capture_output=True, check=True).stdout
    return out.split()


def quotas(sizes, count):
    """Share count across units in proportion to their sizes, two at least each."""
    share = {unit: 2 for unit in sizes}
    spare = count - 2 * len(sizes)
    total = sum(sizes.values())
    exact = {unit: spare * size / total for unit, size in sizes.items()}
    for unit in sizes:
        share[unit] += int(exact[unit])
    left = count - sum(share.values())
    for unit in sorted(sizes, key=lambda unit: exact[unit] - int(exact[unit]), reverse=True)[:left]:
        share[unit] += 1
    return share


def draw(args):
    header, rows = read_table() if TABLE.exists() else (HEADER + ["# enabled:", "# removed:"], [])
    # A row leaves only if its line is gone or its fault does not build, and its id is never reused.
    leaving = [row for row in rows if row["status"] in ("gone", "no-kill: build")]
    rows = [row for row in rows if row not in leaving]
    removed = next((line.split(":", 1)[1].split() for line in header if line.startswith("# removed:")), [])
    removed += [row["id"] for row in leaving]
    header = [line for line in header if not line.startswith("# removed:")] + ["# removed: " + " ".join(removed)]
    for row in leaving:
        print(f"{row['id']} leaves the table ({row['status']})")

    used = {(row["file"], str(locate(ROOT / row["file"], row))) for row in rows}
    pool = {}
    for unit, modules in UNITS.items():
        for module in modules:
            path = ROOT / "rtl" / f"{module}.sv"
            for number, kind in candidates(path):
                if (f"rtl/{module}.sv", str(number)) not in used:
                    pool.setdefault(unit, {"control": [], "data": []})[kind].append(f"{module}:{number}")

    if args.share:
        # A refill draws a given number of rows per unit.
        share = {unit: 0 for unit in UNITS}
        for item in args.share.split(","):
            unit, number = item.split("=")
            share[unit] = int(number)
    elif leaving:
        # Each row that left is replaced from its own unit and kind.
        share = {unit: 0 for unit in UNITS}
    else:
        wanted = max(args.count - len(rows), 0)
        share = quotas({unit: len(pool[unit]["control"]) + len(pool[unit]["data"]) for unit in pool}, wanted) \
            if wanted else {unit: 0 for unit in UNITS}
    # Odd shares alternate their extra row between control and data to keep the halves even.
    extra = "control"
    next_id = max((int(name[1:]) for name in [row["id"] for row in rows] + removed), default=0) + 1
    for unit in UNITS:
        control = share[unit] // 2
        if share[unit] % 2:
            control += extra == "control"
            extra = "data" if extra == "control" else "control"
        for kind, wanted in (("control", control), ("data", share[unit] - control)):
            wanted += sum(row["unit"] == unit and row["kind"] == kind for row in leaving)
            taken = 0
            for item in shuffled(pool[unit][kind], args.seed, f"{unit}_{kind}"):
                if taken == wanted:
                    break
                module, number = item.split(":")
                path = ROOT / "rtl" / f"{module}.sv"
                line = path.read_text().splitlines()[int(number) - 1]
                code = code_of(line).strip()
                choices = mutations(code)
                if not choices:
                    continue
                # A specific operator is preferred, and a stuck value or an inverted condition is the fallback.
                specific = [choice for choice in choices if choice[0] not in ("invert_cond", "stuck_reset")]
                operator, new = random.Random(f"{args.seed}:{item}").choice(specific or choices)
                rows.append({
                    "id": f"m{next_id:03d}", "unit": unit, "file": f"rtl/{module}.sv", "line": number,
                    "kind": kind, "operator": operator, "old": code, "new": new,
                    "test": test_for(unit, module, path, int(number), code), "status": "not run", "reason": "",
                })
                next_id += 1
                taken += 1
            if taken < wanted:
                sys.exit(f"{unit}: only {taken} {kind} lines take a fault, {wanted} wanted")
    write_table(header, rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


# RUN
def test_line(test):
    for path in sorted(ROOT.glob("dv/tests.txt")) + sorted(ROOT.glob("dv/unit/*/tests.txt")):
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words and words[0] == test:
                return path.parent.relative_to(ROOT), line
    sys.exit(f"test {test} is not listed")


def simulate(name, test, row, args):
    """Copy the tree, apply the row's fault if any, and run one test through make."""
    tree = WORK / name / "tree"
    shutil.rmtree(WORK / name, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
    if row:
        path = tree / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        number = int(row["line"])
        if code_of(lines[number - 1]).strip() != row["old"]:
            return "not applied"
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        path.write_text("".join(lines))
    bench, line = test_line(test)
    (tree / bench / "mutant_tests.txt").write_text(line + "\n")
    command = ["make", "-C", str(tree), "--no-print-directory", "test", "JOBS=1", "KNOWN_ISSUES=/dev/null",
               f"TEST_LISTS={bench}/mutant_tests.txt", f"TEST_TIMEOUT={args.timeout}"]
    with open(WORK / name / "make.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    summary = list(tree.glob("build/sim/*/summary.txt"))
    result = summary[0].read_text() if summary else ""
    if result.startswith("PASS"):
        return "passed"
    logs = list(tree.glob(f"build/sim/*/logs/{test}.log"))
    log = logs[0].read_text(errors="replace") if logs else ""
    if not result or "does not build" in log:
        return "no-kill: build"
    if "exit 124" in result:
        return "no-kill: time-out"
    return "failed"


def prove(row, args):
    """Run the row's equivalence proofs on the faulty copy that its simulation left behind."""
    configs = sorted((ROOT / "dv/mutants").glob(f"{row['id']}.eqy")) + \
        sorted((ROOT / "dv/mutants").glob(f"{row['id']}_*.eqy"))
    if not configs:
        return "no proof script"
    for config in configs:
        folder = WORK / row["id"] / f"eqy_{config.stem}"
        with open(WORK / row["id"] / f"{config.stem}.log", "w") as log:
            done = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(folder), str(config)], cwd=ROOT,
                                  stdout=log, stderr=subprocess.STDOUT)
        if done.returncode != 0 or not (folder / "PASS").exists():
            return f"{config.name} not proved"
    return "proved"


def run(args):
    header, rows = read_table()
    units = args.units or enabled_units(header)
    chosen = [row for row in rows if row["unit"] in units]
    live = []
    for row in chosen:
        number = locate(ROOT / row["file"], row)
        if number is None:
            row["status"] = "gone"
            continue
        if str(number) != row["line"]:
            print(f"{row['id']}: {row['file']} line {row['line']} is now line {number}")
            row["line"] = str(number)
        live.append(row)
    tests = sorted({row["test"] for row in live})
    # Each test also runs without a fault, alongside the rows, so that a failing test kills nothing.
    with ThreadPoolExecutor(args.jobs) as pool:
        baseline = {test: pool.submit(simulate, f"base_{test}", test, None, args) for test in tests}
        faulty = [(row, pool.submit(simulate, row["id"], row["test"], row, args)) for row in live]
        broken = [test for test, job in baseline.items() if job.result() != "passed"]
        for test in broken:
            print(f"{test} fails without a fault ({baseline[test].result()}), its rows are not judged")
        for row, job in faulty:
            status = {"passed": "survived", "failed": "killed"}.get(job.result(), job.result())
            row["status"] = "no-kill: test fails unmutated" if row["test"] in broken else status
    proofs = {row["id"]: prove(row, args) for row in live
              if row["status"] == "survived" and row["reason"].startswith("equivalent:")}
    for row in chosen:
        note = f" ({proofs[row['id']]})" if row["id"] in proofs else ""
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {row['status']}{note}")
    write_table(header, rows)

    survivors = [row for row in chosen if row["status"] == "survived"]
    equivalent = [row for row in survivors if proofs.get(row["id"]) == "proved"]
    waived = [row for row in survivors if row["reason"].startswith("waived:")]
    open_rows = [row for row in survivors if row not in equivalent + waived]
    unjudged = [row for row in chosen if row["status"] not in ("killed", "survived")]
    killed = sum(row["status"] == "killed" for row in chosen)
    print(f"{len(chosen)} rows: {killed} killed, {len(equivalent)} proved equivalent, {len(waived)} waived, "
          f"{len(open_rows)} open survivors, {len(unjudged)} not judged")
    if sum(row["reason"].startswith("waived:") for row in rows) > MAX_WAIVERS:
        sys.exit(f"more than {MAX_WAIVERS} rows are waived")
    if open_rows or unjudged:
        sys.exit("a survivor without a proof or waiver, or a row that was not judged, fails the run; "
                 "a row that is gone or does not build leaves the table through draw")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--share", help="rows per unit, e.g. tracker_table=2,ras=1")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
