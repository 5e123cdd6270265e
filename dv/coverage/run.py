#!/usr/bin/env python3
"""Line and branch coverage of rtl/ over the unit and top-level test lists, measured with Verilator."""

import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
from collections import defaultdict

GOAL = 90.0
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LARGE_SOURCE = 4 << 20
WALL_FACTOR = 6
NO_WAVES = "Verilated without --trace"
VERILATOR_OPTIONS = [
    "--main",
    "--exe",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-MULTIDRIVEN",
]


class Test:
    def __init__(self, name, top, filelist, seed, args):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.seed = seed
        self.defines = []
        self.random_state = False
        self.plusargs = []
        self.error = None
        index = 0
        while index < len(args):
            arg = args[index]
            if arg.startswith("+define+"):
                self.defines += ["-D" + value for value in arg[len("+define+"):].split("+") if value]
            elif arg.startswith("--two-state=random"):
                self.random_state = True
            elif arg == "--two-state-module" and index + 1 < len(args):
                index += 1
            elif arg.startswith("+"):
                self.plusargs.append(arg)
            else:
                self.error = "option %s has no Verilator equivalent" % arg
            index += 1
        parts = [top, os.path.splitext(os.path.basename(filelist))[0]]
        parts += [define[2:].lower() for define in self.defines]
        self.model = "-".join(parts)
        self.waves = False


def read_lists(paths):
    tests, problems = [], []
    for path in paths:
        if not os.path.isfile(path):
            problems.append("%s: missing" % path)
            continue
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split("#", 1)[0].split()
                if not fields:
                    continue
                where = "%s:%d" % (path, number)
                if len(fields) < 4 or not fields[3].isdigit():
                    problems.append("%s: cannot parse %r" % (where, line.strip()))
                    continue
                test = Test(fields[0], fields[1], fields[2], fields[3], fields[4:])
                if test.error:
                    problems.append("%s: %s" % (where, test.error))
                else:
                    tests.append(test)
    return tests, problems


def read_selection(path, tests):
    """The tests named in a selection file, in its order; a name that no test list holds is a problem."""
    if not os.path.isfile(path):
        return [], ["%s: missing" % path]
    by_name = {test.name: test for test in tests}
    chosen, problems, seen = [], [], set()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            where = "%s:%d" % (path, number)
            if len(fields) > 1:
                problems.append("%s: one test name a line expected" % where)
            elif fields[0] not in by_name:
                problems.append("%s: %s is in no test list" % (where, fields[0]))
            elif fields[0] in seen:
                problems.append("%s: %s is named twice" % (where, fields[0]))
            else:
                seen.add(fields[0])
                chosen.append(by_name[fields[0]])
    if not chosen:
        problems.append("%s: names no test" % path)
    return chosen, problems


def measured(command, handle, cpu_limit, wall_limit):
    """Runs a command and returns its exit code, or "timeout", and the processor seconds of it and its children."""
    limit = None
    if cpu_limit:
        limit = lambda: resource.setrlimit(resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 5))
    process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, preexec_fn=limit)
    expired = threading.Event()

    def stop():
        expired.set()
        process.kill()
    timer = threading.Timer(wall_limit, stop) if wall_limit else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    code = os.waitstatus_to_exitcode(status)
    process.returncode = code
    if expired.is_set() or code == -signal.SIGXCPU:
        code = "timeout"
    return code, usage.ru_utime + usage.ru_stime


def filelist_sources(path):
    sources = []
    if not os.path.isfile(path):
        return sources
    with open(path) as handle:
        for line in handle:
            entry = line.split("//", 1)[0].strip()
            if entry.startswith("-f "):
                sources += filelist_sources(entry[3:].strip())
            elif entry and not entry.startswith(("+", "-")):
                sources.append(os.path.normpath(entry))
    return sources


# build and run

def runtime_objects(make, directory, top, cache):
    """The objects of the Verilator runtime that a model links, each with its place in the cache; the place
    is named by the command that compiles the object, so that models of other flags do not share it."""
    targets, inside = [], False
    with open(os.path.join(directory, "V%s_classes.mk" % top)) as handle:
        for line in handle:
            if re.match(r"VM_GLOBAL_(FAST|SLOW) \+=", line):
                inside = True
            elif inside:
                name = line.strip().rstrip("\\").strip()
                if name:
                    targets.append(name + ".o")
                inside = line.rstrip().endswith("\\")
    shared = {}
    for target in targets:
        dry = subprocess.run(make + ["-n", "-B", target], stdout=subprocess.PIPE, stderr=subprocess.DEVNULL,
                             universal_newlines=True)
        lines = [line for line in dry.stdout.split("\n") if " -c " in line and target in line]
        if dry.returncode == 0 and len(lines) == 1:
            key = hashlib.sha1(lines[0].encode()).hexdigest()[:16]
            shared[target] = os.path.join(cache, "%s-%s" % (key, target))
    return shared


def build(test, out, build_jobs):
    directory = os.path.join(out, "obj", test.model)
    command = ["verilator"] + VERILATOR_OPTIONS + ["--Mdir", directory]
    command += ["--top-module", test.top, "-o", "sim", "--x-initial", "unique"] + test.defines
    if test.waves:
        command.append("--trace")
    command += ["-f", test.filelist]
    with open(directory + ".log", "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        code, seconds = measured(command, handle, None, None)
        if code != 0:
            return False, seconds

        # verilator inlines every task of a testbench into the initial block that calls it, and the
        # top-level test program becomes coroutines of up to 900,000 lines that took most of the build
        # at -Os, so such a file gets the flags and precompiled header of the model's slow files
        large = sorted(os.path.basename(path) for path in glob.glob(os.path.join(directory, "*.cpp"))
                       if not path.endswith("__Slow.cpp") and os.path.getsize(path) > LARGE_SOURCE)
        rules = []
        for source in large:
            target = source[:-4] + ".o"
            rules += ["%s: private OPT_FAST := $(OPT_SLOW)" % target,
                      "%s: private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)" % target,
                      "%s: $(VK_PCH_H).slow.gch" % target]
        with open(os.path.join(directory, "large.mk"), "w") as rule_file:
            rule_file.write("\n".join(rules) + "\n")
        if large:
            handle.write("compiled without optimization: %s\n" % " ".join(large))
        make = ["make", "-C", directory, "-f", "V%s.mk" % test.top, "-f", "large.mk"]
        shared = runtime_objects(make, directory, test.top, os.path.join(out, "obj", "runtime"))
        for target, copy in shared.items():
            if os.path.isfile(copy):
                shutil.copyfile(copy, os.path.join(directory, target))
        handle.write("runtime objects taken from earlier models: %s\n"
                     % (" ".join(sorted(target for target, copy in shared.items() if os.path.isfile(copy))) or "none"))
        # the large files take longest, so they start first and the rest fill the other jobs
        largest = sorted(large, key=lambda source: -os.path.getsize(os.path.join(directory, source)))
        make += ["-j", str(build_jobs)] + [source[:-4] + ".o" for source in largest] + ["default"]
        handle.write(" ".join(make) + "\n")
        handle.flush()
        code, make_seconds = measured(make, handle, None, None)
        seconds += make_seconds
        for target, copy in shared.items():
            if code == 0 and not os.path.isfile(copy):
                shutil.copyfile(os.path.join(directory, target), copy + ".part")
                os.replace(copy + ".part", copy)
        handle.write("processor time %.0f s\n" % seconds)
    return code == 0 and os.path.isfile(os.path.join(directory, "sim")), seconds


def run(test, out, timeout):
    data = os.path.join(out, "tests", test.name + ".dat")
    log = os.path.join(out, "tests", test.name + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = [os.path.join(out, "obj", test.model, "sim"), "+verilator+seed+" + test.seed,
               "+verilator+coverage+file+" + data]
    if test.random_state:
        command.append("+verilator+rand+reset+2")
    command += test.plusargs
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        # the limit is on processor time, so that a loaded or two-core machine does not fail a test
        # that a quiet one passes; the wall clock only stops a model that waits without running
        code, seconds = measured(command, handle, timeout, WALL_FACTOR * timeout)
    with open(log, errors="replace") as handle:
        text = handle.read()
    if NO_WAVES in text:
        return "needs waves", seconds
    if code != 0 or "TEST PASSED" not in text or "TEST FAILED" in text:
        return "fail (exit %s)" % code, seconds
    return ("pass" if os.path.isfile(data) else "no coverage file"), seconds


# coverage data

def read_points(path):
    points = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            fields["f"] = os.path.normpath(fields.get("f", ""))
            key = tuple(fields.get(name) for name in ("f", "l", "n", "t", "o", "bin", "h"))
            if fields.get("t") != "covergroup":
                key = key[:5]
            entry = points.setdefault(key, [fields, 0])
            entry[1] += int(match.group(2))
    return points.values()


def span_lines(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# exclusions

def region_lines(lines, opening):
    excluded, depth = set(), 0
    for number, content in enumerate(lines, 1):
        text = content.strip()
        if not depth:
            depth = 1 if text == opening else 0
        elif re.match(r"`ifn?def\b", text):
            depth += 1
        elif text.startswith("`endif"):
            depth -= 1
        elif depth == 1 and re.match(r"`(else|elsif)\b", text):
            depth = 0
        if depth or text.startswith("`endif"):
            excluded.add(number)
    return excluded


def read_exclusions(path):
    points, regions, problems = {}, defaultdict(set), []
    if not os.path.isfile(path):
        return points, regions, ["%s: missing" % path]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            where = "%s:%d" % (path, number)
            fields = [field.strip() for field in line.split("|")]
            words = fields[0].split()
            if len(fields) != 3 or not fields[1] or not fields[2] or len(words) < 2 \
                    or words[0] not in ("line", "region"):
                problems.append("%s: cannot parse" % where)
                continue
            text = fields[1]
            if words[0] == "region":
                sources = sorted({os.path.normpath(source) for pattern in words[1:] for source in glob.glob(pattern)})
                if not sources:
                    problems.append("%s: no file matches %s" % (where, " ".join(words[1:])))
                for source in sources:
                    with open(source) as handle_source:
                        regions[source] |= region_lines(handle_source.read().split("\n"), text)
                continue
            match = re.match(r"^(\S+):(\d+)$", words[1])
            kind = words[2] if len(words) > 2 else None
            if not match or not os.path.isfile(match.group(1)) or len(words) > 3:
                problems.append("%s: cannot parse %s" % (where, fields[0]))
                continue
            source, line_number = os.path.normpath(match.group(1)), int(match.group(2))
            with open(source) as handle_source:
                found = [index + 1 for index, content in enumerate(handle_source) if text in content]
            if not found:
                problems.append("%s: %r is not in %s" % (where, text, source))
                continue
            nearest = min(found, key=lambda candidate: abs(candidate - line_number))
            if nearest != line_number:
                print("note: %s now points at %s:%d" % (where, source, nearest))
            points[(source, nearest, kind)] = where
    return points, regions, problems


# cover points

def rst_table_rows(path, section):
    """Rows of the list-tables under a section heading, each a list of cell texts."""
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    rows, inside, cell = [], False, None
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and re.match(r"^[-=~^]{3,}$", lines[index + 1]) \
            and len(lines[index + 1]) >= len(line.strip()) > 0
        if underline:
            inside = line.strip() == section
            continue
        if not inside:
            continue
        row_start = re.match(r"^\s*\* - (.*)$", line)
        cell_start = re.match(r"^\s+- (.*)$", line)
        if row_start:
            rows.append([row_start.group(1).strip()])
        elif cell_start and rows:
            rows[-1].append(cell_start.group(1).strip())
        elif line.strip() and rows and line.startswith("       "):
            rows[-1][-1] += " " + line.strip()
    return rows


def literals(text):
    return re.findall(r"``([^`]+)``", text)


def read_plan(path):
    """Cover points of the test plan: name and whether the RTL holds it."""
    rows = rst_table_rows(path, "Cover points")
    if rows is None:
        return None, ["%s: missing" % path]
    plan, problems = [], []
    for cells in rows:
        names = literals(cells[0])
        if not names:
            continue
        if len(cells) < 4:
            problems.append("%s: cover point %s has %d columns, 4 expected" % (path, names[0], len(cells)))
            continue
        plan += [(name, "hfps_" in cells[2] and "tb_" not in cells[2]) for name in names]
    if not plan:
        problems.append("%s: no cover point table under 'Cover points'" % path)
    return plan, problems


def read_reasons(path):
    rows = rst_table_rows(path, "Missed cover points")
    reasons = {}
    for cells in rows or []:
        for name in literals(cells[0]):
            if len(cells) > 1 and cells[1]:
                reasons[name] = cells[1].replace("``", "")
    return reasons


def cover_points(points):
    """Counts of every cover property by label and every covergroup bin by path."""
    counts = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind == "user" and fields.get("o"):
            counts[fields["o"]] += count
        elif kind == "covergroup" and fields.get("h"):
            counts[fields["h"]] += count
    return counts


def cover_report(plan, counts, reasons):
    """Hit or missed for every bin of the plan; returns the text, the failures and notes."""
    rows, failures, notes, planned, absent = [], [], [], set(), 0
    for name, in_rtl in plan:
        bins = sorted(key for key in counts if key == name or key.startswith(name + "."))
        planned.update(bins)
        if not bins:
            absent += 1
            rows.append("%-48s %10s  missed, %s" % (name, "-", "not in the RTL" if in_rtl else "not in the testbench"))
            if not in_rtl:
                failures.append("cover point %s is not in the testbench" % name)
            continue
        for key in bins:
            if counts[key]:
                rows.append("%-48s %10d  hit" % (key, counts[key]))
                if key in reasons:
                    notes.append("cover point %s is hit but listed as missed in doc/coverage.rst" % key)
            elif key in reasons:
                rows.append("%-48s %10d  missed, %s" % (key, 0, reasons[key]))
            else:
                rows.append("%-48s %10d  missed, no reason given" % (key, 0))
                failures.append("cover point %s was missed and doc/coverage.rst gives no reason" % key)
    hit = sum(1 for key in planned if counts[key])
    text = ["cover points: %d of %d hit, %d not built" % (hit, len(planned) + absent, absent)] + rows
    extra = [key for key in counts if key not in planned]
    if extra:
        text += ["", "points outside the plan: %d, %d of them hit" % (len(extra), sum(1 for key in extra if counts[key]))]
    return text, failures, notes


# report

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    if "/common/" in path:
        return "common"
    match = re.match(r"hfps_([a-z0-9]+)", os.path.basename(path))
    return match.group(1) if match else os.path.basename(path)


def figure(hit, total):
    if not total:
        return "%21s" % "-"
    return "%7d/%-7d %5.1f" % (hit, total, percent(hit, total))


def row(label, counts):
    if counts is None:
        return "%-28s %21s" % (label, "not measured")
    return "%-28s %s  %s" % (label, figure(*counts[0:2]), figure(*counts[2:4]))


def heading(label):
    return "%-28s %21s  %21s" % (label, "lines     %", "branches     %")


def report(points, expected, measured, exclusions, regions, cover_text, out):
    lines = defaultdict(dict)
    arms = defaultdict(list)
    uncovered, used = [], set()
    for fields, count in points:
        source, kind = fields["f"], fields.get("t")
        if not source.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        line = int(fields.get("l", 0))
        matches = [key for key in ((source, line, None), (source, line, fields.get("o"))) if key in exclusions]
        if matches:
            used.update(matches)
            continue
        if line in regions.get(source, ()):
            continue
        for number in span_lines(fields) - regions.get(source, set()):
            lines[source][number] = lines[source].get(number, 0) or count
        if fields.get("o") in ARM_KINDS:
            arms[source].append(count)
        if not count:
            uncovered.append((source, line, fields.get("o", ""), fields.get("S", "")))

    files = {}
    for source in sorted(expected):
        if source in measured:
            line_counts = lines[source].values()
            files[source] = [sum(1 for count in line_counts if count), len(line_counts),
                             sum(1 for count in arms[source] if count), len(arms[source])]
        else:
            files[source] = None
    units = defaultdict(lambda: [[0, 0, 0, 0], 0])
    for source, counts in files.items():
        unit = units[unit_of(source)]
        if counts is None:
            unit[1] += 1
        else:
            unit[0] = [total + value for total, value in zip(unit[0], counts)]
    totals = [0, 0, 0, 0]
    for counts in files.values():
        totals = [total + value for total, value in zip(totals, counts or [0, 0, 0, 0])]

    text = [heading("file")]
    text += [row(source, counts) for source, counts in files.items()]
    text += ["", heading("unit")]
    for name in sorted(units):
        counts, missing = units[name]
        complete = not missing or counts[1] or counts[3]
        text.append(row(name + (" (part)" if missing and complete else ""), counts if complete else None))
    text += ["", row("total rtl/", totals)]
    text += [""] + cover_text

    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write("\n".join(text) + "\n")
    with open(os.path.join(out, "uncovered.txt"), "w") as handle:
        handle.writelines("%s:%d %s %s\n" % item for item in sorted(uncovered))
    print("\n".join(text))
    missing = [source for source, counts in files.items() if counts is None]
    unused = sorted(where for key, where in exclusions.items() if key not in used)
    return totals, missing, unused


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="*", help="test lists (default: every unit list and dv/tb/tests.list)")
    parser.add_argument("--tests", default="dv/coverage/coverage.list", help="names of the tests to run, in order")
    parser.add_argument("--all", action="store_true", help="run every line of the test lists instead")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200, help="processor seconds per test")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--known", default="doc/known_issues.txt")
    parser.add_argument("--plan", default="doc/verification.rst", help="test plan with the cover point table")
    parser.add_argument("--reasons", default="doc/coverage.rst", help="reasons of the missed cover points")
    parser.add_argument("--report-only", action="store_true", help="report the results of the last run again")
    options = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    lists = options.lists or sorted(glob.glob("dv/unit/*/tests.list")) + ["dv/tb/tests.list"]
    tests, problems = read_lists(lists)
    if not options.all:
        tests, selection_problems = read_selection(options.tests, tests)
        problems += selection_problems
    os.makedirs(os.path.join(options.out, "obj"), exist_ok=True)
    if not options.report_only:
        shutil.rmtree(os.path.join(options.out, "obj", "runtime"), ignore_errors=True)
        os.makedirs(os.path.join(options.out, "obj", "runtime"))
    os.makedirs(os.path.join(options.out, "tests"), exist_ok=True)

    # one model per testbench, file list and define set, largest built first
    models = {}
    for test in tests:
        models.setdefault(test.model, test)
    order = sorted(models, key=lambda model: -len(filelist_sources(models[model].filelist)))
    built, results, seconds = {}, {}, {}
    if options.report_only:
        # a test that was run again on a model with waves names that model's program in its log
        for test in tests:
            log = os.path.join(options.out, "tests", test.name + ".log")
            if os.path.isfile(log):
                with open(log, errors="replace") as handle:
                    program = handle.readline().split(" ", 1)[0]
                if os.path.basename(program) == "sim":
                    test.model = os.path.basename(os.path.dirname(program))
        built = {test.model: os.path.isfile(os.path.join(options.out, "obj", test.model, "sim")) for test in tests}
        with open(os.path.join(options.out, "results.txt")) as handle:
            results = dict(line.rstrip("\n").split(" ", 1) for line in handle)
    else:
        # tests of a model start as soon as it is built; two build slots at least, so that the
        # unit models build and run while the top-level model compiles its test program
        threads = max(2, options.jobs // 2)
        with concurrent.futures.ThreadPoolExecutor(threads) as builds, \
                concurrent.futures.ThreadPoolExecutor(options.jobs) as runs:
            pending = {builds.submit(build, models[model], options.out, threads): model for model in order}
            while pending:
                done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    item = pending.pop(future)
                    if isinstance(item, str):
                        built[item], seconds["model " + item] = future.result()
                        print("%s %s" % ("built" if built[item] else "BUILD FAILED", item), flush=True)
                        for test in tests:
                            if built[item] and test.model == item:
                                pending[runs.submit(run, test, options.out, options.timeout)] = test
                        continue
                    result, test_seconds = future.result()
                    seconds["test " + item.name] = seconds.get("test " + item.name, 0) + test_seconds

                    # models are built without --trace, so a test that reached $dumpvars runs again on
                    # a model of its testbench built with it
                    if result == "needs waves" and not item.waves:
                        item.waves = True
                        item.model += "-waves"
                        print("WAVE %s, runs again on %s" % (item.name, item.model), flush=True)
                        if item.model not in built and item.model not in pending.values():
                            pending[builds.submit(build, item, options.out, threads)] = item.model
                        elif built.get(item.model):
                            pending[runs.submit(run, item, options.out, options.timeout)] = item
                        continue
                    results[item.name] = result
                    print("%-4s %s" % ("PASS" if result == "pass" else "FAIL", item.name), flush=True)
        with open(os.path.join(options.out, "results.txt"), "w") as handle:
            handle.writelines("%s %s\n" % (test.name, results[test.name]) for test in tests if test.name in results)
        with open(os.path.join(options.out, "times.txt"), "w") as handle:
            handle.writelines("%s %.1f\n" % item for item in sorted(seconds.items()))
        for kind in ("model", "test"):
            total = sum(value for key, value in seconds.items() if key.startswith(kind + " "))
            print("processor time of the %s: %.1f min" % ("model builds" if kind == "model" else "tests", total / 60))
    for model in sorted(model for model, ok in built.items() if not ok):
        skipped = sum(1 for test in tests if test.model == model)
        problems.append("%s does not build, %d tests not run (%s.log)"
                        % (model, skipped, os.path.join(options.out, "obj", model)))
    runnable = [test for test in tests if built.get(test.model)]

    known = set()
    if os.path.isfile(options.known):
        with open(options.known) as handle:
            known = {line.split()[1] for line in handle if line.startswith("test ") and len(line.split()) > 1}
    for test in runnable:
        status = results.get(test.name, "not run")
        if status != "pass":
            print("%s: %s (%s)" % ("known failure" if test.name in known else "failed", test.name, status))
            if test.name not in known:
                problems.append("test %s: %s" % (test.name, status))

    # merge only the passing tests
    passed = [test for test in runnable if results.get(test.name) == "pass"]
    merged = os.path.join(options.out, "merged.dat")
    points = []
    if passed:
        data = [os.path.join(options.out, "tests", test.name + ".dat") for test in passed]
        subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
        subprocess.run(["verilator_coverage", "--write-info", os.path.join(options.out, "merged.info"), merged],
                       check=True)
        annotate = os.path.join(options.out, "annotate")
        shutil.rmtree(annotate, ignore_errors=True)
        subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                       stdout=subprocess.DEVNULL, check=True)
        points = read_points(merged)
    else:
        problems.append("no passing test, so no coverage data")

    expected = {source for source in filelist_sources("rtl/hfps.f") if source.startswith("rtl/")}
    measured = {source for test in passed for source in filelist_sources(test.filelist)}
    exclusions, regions, exclusion_problems = read_exclusions(options.exclusions)
    problems += exclusion_problems
    plan, plan_problems = read_plan(options.plan)
    problems += plan_problems
    cover_text, cover_failures, cover_notes = cover_report(plan or [], cover_points(points),
                                                           read_reasons(options.reasons))
    problems += cover_failures
    totals, missing, unused = report(points, expected, measured, exclusions, regions, cover_text,
                                     options.out)
    for note in cover_notes:
        print("note: " + note)
    problems += ["%s is not measured by any passing test" % source for source in missing]
    problems += ["exclusion %s matches no coverage point" % where for where in unused]
    line_percent, arm_percent = percent(*totals[0:2]), percent(*totals[2:4])
    if line_percent < GOAL or arm_percent < GOAL:
        problems.append("%.1f%% of lines and %.1f%% of branches, below %.0f%%" % (line_percent, arm_percent, GOAL))

    for problem in problems:
        print("coverage: " + problem)
    print("coverage %s" % ("FAILED" if problems else "PASSED"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
