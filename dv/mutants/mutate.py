#!/usr/bin/env python3
"""Draws RTL lines for mutation once, and runs the table's mutants on copies."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

UNITS = ["regs", "pwr", "mport", "ingest", "build", "cube", "pcache", "dist", "max", "topk", "seq", "out"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"\+ 1'b1", "- 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|case|state|_state|valid|ready|busy|done|pending|count|ptr|full|empty)\b|_q\b|state_")
EQUIV_TIMEOUT = 1800
WAIVER_LIMIT = 2
UNROLL_LIMIT = 100000
TABLE_FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "kind"]


def unit_files(unit):
    base = f"rtl/hfps_{unit}"
    return sorted(f for f in (f"rtl/{n}" for n in os.listdir("rtl")) if f == base + ".sv" or f.startswith(base + "_"))


def candidate_lines(path):
    lines = []
    in_assert = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if stripped.startswith("`endif"):
                in_assert = False
            if in_assert or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"^(module|endmodule|input|output|logic|localparam|parameter|import|typedef|end|begin|else|\)|\()", stripped):
                continue
            if mutate_text(text) is None:
                continue
            lines.append((number, text.rstrip("\n")))
    return lines


def mutate_text(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if not match:
            continue
        return code[: match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def unit_test(unit):
    listing = f"dv/unit/{unit}/tests.list"
    if unit in ("regs", "pwr") and not os.path.exists(listing):
        listing = "dv/unit/regs/tests.list"
    if not os.path.exists(listing):
        return ""
    with open(listing) as handle:
        for row in handle:
            if row.strip() and not row.startswith("#"):
                return row.split()[0]
    return ""


def draw(count, seed, table):
    if os.path.exists(table):
        sys.exit(f"{table} exists: later draws only add rows (use --add)")
    rows = pick(count, seed, 0)
    write(table, rows)


def pick(count, seed, first_id):
    pool = {"control": [], "data": []}
    for unit in UNITS:
        for path in unit_files(unit):
            for number, text in candidate_lines(path):
                kind = "control" if CONTROL.search(text) else "data"
                pool[kind].append(f"{unit}\t{path}\t{number}")
    chosen = []
    for kind, share in (("control", count // 2), ("data", count - count // 2)):
        source = "\n".join(pool[kind]) + "\n"
        result = subprocess.run(
            ["shuf", "-n", str(share), "--random-source=/dev/zero" if seed is None else f"--random-source={seed}"],
            input=source, capture_output=True, text=True, check=True)
        for entry in result.stdout.splitlines():
            unit, path, number = entry.split("\t")
            chosen.append((kind, unit, path, int(number)))
    rows = []
    for index, (kind, unit, path, number) in enumerate(chosen):
        with open(path) as handle:
            text = handle.read().splitlines()[number - 1]
        rows.append({"id": first_id + index + 1, "unit": unit, "file": path, "line": number,
                     "old": text.strip(), "new": mutate_text(text).strip(), "test": unit_test(unit), "kind": kind})
    return rows


def write(table, rows):
    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=TABLE_FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def read(table):
    with open(table, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def test_line(name):
    for listing in sorted(os.path.join(root, "tests.list") for root, _, files in os.walk("dv") if "tests.list" in files):
        with open(listing) as handle:
            for row in handle:
                fields = row.split()
                if fields and fields[0] == name:
                    return fields
    return None


def apply_mutation(row, target):
    """writes the row's new text over its line in target; False where the line is gone"""
    with open(target) as handle:
        lines = handle.read().split("\n")
    # the row names its line by text, at the recorded number or the nearest line that holds it
    recorded = int(row["line"])
    matches = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
    if not matches:
        return False
    number = min(matches, key=lambda n: abs(n - recorded))
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, build, sim_script, fields=None):
    # a survivor proved equivalent, or waived with its reason, names that instead of a test
    if row["test"].startswith("equivalent"):
        return row["id"], prove(row, build)
    if row["test"].startswith("waived"):
        return row["id"], "WAIVED"
    if fields is None:
        fields = test_line(row["test"]) if row["test"] else None
    if fields is None:
        return row["id"], "NO-TEST"
    copy = os.path.join(build, f"m{row['id']}-{fields[0]}")
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in ("rtl", "dv", "tools", "syn"):
        shutil.copytree(folder, os.path.join(copy, folder))
    if not apply_mutation(row, os.path.join(copy, row["file"])):
        return row["id"], "LINE-GONE"
    name, top, files, seed = fields[:4]
    log = os.path.join(copy, "run.log")
    with open(log, "w") as handle:
        code = subprocess.call([os.path.abspath(sim_script), "build", files, top, seed] + fields[4:],
                               cwd=copy, stdout=handle, stderr=subprocess.STDOUT)
    # read line by line, because a mutant that fails every cycle until the watchdog writes a log of several GB
    passed = reported = False
    with open(log, errors="replace") as handle:
        for line in handle:
            passed = passed or "TEST PASSED" in line
            reported = reported or "TEST" in line or "watchdog" in line.lower()
    if passed and code == 0:
        return row["id"], "SURVIVED"
    if not reported:
        return row["id"], "BUILD-ERROR"
    return row["id"], "KILLED"


def waiver_problems(rows):
    """checks the whole table against the waiver limit and for a reason on every waived row"""
    waived = [row for row in rows if row["test"].startswith("waived")]
    problems = []
    for row in waived:
        reason = row["test"][len("waived"):].lstrip(":").strip()
        if not reason:
            problems.append(f"mutant {row['id']} is waived without a reason (write it as 'waived: REASON')")
    if len(waived) > WAIVER_LIMIT:
        names = ", ".join(row["id"] for row in waived)
        problems.append(f"{len(waived)} rows are waived ({names}), at most {WAIVER_LIMIT} may be; "
                        "give the others a test or an equivalence proof")
    return problems


def run(table, build, units, sim_script, jobs):
    table_rows = read(table)
    problems = waiver_problems(table_rows)
    for problem in problems:
        print(problem)
    if problems:
        return 1
    rows = [row for row in table_rows if not units or row["unit"] in units]
    # the equivalence proofs are the longest jobs, so they start first
    order = sorted(rows, key=lambda row: not row["test"].startswith("equivalent"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = dict(pool.map(lambda row: run_one(row, build, sim_script), order))
    results = [(row["id"], verdicts[row["id"]]) for row in rows]
    for identifier, verdict in results:
        print(f"mutant {identifier}: {verdict}")
    settled = ("KILLED", "EQUIVALENT", "WAIVED")
    known = set()
    if os.path.exists("doc/known_issues.txt"):
        with open("doc/known_issues.txt") as handle:
            known = {line.split()[1] for line in handle if line.startswith("mutant ")}
    for identifier, verdict in results:
        if verdict not in settled and identifier in known:
            print(f"mutant {identifier}: {verdict}, listed as a known issue")
    bad = [r for r in results if r[1] not in settled and r[0] not in known]
    for verdict in settled:
        print(f"{sum(1 for r in results if r[1] == verdict)} {verdict.lower()}")
    print(f"{len(bad)} not killed")
    return 1 if bad else 0


def find(table, build, ids, sim_script, jobs):
    """runs every unit test on the given mutants and prints the tests that kill each"""
    rows = [row for row in read(table) if row["id"] in ids]
    work = []
    for row in rows:
        unit = row["unit"]
        listing = f"dv/unit/{unit}/tests.list"
        with open(listing) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    work.append((row, fields))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda item: (item[0]["id"], item[1][0], run_one(item[0], build, sim_script, item[1])[1]), work))
    for identifier, name, verdict in results:
        print(f"mutant {identifier} {name}: {verdict}")
    return 0


def mutated_copy(row, folder):
    """writes rtl/ with the row's mutation applied into folder"""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree("rtl", folder)
    return apply_mutation(row, os.path.join(folder, os.path.relpath(row["file"], "rtl")))


def scope_script(unit, files, module, instance, side):
    """yosys script cutting one instance of the mutated module out of its unit, submodules cut at their pins"""
    top = f"hfps_{unit}"
    lines = [
        # the build unit's code decoder unrolls past the front end's default limit of 4000
        f"read_slang --keep-hierarchy -DSYNTHESIS --empty-blackboxes --unroll-limit {UNROLL_LIMIT} --top {top} "
        + " ".join(["../macro_stubs.sv"] + [f"../{side}/{f}" for f in files]),
        f"hierarchy -top {top}",
        f"rename {instance} {module}",
        f"hierarchy -top {module}",
        f"blackbox =* ={module} %d",
        # each submodule's inputs become outputs and its outputs inputs of the module
        f"expose -evert {module}/t:* {module}/t:$* %d",
        f"hierarchy -top {module}",
        "proc",
        "memory_map",
        "opt_clean",
        # constant X bits become zero in both copies, as an out-of-range read is false in a condition
        "setundef -zero",
        "setundef -init -zero",
        # only ports and flop outputs keep their names, so the proof is cut into one partition a register
        "select -set state t:$*dff* t:$*ff %x:+[Q] t:$*dff* t:$*ff %d",
        "rename -hide w:* @state %d x:* %d",
        "opt_clean",
        f"write_rtlil {side}.il",
    ]
    return "\n".join(lines) + "\n"


def eqy_config(module):
    return "\n".join([
        "[gold]",
        "read_rtlil gold.il",
        f"hierarchy -top {module}",
        "",
        "[gate]",
        "read_rtlil gate.il",
        f"hierarchy -top {module}",
        "",
        "[collect *]",
        "join *",
        "",
        # an unbounded engine only, because the bounded sat strategy passed a killed mutant
        "[strategy pdr]",
        "use sby",
        "engine abc pdr",
        "",
    ])


def instances(work, unit, files, module):
    """names the elaborated copies of module inside its unit, one for each instance"""
    script = (f"read_slang --keep-hierarchy -DSYNTHESIS --empty-blackboxes --unroll-limit {UNROLL_LIMIT} "
              f"--top hfps_{unit} " + " ".join(["macro_stubs.sv"] + [f"gold/{f}" for f in files])
              + f"\nhierarchy -top hfps_{unit}\ntee -q -o modules.txt ls\n")
    with open(os.path.join(work, "list.ys"), "w") as handle:
        handle.write(script)
    subprocess.run(["yosys", "-q", "list.ys"], cwd=work, capture_output=True, check=True)
    with open(os.path.join(work, "modules.txt")) as handle:
        names = [line.strip() for line in handle if line.startswith("  ")]
    return [n for n in names if n == module or n.startswith(module + "$")]


def prove(row, build, jobs=1):
    """proves one mutant equal to the RTL it was drawn from; any other outcome is a failure"""
    work = os.path.abspath(os.path.join(build, f"eq{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "gold"))
    shutil.copy("syn/macro_stubs.sv", os.path.join(work, "macro_stubs.sv"))
    if not mutated_copy(row, os.path.join(work, "gate")):
        return "LINE-GONE"
    unit = row["unit"]
    files = ["hfps_pkg.sv"] + [f"common/{n}" for n in sorted(os.listdir("rtl/common"))]
    files += [os.path.relpath(f, "rtl") for f in unit_files(unit)]
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    try:
        found = instances(work, unit, files, module)
    except subprocess.CalledProcessError:
        return "NOT-PROVED (elaboration)"
    if not found:
        return "NOT-PROVED (no instance)"
    deadline = time.monotonic() + EQUIV_TIMEOUT
    # every instance is proved on its own, with its own parameters
    for number, instance in enumerate(found):
        scope = os.path.join(work, f"i{number}")
        os.makedirs(scope)
        for side in ("gold", "gate"):
            with open(os.path.join(scope, f"{side}.ys"), "w") as handle:
                handle.write(scope_script(unit, files, module, instance, side))
            result = subprocess.run(["yosys", "-q", "-l", f"{side}.log", f"{side}.ys"], cwd=scope, capture_output=True, text=True)
            if result.returncode != 0:
                return f"NOT-PROVED (yosys exit {result.returncode})"
        with open(os.path.join(scope, "scope.eqy"), "w") as handle:
            handle.write(eqy_config(module))
        # the run gets a process group of its own, so a time-out also ends its solvers
        with open(os.path.join(scope, "eqy.log"), "w") as handle:
            run = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "scope.eqy"], cwd=scope, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
            try:
                code = run.wait(timeout=max(1, deadline - time.monotonic()))
            except subprocess.TimeoutExpired:
                os.killpg(run.pid, signal.SIGKILL)
                run.wait()
                return "NOT-PROVED (time-out)"
        # the run leaves an empty file named after its result
        status = next((name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                       if os.path.exists(os.path.join(scope, "scope", name))), "")
        if status == "FAIL":
            return "NOT-EQUIVALENT"
        if code != 0 or status != "PASS":
            return f"NOT-PROVED (eqy {status or 'exit ' + str(code)})"
    return "EQUIVALENT"


def equiv(table, build, ids, jobs):
    """proves the given surviving mutants equivalent to their unit"""
    status = 0
    for row in read(table):
        if row["id"] not in ids:
            continue
        start = time.monotonic()
        verdict = prove(row, build, jobs)
        print(f"mutant {row['id']}: {verdict} ({time.monotonic() - start:.0f} s)")
        if verdict != "EQUIVALENT":
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run", "find", "equiv"])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default=None)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--sim", default=os.environ.get("SIM_SCRIPT", ""))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    if args.action == "draw":
        draw(args.count, args.seed_file, args.table)
    elif args.action == "equiv":
        sys.exit(equiv(args.table, args.build, args.ids, args.jobs))
    elif args.action == "find":
        sys.exit(find(args.table, args.build, args.ids, args.sim, args.jobs))
    else:
        sys.exit(run(args.table, args.build, args.units, args.sim, args.jobs))


if __name__ == "__main__":
    main()
