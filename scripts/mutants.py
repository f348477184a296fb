#!/usr/bin/env python3
# RTL mutant table

import argparse
import collections
import concurrent.futures
import csv
import fnmatch
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants"
NOTE = ("# Deliberate test faults, drawn by scripts/mutants.py draw and applied only to copies "
        "under build/mutants by scripts/mutants.py run. The RTL never contains them.")
COLUMNS = ["id", "file", "line", "class", "operator", "old_text", "new_text", "test", "status",
           "reason"]
MAX_WAIVED = 2

# CPU time of the commands run in each copy
CPU_SECONDS = {}
CPU_LOCK = threading.Lock()

# Units with their files and the test that must catch a fault in them
UNITS = [
    (["rtl/common/hr_fft_*.sv"], "fft_core/default"),
    (["rtl/common/hr_cmul3.sv", "rtl/common/hr_mul_*.sv", "rtl/common/hr_prefix_adder.sv"],
     "cmul/a24_b18"),
    (["rtl/common/hr_crc32_128.sv"], "crc32/default"),
    (["rtl/common/hr_log2.sv"], "log2/default"),
    (["rtl/common/hr_div_pipe.sv"], "div/a32_b16_q16"),
    (["rtl/common/hr_fifo.sv", "rtl/common/hr_fifo_flops.sv"], "fifo/flop_w16_d16"),
    (["rtl/common/hr_fifo_ram.sv"], "fifo/ram_w32_d16"),
    (["rtl/common/hr_skid.sv"], "skid/default"),
    (["rtl/common/hr_ram_sp.sv", "rtl/common/hr_ram_1r1w.sv"], "ram/behavioural"),
    (["rtl/common/hr_round_sat.sv"], "round_sat/in8_out5"),
    (["rtl/common/hr_reset_sync.sv"], "reset_sync/default"),
    (["rtl/ingest/hr_ingress*.sv"], "ingress/default"),
    (["rtl/ingest/hr_aligner*.sv", "rtl/ingest/hr_frag_map.sv"], "aligner/default"),
    (["rtl/ingest/hr_conditioner*.sv"], "conditioner/default"),
    (["rtl/ingest/hr_range_fft*.sv"], "range_fft/default"),
    (["rtl/ingest/hr_cube_writer_raw*.sv"], "cube_writer/default"),
    (["rtl/ingest/hr_cube_writer*.sv"], "ingest_chain/default"),
    (["rtl/post/hr_doppler*.sv"], "doppler/full"),
    (["rtl/post/hr_cfar*.sv"], "cfar/full"),
    (["rtl/post/hr_angle*.sv"], "angle/reduced"),
    (["rtl/post/hr_report*.sv"], "report/default"),
    (["rtl/top/hr_mem_port*.sv"], "mem_port/default"),
    (["rtl/top/hr_regs*.sv"], "regs/default"),
    (["rtl/top/hr_frame_seq*.sv"], "frame_seq/default"),
]

# Blocks that only another variant of the test builds
SCOPES = {"g_ram": "fifo/ram_w32_d16", "HR_ASAP7_MACROS": "ram/macros",
          "g_wide": "round_sat/in6_out8"}

# Operators in the order they are tried, each a pattern and its replacement
OPERATORS = [
    ("eq", r" == ", " != "), ("ne", r" != ", " == "), ("lt", r" < ", " <= "),
    ("le", r" <= ", " < "), ("gt", r" > ", " >= "), ("ge", r" >= ", " > "),
    ("and", r" && ", " || "), ("or", r" \|\| ", " && "), ("not", r"!(?=[\w(])", ""),
    ("add", r" \+ ", " - "), ("sub", r" - ", " + "), ("shift", r" << ", " >> "),
    ("bitand", r" & ", " | "), ("bitor", r" \| ", " & "), ("xor", r" \^ ", " | "),
    ("invert", r"~(?=[\w(])", ""), ("literal", r"\d+'[bdh][0-9a-fA-F]+", None),
    ("fill", r"'[01](?![\w'])", None),
]
CONTROL_OPERATORS = {"eq", "ne", "lt", "le", "gt", "ge", "and", "or", "not"}
SKIPPED = re.compile(r"^\s*(logic|localparam|parameter|input|output|typedef|import|module|"
                     r"function|task|for|case|unique|default|end\b(?! else if)|`)")
CONSTANT = re.compile(r"(<=|=)\s*(\d+'[bdh][0-9a-fA-F_]+|'[01])\s*;$")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[\w.]+(\[[^\]]*\])*(\.\w+)*\s*(<=|=)\s")


def say(message):
    # Write each line in one call, because print writes the newline on its own and lines from
    # parallel rows could run together
    sys.stdout.write(message + "\n")
    sys.stdout.flush()


def read_table():
    with TABLE.open(newline="") as handle:
        lines = handle.read().split("\n")
    comments = [line for line in lines[1:] if line.startswith("#")]
    rows = list(csv.DictReader(line for line in lines if line and not line.startswith("#")))
    for row in rows:
        if list(row) != COLUMNS or None in row.values():
            raise SystemExit(f"mutants: row {row.get('id')} does not have the table's columns")
    return comments, rows


def write_table(comments, rows):
    with TABLE.open("w", newline="") as handle:
        handle.write("\n".join([NOTE] + comments) + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_test(path):
    for patterns, test in UNITS:
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            return test
    return None


def mutate(text):
    # Apply the first operator that fits, on the right of an assignment or in a condition
    match = ASSIGNMENT.match(text)
    start = match.end() if match else text.find("if (")
    if start < 0:
        return None
    for name, pattern, replacement in OPERATORS:
        found = re.search(pattern, text[start:])
        if not found:
            continue
        old = found.group()
        if name == "literal":
            width, base, digits = re.match(r"(\d+)'([bdh])(\w+)", old).groups()
            value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
            new = f"{width}'{base}" + {"b": f"{value:0{len(digits)}b}", "d": str(value),
                                        "h": f"{value:0{len(digits)}x}"}[base]
        elif name == "fill":
            new = "'1" if old == "'0" else "'0"
        else:
            new = replacement
        at = start + found.start()
        return name, text[:at] + new + text[at + len(old):]
    return None


def candidates(path):
    # List the mutable lines of one file with their fault and test
    lines = (ROOT / path).read_text().split("\n")
    parameter_functions = {name for line in lines if line.lstrip().startswith("localparam")
                           for name in re.findall(r"(\w+)\(", line)}
    scope, scope_indent, reset_indent, function = None, None, None, False
    for number, line in enumerate(lines, 1):
        code = line.split("//")[0].rstrip()
        indent = len(line) - len(line.lstrip())
        label = re.search(r"begin : (\w+)$|^`ifdef (\w+)", code)
        if label and (label.group(1) or label.group(2)) in SCOPES:
            scope = label.group(1) or label.group(2)
            scope_indent = indent if label.group(1) else None
        elif scope and (re.match(r"end\b", code.strip()) and indent == scope_indent
                        or scope_indent is None and code.startswith("`endif")):
            scope = None
        if "if (!rst_n)" in code:
            reset_indent = indent
        elif reset_indent is not None and indent == reset_indent and code.strip().startswith("end"):
            reset_indent = None
        declared = re.match(r"\s*function\b.*?(\w+)\s*\(", code)
        if declared:
            function = declared.group(1) in parameter_functions
        if code.strip() == "endfunction":
            function = False
        if function or reset_indent is not None or not code.strip() or SKIPPED.search(code) or code.lstrip().startswith("/*"):
            continue
        if not (code.endswith(";") or code.endswith("begin")):
            continue
        fault = mutate(code)
        if fault and fault[0] != "fill" and not CONSTANT.search(code):
            control = fault[0] in CONTROL_OPERATORS or re.search(r"\bif \(|\?", code)
            yield {"file": path, "line": str(number), "operator": fault[0],
                   "class": "control" if control else "datapath", "old_text": line.strip(),
                   "new_text": fault[1].strip(), "test": SCOPES.get(scope, unit_test(path))}


def command_draw(arguments):
    comments, rows = read_table()
    if any(line.startswith(f"# Draw with seed {arguments.seed}:") for line in comments):
        raise SystemExit(f"draw: seed {arguments.seed} was used before, pick a new one")
    taken = {(row["file"], row["old_text"]) for row in rows}
    files = sorted(path.relative_to(ROOT).as_posix() for path in (ROOT / "rtl").glob("*/*.sv")
                   if not arguments.files or any(path.match(pattern) for pattern in arguments.files))
    pool = [item for path in files if unit_test(path) for item in candidates(path)
            if (item["file"], item["old_text"]) not in taken]
    say(f"draw: {len(pool)} candidate lines in {len(files)} files")

    # Shuffle with a byte stream expanded from the seed, so a draw can be repeated
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random"
    source.write_bytes(b"".join(hashlib.sha256(f"{arguments.seed}:{index}".encode()).digest()
                                for index in range(1 << 15)))
    listing = "".join(f"{index}\n" for index in range(len(pool)))
    picked = subprocess.run(["shuf", "-n", str(arguments.count), f"--random-source={source}"],
                            input=listing, capture_output=True, text=True, check=True).stdout
    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    drawn = [dict(pool[int(index)], id=f"M{first + offset:02d}", status="", reason="")
             for offset, index in enumerate(picked.split())]
    for row in drawn:
        say(f"draw: {row['id']} {row['file']}:{row['line']} {row['operator']} -> {row['test']}")
    comments.append(f"# Draw with seed {arguments.seed}: {drawn[0]['id']} to {drawn[-1]['id']}, "
                    f"python3 scripts/mutants.py draw --seed {arguments.seed} "
                    f"--count {arguments.count}" + "".join(f" {name}" for name in arguments.files))
    write_table(comments, rows + [{column: row[column] for column in COLUMNS} for row in drawn])
    return 0


def apply_row(row, folder):
    # Find the old text at its line, or as the one exact match in the file if lines moved
    source = folder / row["file"]
    if not source.exists():
        return f"{row['file']} is gone"
    lines = source.read_text().split("\n")
    number = int(row["line"])
    if not (number <= len(lines) and lines[number - 1].strip() == row["old_text"]):
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old_text"]]
        if len(matches) != 1:
            return f"old text found {len(matches)} times in {row['file']}, not at line {number}"
        number = matches[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new_text"]
    source.write_text("\n".join(lines))
    return None


def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, folder / name, ignore=shutil.ignore_patterns("mutants"))
    (folder / "scripts").mkdir()
    shutil.copy2(ROOT / "scripts" / "run_test.sh", folder / "scripts")
    shutil.copy2(ROOT / "Makefile", folder)


def run_group(command, folder, log, timeout):
    # Run a command in its own process group, stop the whole group at the time limit, and add the
    # CPU time of the command and of every process it waited for to the folder's count
    process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    deadline = time.monotonic() + timeout
    finished = True
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(process.pid, 0)
            finished = False
            break
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    with CPU_LOCK:
        CPU_SECONDS[folder] = CPU_SECONDS.get(folder, 0.0) + usage.ru_utime + usage.ru_stime
    return finished


def run_test(folder, test, timeout):
    # Build and run one test variant in the compiler cache of make test, with paths hashed
    # relative to the copy so that only the mutated module compiles again
    target = f"build/test/{test}/status"
    cache = f"TEST_ENV=OBJCACHE=ccache CCACHE_DIR={ROOT}/build/test/ccache " \
            f"CCACHE_BASEDIR={folder} CCACHE_NOHASHDIR=1" if shutil.which("ccache") else "TEST_ENV="
    with (folder / f"make_{test.replace('/', '_')}.log").open("w") as log:
        if not run_group(["make", "--no-print-directory", "-C", str(folder), target, cache],
                         folder, log, timeout):
            return "timeout"
    status = folder / target
    if status.exists():
        return {"pass": "survived", "fail": "killed"}.get(status.read_text().strip(), "error")
    return "build error"


def run_proof(row, folder, timeout):
    # Lay out the unchanged and the faulty RTL and run the row's SymbiYosys proof on them
    proof = ROOT / row["reason"].split()[0] if row["reason"] else None
    if proof is None or proof.suffix != ".sby" or not proof.is_file():
        return "no proof", "the reason does not begin with a proof file"
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", folder / side / "rtl")
    problem = apply_row(row, folder / "gate")
    if problem:
        return "does not apply", problem
    for source in proof.parent.iterdir():
        shutil.copy2(source, folder)
    with (folder / "sby.log").open("w") as log:
        if not run_group(["sby", "-f", proof.name], folder, log, timeout):
            return "undecided", f"no verdict within {timeout} s"
    status = folder / proof.stem / "status"
    if status.exists() and status.read_text().startswith("PASS"):
        return "equivalent", "proof passed"
    return "not proved", f"log in {folder / 'sby.log'}"


def command_run(arguments):
    comments, rows = read_table()
    selected = [row for row in rows if not arguments.ids or row["id"] in arguments.ids]
    results = {}
    lock = threading.Lock()

    def report(row, outcome, detail=""):
        with lock:
            results[row["id"]] = outcome
            say(f"mutants: [{len(results)}/{len(selected)}] {row['id']} {row['file']}:"
                f"{row['line']} {row['operator']} {row['test']} -> {outcome} {detail}".rstrip())

    # Settle waived rows, then run the unchanged copy of every test
    waived = [row for row in selected if row["status"] == "waived"]
    for index, row in enumerate(waived):
        report(row, "waived" if index < MAX_WAIVED and row["reason"] else "bad waiver",
               row["reason"][:60])
    tests = sorted({row["test"] for row in selected if row["status"] not in ("waived",
                                                                              "equivalent")})
    baseline = {}
    say(f"mutants: {len(selected)} rows, baseline of {len(tests)} tests, {arguments.jobs} jobs")
    base_lock = threading.Lock()
    base_copied = []
    sources = [path for name in ("rtl", "dv") for path in (ROOT / name).rglob("*")
               if path.is_file() and "mutants" not in path.parts]
    newest = max(path.stat().st_mtime for path in sources + [ROOT / "Makefile"])

    def run_baseline(test):
        # Take the pass of make test when it is newer than every source, else run it here
        status = ROOT / "build" / "test" / test / "status"
        if status.exists() and status.stat().st_mtime > newest \
                and status.read_text().strip() == "pass":
            baseline[test] = "survived"
            say(f"mutants: baseline {test} passed in make test")
            return
        # Copy the unchanged tree once, and only for a test that make test did not pass
        with base_lock:
            if not base_copied:
                copy_tree(WORK / "base")
                base_copied.append(True)
        baseline[test] = run_test(WORK / "base", test, arguments.timeout)
        say(f"mutants: baseline {test} {'passes' if baseline[test] == 'survived' else 'fails'}")

    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        list(pool.map(run_baseline, tests))

    # Apply each row to its own copy and run its test or proof
    def run_row(row):
        started = time.monotonic()
        folder = WORK / row["id"]
        if row["status"] == "equivalent":
            outcome, detail = run_proof(row, folder, arguments.timeout)
        elif baseline[row["test"]] != "survived":
            outcome, detail = "no baseline", "the test fails without the fault"
        else:
            copy_tree(folder)
            detail = apply_row(row, folder)
            outcome = "does not apply" if detail else run_test(folder, row["test"],
                                                               arguments.timeout)
            if outcome == "killed":
                shutil.rmtree(folder / "build", ignore_errors=True)
        report(row, outcome, f"{detail or ''} {time.monotonic() - started:.0f} s, "
                             f"CPU {CPU_SECONDS.get(folder, 0.0):.0f} s")

    # Start the proofs first, then the tests with the longest build in make test
    def build_seconds(row):
        log = ROOT / "build" / "test" / row["test"] / "build.log"
        found = re.search(r"Walltime ([\d.]+)", log.read_text()) if log.exists() else None
        return float(found.group(1)) if found else 0.0

    pending = [row for row in selected if row["id"] not in results]
    pending.sort(key=lambda row: (row["status"] != "equivalent", -build_seconds(row)))
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        list(pool.map(run_row, pending))

    # Record the outcomes that a run decides
    for row in selected:
        if results[row["id"]] in ("killed", "survived"):
            row["status"] = results[row["id"]]
    write_table(comments, rows)
    # Report a surviving row listed as a known issue without failing, as make test does
    known_rows = {name.removeprefix("mutant/") for name in arguments.known.split()}
    good = ("killed", "equivalent", "waived")
    passed = sum(outcome in good for outcome in results.values())
    known = 0
    for name, outcome in sorted(results.items()):
        if name in known_rows:
            if outcome in good:
                say(f"mutants: known issue passed: {name} {outcome}")
            elif outcome == "survived":
                known += 1
                say(f"mutants: known issue survived: {name}")
    failed = len(results) - passed - known
    counts = collections.Counter(results.values())
    say("mutants: " + ", ".join(f"{counts[outcome]} {outcome}" for outcome in sorted(counts)) +
        f" of {len(results)} rows")
    say(f"{passed} passed, {failed} failed, {known} known issues")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Draw and run the RTL mutant table.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw = commands.add_parser("draw", help="append rows drawn with shuf to the table")
    draw.add_argument("--seed", required=True)
    draw.add_argument("--count", type=int, default=30)
    draw.add_argument("files", nargs="*", help="draw only from these RTL files or patterns")
    run = commands.add_parser("run", help="apply each row to a copy and run its test")
    run.add_argument("ids", nargs="*")
    run.add_argument("-j", "--jobs", type=int, default=2)
    run.add_argument("--timeout", type=int, default=1800)
    run.add_argument("--known", default="", help="known issues, as mutant/<id> names")
    arguments = parser.parse_args()
    return command_draw(arguments) if arguments.command == "draw" else command_run(arguments)


if __name__ == "__main__":
    sys.exit(main())
