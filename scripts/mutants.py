#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, run them against their tests, and prove
the rows marked equivalent with eqy."""

import argparse
import concurrent.futures
import math
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE_DEFAULT = ROOT / "dv" / "mutants.tsv"
WAIVERS_DEFAULT = ROOT / "dv" / "mutants_waivers.txt"
WORK_DEFAULT = ROOT / "build" / "mutants"
EQUIV_DIR = ROOT / "dv" / "mutants_equiv"
COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]

# C++ files of a copy's build, more than its build jobs, so that a change to one module
# leaves most of them to the compiler cache
SIM_GROUPS = 16

# Lines a mutant's text may move by edits above it and still be found
MOVE_WINDOW = 40
MAX_WAIVERS = 2

CONTROL_TOKENS = re.compile(
    r"\b(if|case|unique|priority)\b|state|valid|ready|==|!=|(?<![<>=!])[<>](?![<>=])"
)
SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule\b|import\b|package\b|endpackage\b|"
    r"typedef\b|parameter\b|localparam\b|input\b|output\b|inout\b|logic\b|wire\b|"
    r"bit\b|int\b|genvar\b|for\b|function\b|endfunction\b|task\b|endtask\b|return\b|"
    r"begin\b|end\b|else\s*(begin)?\s*$|endcase\b|endgenerate\b|generate\b|default\s*:\s*(begin)?\s*$|"
    r"always_ff\b|always_comb\b|always_latch\b|initial\b|[a-z_]+\s*:\s*(assert|assume|cover)\b|\)|\.|\(|"
    r"[A-Za-z_][A-Za-z0-9_]*\s*#?\s*\($|[A-Za-z_][A-Za-z0-9_]*\s+u_)"
)

TYPED_DECLARATION = re.compile(
    r"^[A-Za-z_]\w*_[te](\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(,|;)$"
)
GENERATE_HEADER = re.compile(r"^(end\s+else\s+)?if\s*\(.*\)\s*begin\s*:\s*g_\w+$")
CONSTANT_LIST = re.compile(r"^['{}\d,_\s]+$")

# Lines of a test log that report a failed check or a failed assertion, and its pass line
FAILED_CHECK = re.compile(r"^(\[\d+\]\s*)?(ERROR|FAIL)\b|^%(Error|Fatal)\b")
PASS_LINE = re.compile(r"^PASS\b")


# ---------------------------------------------------------------------------
# Fault operators, each returning the mutated line or None


def op_invert_condition(line):
    match = re.search(r"\b(if|while)\s*\(", line)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for pos in range(start, len(line)):
        if line[pos] == "(":
            depth += 1
        elif line[pos] == ")":
            depth -= 1
            if depth == 0:
                inner = line[start + 1 : pos]
                return line[: start + 1] + "!(" + inner + ")" + line[pos:]
    return None


def op_swap_and_or(line):
    if "&&" in line:
        return line.replace("&&", "||", 1)
    if "||" in line:
        return line.replace("||", "&&", 1)
    return None


def op_swap_comparison(line):
    swaps = [("==", "!="), ("!=", "=="), (" < ", " >= "), (" >= ", " < "), (" > ", " <= ")]
    for old, new in swaps:
        if old in line:
            return line.replace(old, new, 1)
    return None


def bump_literal(match):
    size, base, digits = match.group(1), match.group(2), match.group(3)
    radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    width = int(size)
    value %= 1 << width
    text = {2: format(value, "b"), 10: str(value), 16: format(value, "x"), 8: format(value, "o")}[radix]
    return f"{size}'{base}{text}"


def op_off_by_one(line):
    code = line.split("//")[0]
    sized = re.search(r"\b(\d+)'([bdhoBDHO])([0-9a-fA-F_]+)\b", code)
    if sized:
        return line[: sized.start()] + bump_literal(sized) + line[sized.end() :]
    plain = re.search(r"(?<![\w'\[:])(\d+)(?![\w'])", code)
    if plain and "[" not in code[max(0, plain.start() - 1) : plain.start()]:
        return line[: plain.start()] + str(int(plain.group(1)) + 1) + line[plain.end() :]
    return None


def op_replace_constant(line):
    swaps = [("1'b0", "1'b1"), ("1'b1", "1'b0"), ("'0", "'1"), ("'1", "'0")]
    for old, new in swaps:
        if old in line:
            return line.replace(old, new, 1)
    return None


def op_drop_increment(line):
    match = re.search(r"\s*[+-]\s*(\d+'[bdh])?1\b", line)
    if not match:
        return None
    return line[: match.start()] + line[match.end() :]


def op_stuck_at(line):
    match = re.match(r"^(\s*(assign\s+)?[\w.\[\]:+\-* ]+?\s*(<=|=)\s*)(.+?);(.*)$", line)
    if not match or match.group(4).strip() in ("'0", "'1"):
        return None
    value = "'1" if match.group(4).strip() == "1'b0" else "'0"
    return f"{match.group(1)}{value};{match.group(5)}"


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("swap_and_or", op_swap_and_or),
    ("swap_comparison", op_swap_comparison),
    ("off_by_one", op_off_by_one),
    ("replace_constant", op_replace_constant),
    ("drop_increment", op_drop_increment),
    ("stuck_at", op_stuck_at),
]


# ---------------------------------------------------------------------------
# Table and test list


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    with path.open() as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"mutants: {path} has no header row {COLUMNS}")
    for number, text in enumerate(lines[1:], start=2):
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: {path}:{number} has {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_waivers(path):
    waivers = {}
    if not path.exists():
        return waivers
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"mutants: {path}:{number} waives {parts[0]} without a reason")
        waivers[parts[0]] = parts[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {path} has {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def list_tests():
    result = subprocess.run(
        ["make", "--no-print-directory", "-s", "list-tests"],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=False,
    )
    if result.returncode != 0:
        sys.exit(f"mutants: make list-tests failed\n{result.stderr}")
    tests = {}
    for text in result.stdout.splitlines():
        fields = text.split("\t")
        if len(fields) != 6:
            sys.exit(f"mutants: cannot parse test line: {text}")
        tests[fields[0]] = {"tb": fields[1], "top": fields[2], "build": fields[3], "args": fields[5]}
    return tests


def expand_file_list(list_path, seen=None):
    seen = seen if seen is not None else set()
    files = []
    path = ROOT / list_path
    if not path.exists() or path in seen:
        return files
    seen.add(path)
    words = path.read_text().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            files += expand_file_list(words[index + 1], seen)
            index += 2
            continue
        if not word.startswith(("+", "-", "//")):
            files.append(os.path.normpath(word))
        index += 1
    return files


def pick_test(file_name, tests):
    covering = sorted(
        name for name, test in tests.items() if test["tb"] and file_name in expand_file_list(test["tb"])
    )
    unit_tests = [name for name in covering if tests[name]["tb"].startswith("dv/unit/")]
    return (unit_tests or covering or [""])[0]


# ---------------------------------------------------------------------------
# Drawing


def candidate_lines(unit):
    control, datapath = [], []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        relative = path.relative_to(ROOT).as_posix()
        depth = 0
        in_process = False
        in_assertion = False
        assertion_parens = 0
        in_function = False
        in_typedef = False
        check_depth = 0
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            # Skip simulation-only checking code
            if check_depth == 0 and re.match(r"^`ifndef\s+(SYNTHESIS|BRC_NO_ASSERT)\b", stripped):
                check_depth = 1
                continue
            if check_depth:
                if re.match(r"^`if(n?def)?\b", stripped):
                    check_depth += 1
                elif stripped.startswith("`endif"):
                    check_depth -= 1
                continue
            # Declarations of named types, as the plain declarations that SKIP_LINE names
            if TYPED_DECLARATION.match(stripped):
                continue
            # Skip elaboration-time code, type declarations and constant tables
            if re.match(r"^(function|task)\b", stripped):
                in_function = True
            if in_function:
                in_function = not re.match(r"^end(function|task)\b", stripped)
                continue
            if re.match(r"^typedef\s+(struct|union|enum)\b", stripped):
                in_typedef = True
            if in_typedef:
                in_typedef = not stripped.startswith("}")
                continue
            if GENERATE_HEADER.match(stripped) or CONSTANT_LIST.match(stripped):
                continue
            if re.match(r"^(always_ff|always_comb)\b", stripped):
                in_process = True
                depth = 0
            if in_process:
                depth += len(re.findall(r"\bbegin\b", stripped)) - len(re.findall(r"\bend\b", stripped))
            # Skip assertions and cover points to their closing parenthesis
            if stripped.startswith("`BRC_") or re.match(
                r"^([A-Za-z_]\w*\s*:\s*)?(assert|assume|cover)\s+property\b", stripped
            ):
                in_assertion = True
                assertion_parens = 0
            if in_assertion:
                assertion_parens += stripped.count("(") - stripped.count(")")
                in_assertion = assertion_parens > 0
                continue
            if SKIP_LINE.match(text) and not re.match(r"^\s*(if|end\s+else\s+if)\b", text):
                if in_process and depth <= 0 and not stripped.startswith("always"):
                    in_process = False
                continue
            mutations = [name for name, operator in OPERATORS if operator(text) not in (None, text)]
            if mutations:
                entry = f"{relative}\t{number}"
                if in_process and CONTROL_TOKENS.search(stripped):
                    control.append(entry)
                else:
                    datapath.append(entry)
            if in_process and depth <= 0:
                in_process = False
    return control, datapath


def changed_lines(revision, units):
    # Lines of the working tree that differ from the revision, as file and line entries
    result = subprocess.run(
        ["git", "diff", "-U0", revision, "--"] + [f"rtl/{unit}" for unit in units],
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    if result.returncode != 0:
        sys.exit(f"mutants: git diff against {revision} failed: {result.stderr.strip()}")
    changed = set()
    file_name = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            file_name = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and file_name:
            match = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first = int(match.group(1))
            count = int(match.group(2)) if match.group(2) is not None else 1
            changed.update(f"{file_name}\t{number}" for number in range(first, first + count))
    return changed


def shuf(entries, count):
    if count <= 0 or not entries:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count)],
        input="\n".join(entries) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def choose_fault(file_name, number, text):
    rng = random.Random(f"{file_name}:{number}")
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, operator in order:
        mutated = operator(text)
        if mutated is not None and mutated != text:
            return name, mutated
    return None, None


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    units = [unit for unit in args.units.split(",") if unit]
    if not units:
        sys.exit("mutants: --units names no unit")
    control, datapath = [], []
    for unit in units:
        if not (ROOT / "rtl" / unit).is_dir():
            sys.exit(f"mutants: rtl/{unit} does not exist")
        unit_control, unit_datapath = candidate_lines(unit)
        control += [entry for entry in unit_control if tuple(entry.split("\t")) not in taken]
        datapath += [entry for entry in unit_datapath if tuple(entry.split("\t")) not in taken]
    if args.files:
        files = {name for name in args.files.split(",") if name}
        missing = [name for name in files if not (ROOT / name).is_file()]
        if missing:
            sys.exit(f"mutants: no such file {', '.join(missing)}")
        control = [entry for entry in control if entry.split("\t")[0] in files]
        datapath = [entry for entry in datapath if entry.split("\t")[0] in files]
        print(f"mutants: drawing only from {', '.join(sorted(files))}")
    if args.since:
        changed = changed_lines(args.since, units)
        control = [entry for entry in control if entry in changed]
        datapath = [entry for entry in datapath if entry in changed]
        print(f"mutants: drawing only from lines added or changed since {args.since}")
    print(f"mutants: {len(control)} control and {len(datapath)} datapath lines in {', '.join(units)}")

    control_count = math.ceil(args.draw / 2)
    picked = shuf(control, control_count)
    picked += shuf(datapath, args.draw - len(picked))
    if len(picked) < args.draw:
        sys.exit(f"mutants: only {len(picked)} lines could be drawn, {args.draw} requested")

    tests = list_tests()
    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] or [0])
    new_rows = []
    for entry in picked:
        file_name, number = entry.split("\t")
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        operator, mutated = choose_fault(file_name, number, text)
        test = pick_test(file_name, tests)
        if not test:
            print(f"mutants: warning, no test covers {file_name}; the row names none")
        new_rows.append(
            {
                "id": f"m{next_id:03d}",
                "file": file_name,
                "line": number,
                "old": text.strip().replace("\t", " "),
                "new": mutated.strip().replace("\t", " "),
                "test": test or "none",
                "status": f"active {operator}",
            }
        )
        next_id += 1

    write_header = not table.exists() or table.stat().st_size == 0
    with table.open("a") as handle:
        if write_header:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"mutants: drew {row['id']} {row['file']}:{row['line']} ({row['status'].split()[-1]})")
    print(f"mutants: {len(new_rows)} rows appended to {table}")


# ---------------------------------------------------------------------------
# Running


def prepare_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for name in ("dv", "tools", "syn", "scripts", "Makefile"):
        if (ROOT / name).exists():
            (work / name).symlink_to(ROOT / name)


def test_key(test):
    return f"{test['top']}.{test['build']}"


def test_seed(test):
    match = re.search(r"(?:^|\s)\+seed=(\d+)", test["args"])
    return match.group(1) if match else "1"


def build_bench(tree, name, test, jobs):
    # Build only the testbench of the test, at -O0 and without coverage, because a copy
    # runs once and its build costs more than its run
    started = time.monotonic()
    status_file = tree / "build" / "sim" / test_key(test) / "build.status"
    result = subprocess.run(
        [
            "make",
            "--no-print-directory",
            "BUILD_DIR=build",
            f"TESTS_ONLY={name}",
            "COVERAGE=0",
            "SIM_O1_BUILDS=",
            f"SIM_GROUPS={SIM_GROUPS}",
            f"JOBS={jobs}",
            str(status_file.relative_to(tree)),
        ],
        cwd=tree,
        capture_output=True,
        text=True,
        check=False,
    )
    (tree / "build").mkdir(exist_ok=True)
    (tree / "build" / "make.log").write_text(result.stdout + result.stderr)
    status = status_file.read_text().strip() if status_file.exists() else "build failed, no build status"
    return status, time.monotonic() - started


def run_bench(tree, name, test, timeout, stop_early):
    # Run the binary and, when stop_early is set, end it at the first failed check
    command = [
        str(tree / "build" / "sim" / test_key(test) / "sim"),
        *test["args"].split(),
        f"+verilator+seed+{test_seed(test)}",
        "+verilator+rand+reset+2",
    ]
    log_path = tree / "build" / f"{name}.log"
    started = time.monotonic()
    stdbuf = shutil.which("stdbuf")
    if stdbuf:
        command = [stdbuf, "-oL", "-eL"] + command
    process = subprocess.Popen(
        command,
        cwd=tree,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        errors="replace",
        start_new_session=True,
    )
    failed_line = None
    passed = False
    timed_out = threading.Event()

    def stop():
        timed_out.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, stop)
    timer.start()
    with log_path.open("w") as log:
        for line in process.stdout:
            log.write(line)
            if FAILED_CHECK.match(line):
                failed_line = failed_line or line.strip()
                if stop_early:
                    os.killpg(process.pid, signal.SIGKILL)
                    break
            elif PASS_LINE.match(line):
                passed = True
        process.stdout.close()
    rc = process.wait()
    timer.cancel()
    elapsed = time.monotonic() - started
    if failed_line and stop_early:
        return f"FAIL stopped at: {failed_line[:120]}", elapsed, failed_line
    if timed_out.is_set():
        return f"FAIL timeout after {timeout} s", elapsed, failed_line
    if rc != 0:
        return f"FAIL exit code {rc}", elapsed, failed_line
    if not passed:
        return "FAIL no PASS line", elapsed, failed_line
    return "PASS", elapsed, failed_line


def run_test(tree, name, test, timeout, jobs, stop_early):
    build, build_time = build_bench(tree, name, test, jobs)
    if build != "ok":
        remove_builds(tree)
        return f"FAIL {build}", build_time
    outcome, run_time, _ = run_bench(tree, name, test, timeout, stop_early)
    remove_builds(tree)
    return outcome, build_time + run_time


def remove_builds(tree):
    # Keep the logs and results of a copy, and free the disk space of its simulator builds
    sim = tree / "build" / "sim"
    if sim.is_dir():
        for child in sim.iterdir():
            if child.is_dir() and child.name not in ("logs", "results"):
                shutil.rmtree(child, ignore_errors=True)


def run_proof(tree, row, timeout, jobs):
    # The job reads the unchanged design through gold/ and the mutated copy through gate/
    started = time.monotonic()
    job = EQUIV_DIR / f"{row['id']}.eqy"
    if not job.exists():
        return "no proof", f"{job.relative_to(ROOT)} does not exist", 0.0
    folder = tree / "equiv"
    folder.mkdir(parents=True, exist_ok=True)
    for name, target in (("gold", ROOT / "rtl"), ("gate", tree.resolve() / "rtl"), ("jobs", EQUIV_DIR)):
        (folder / name).symlink_to(target)
    command = ["eqy", "-f", "-j", str(jobs), "-d", row["id"], f"jobs/{job.name}"]
    print(f"mutants: {row['id']} proving with {job.relative_to(ROOT)}", flush=True)
    try:
        process = subprocess.Popen(
            command,
            cwd=folder,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )
    except OSError as error:
        return "proof error", f"cannot start eqy: {error}", 0.0
    try:
        output, _ = process.communicate(timeout=timeout)
        timed_out = False
    except subprocess.TimeoutExpired:
        # Stop the whole group, because eqy leaves its solvers running under make
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        timed_out = True
    elapsed = time.monotonic() - started
    (folder / "eqy.log").write_text(output)
    if timed_out:
        return "timeout", "eqy", elapsed
    status = next(
        (name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR") if (folder / row["id"] / name).exists()),
        "no status",
    )
    if process.returncode == 0 and status == "PASS" and "DONE (PASS, rc=0)" in output:
        return "equivalent", "eqy PASS", elapsed
    state = {"FAIL": "not equivalent", "UNKNOWN": "undecided"}.get(status, "proof error")
    return state, f"eqy {status}, exit {process.returncode}", elapsed


def classify(outcome):
    if outcome == "PASS":
        return "survived"
    if "build failed" in outcome:
        return "build error"
    if "timeout" in outcome:
        return "timeout"
    if outcome == "FAIL no result":
        return "no result"
    return "killed"


def is_equivalent(row):
    return row["status"].split()[:1] == ["equivalent"]


def run_row(row, work_root, tests, quiet_tests, timeout, jobs):
    tree = work_root / row["id"]
    prepare_tree(tree)
    target = tree / row["file"]
    if not target.exists():
        return "line gone", f"{row['file']} no longer exists"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Follow the line when edits above it have moved it: take the nearest copy of its
        # text within a short window, and give up when two copies are equally near
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        near = sorted((abs(match - number), match) for match in matches if abs(match - number) <= MOVE_WINDOW)
        if not near or (len(near) > 1 and near[0][0] == near[1][0]):
            return "line gone", "line no longer matches the table"
        number = near[0][1]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if is_equivalent(row):
        state, detail, elapsed = run_proof(tree, row, timeout, jobs)
        return state, f"{detail} ({elapsed:.0f} s)"
    test = row["test"]
    outcome, elapsed = run_test(tree, test, tests[test], timeout, jobs, test in quiet_tests)
    return classify(outcome), f"{outcome} ({elapsed:.0f} s)"


def run(args):
    rows = read_table(Path(args.table))
    waivers = read_waivers(Path(args.waivers))
    if args.units_file:
        units_path = Path(args.units_file)
        if not units_path.exists():
            sys.exit(f"mutants: {units_path} does not exist")
        units = [
            line.split("#")[0].strip()
            for line in units_path.read_text().splitlines()
            if line.split("#")[0].strip()
        ]
        if not units:
            print(f"mutants: no units listed in {units_path}, nothing to run")
            return 0
        rows = [row for row in rows if row["file"].split("/")[1] in units]
        print(f"mutants: units {', '.join(units)}")
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no mutant rows to run")
        return 1

    work_root = Path(args.work)
    work_root.mkdir(parents=True, exist_ok=True)
    tests = list_tests()

    # Check that each test passes on the unchanged design, with one build of each testbench.
    # A test whose passing log has no failure line may be stopped at its first one.
    baseline = {}
    quiet_tests = set()
    by_key = {}
    for test in sorted({row["test"] for row in rows if not is_equivalent(row)}):
        if test not in tests:
            baseline[test] = "unknown test"
            print(f"mutants: baseline {test}: unknown test")
        else:
            by_key.setdefault(test_key(tests[test]), []).append(test)

    # Take the baseline of a test from the last make test of this tree where that run is newer
    # than every source, which saves a build of each testbench in CI
    if args.baseline_from:
        sim = Path(args.baseline_from)
        newest = max(path.stat().st_mtime for folder in ("rtl", "dv") for path in (ROOT / folder).rglob("*")
                     if path.is_file())
        for key in list(by_key):
            for name in list(by_key[key]):
                result_file = sim / "results" / name
                log_file = sim / "logs" / f"{name}.log"
                if not (result_file.is_file() and log_file.is_file()):
                    continue
                if result_file.read_text().strip() != "PASS" or result_file.stat().st_mtime < newest:
                    continue
                baseline[name] = "PASS"
                log_text = log_file.read_text(errors="replace").splitlines()
                quiet = not any(FAILED_CHECK.match(line) for line in log_text)
                if quiet:
                    quiet_tests.add(name)
                by_key[key].remove(name)
                print(f"mutants: baseline {name}: PASS in the last make test")
            if not by_key[key]:
                del by_key[key]

    def run_baseline(key):
        names = by_key[key]
        tree = work_root / f"baseline_{key}"
        prepare_tree(tree)
        build, elapsed = build_bench(tree, names[0], tests[names[0]], args.jobs)
        outcomes = {}
        for name in names:
            if build != "ok":
                outcomes[name] = (f"FAIL {build}", False, 0.0)
                continue
            outcome, run_time, failed_line = run_bench(tree, name, tests[name], args.timeout, False)
            outcomes[name] = (outcome, failed_line is None, run_time)
        remove_builds(tree)
        return key, elapsed, outcomes

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        for key, elapsed, outcomes in pool.map(run_baseline, sorted(by_key)):
            print(f"mutants: baseline build {key} ({elapsed:.0f} s)")
            for name, (outcome, quiet, run_time) in outcomes.items():
                baseline[name] = outcome
                if quiet:
                    quiet_tests.add(name)
                note = "" if quiet or outcome != "PASS" else ", prints failure lines when it passes"
                print(f"mutants: baseline {name}: {outcome} ({run_time:.0f} s{note})")

    results = {}
    runnable = [row for row in rows if is_equivalent(row) or baseline.get(row["test"]) == "PASS"]
    for row in rows:
        if row not in runnable:
            results[row["id"]] = ("no baseline", f"{row['test']}: {baseline.get(row['test'])}")
    workers = max(1, args.parallel)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {
            pool.submit(run_row, row, work_root, tests, quiet_tests, args.timeout, args.jobs): row
            for row in runnable
        }
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(f"mutants: {row['id']} {results[row['id']][0]}: {results[row['id']][1]}")

    # Table and counts
    print()
    print(f"{'id':<6} {'file:line':<36} {'test':<24} {'result':<12} detail")
    counts = {}
    failures = 0
    for row in rows:
        state, detail = results[row["id"]]
        if state == "survived" and row["id"] in waivers:
            state = "waived"
            detail = waivers[row["id"]]
        counts[state] = counts.get(state, 0) + 1
        if state not in ("killed", "waived", "equivalent"):
            failures += 1
        location = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<6} {location:<36} {row['test']:<24} {state:<12} {detail}")
    summary = ", ".join(f"{counts[state]} {state}" for state in sorted(counts))
    print(f"mutants: {len(rows)} rows: {summary}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draw", type=int, help="append this many new rows")
    parser.add_argument("--units", default="", help="units (folders of rtl/) to draw from, comma separated")
    parser.add_argument("--since", help="draw only from lines added or changed since this git revision")
    parser.add_argument("--files", help="draw only from these files (paths from the top), comma separated")
    parser.add_argument("--run", action="store_true", help="apply and run the rows")
    parser.add_argument("--units-file", help="run only rows of the units listed in this file")
    parser.add_argument("--baseline-from", help="simulation folder of the last make test, whose passing tests need no baseline run")
    parser.add_argument("--ids", help="run only these row ids, comma separated")
    parser.add_argument("--table", default=str(TABLE_DEFAULT))
    parser.add_argument("--waivers", default=str(WAIVERS_DEFAULT))
    parser.add_argument("--work", default=str(WORK_DEFAULT))
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one test run or proof in s")
    parser.add_argument("--parallel", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--jobs", type=int, default=2, help="build jobs of each run")
    args = parser.parse_args()

    if args.draw is None and not args.run:
        parser.error("give --draw N --units LIST, --run, or both")
    if args.draw is not None:
        draw(args)
    if args.run:
        return run(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
