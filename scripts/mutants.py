#!/usr/bin/env python3
"""Planted test bugs: draw one-line RTL faults into a table, or run the table."""

import argparse
import collections
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "units_in_ci.txt")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Name of each test folder's suite in the known failures list
SUITES = {"tb": "top"}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>(?!=)", ">="),
    (r"(?<![<>=!])<(?![=<])", "<="),
    (r">=", ">"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|count|credit|grant|full|empty|busy|pending|stall|alloc|free|last|idle")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|integer|genvar|localparam|parameter|module|endmodule|for\b|\.|\)|end\b|begin\b|else\s*begin|default)")


def candidate_lines(path):
    """Return (line number, text, kind) for lines a fault can be planted on."""
    result = []
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            body = text.split("//")[0]
            if not body.strip() or SKIP.match(body):
                continue
            if not any(re.search(pattern, body) for pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(body) else "data"
            result.append((number, text.rstrip("\n"), kind))
    return result


def plant(text, seed_index):
    """Apply the first operator that matches the code part of a line."""
    code, comment = (text.split("//", 1) + [""])[:2]
    for pattern, replacement in OPERATORS:
        matches = list(re.finditer(pattern, code))
        if matches:
            match = matches[seed_index % len(matches)]
            new_code = code[:match.start()] + replacement + code[match.end():]
            return new_code + ("//" + comment if comment else "")
    return None


def shuf(items, count, seed):
    """Pick count items with shuf from a seeded random source."""
    if not items:
        return []
    source = os.path.join(ROOT, "build", "mutants", "random-%s" % seed)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input=lines, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in picked]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL,\n")
        handle.write("# never to the product, and run against the named test, which must fail.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(arguments):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    files = arguments.files
    pool = [(path, number, text, kind) for path in files for number, text, kind in candidate_lines(path)
            if (path, str(number)) not in taken]
    control = [item for item in pool if item[3] == "control"]
    data = [item for item in pool if item[3] == "data"]
    half = arguments.count // 2
    chosen = shuf(control, arguments.count - half, arguments.seed + "c") + shuf(data, half, arguments.seed + "d")
    for index, (path, number, text, kind) in enumerate(chosen):
        new = plant(text, index)
        if new is None or new == text:
            continue
        rows.append({"id": str(next_id), "unit": arguments.unit, "file": path, "line": str(number),
                     "kind": kind, "old": text.strip(), "new": new.strip(), "test": arguments.test})
        print("mutants: drew %d %s:%d (%s)" % (next_id, path, number, kind))
        next_id += 1
    write_table(rows)


# Signs in a test's output that a check fired, that the copy did not build, or that a run was cut off
CHECK_FIRED = re.compile(r"Assertion failed|%Error|\bERROR\b|watchdog|^FAIL \S+: \d+ errors", re.M)
BUILD_FAILED = re.compile(r"^FAIL \S*build|build failed|did not build", re.M)


def squeeze(text):
    return " ".join(text.split())


def find_line(copy, row):
    """Find the row's old text, nearest its recorded line, in its file or else in another RTL file."""
    wanted = squeeze(row["old"])
    candidates = [row["file"]] + sorted(
        os.path.relpath(os.path.join(folder, name), copy)
        for folder, _, names in os.walk(os.path.join(copy, "rtl")) for name in names if name.endswith(".v"))
    for path in candidates:
        with open(os.path.join(copy, path)) as handle:
            lines = handle.readlines()
        matches = [index + 1 for index, text in enumerate(lines) if squeeze(text.split("//")[0]) == wanted]
        if matches:
            return path, min(matches, key=lambda candidate: abs(candidate - int(row["line"]))), lines
    return None, None, None


# Statement shapes that can carry a fault behind a select: an if condition, or the right-hand
# side of a continuous, nonblocking or blocking assignment
GUARDED_SHAPES = [
    (re.compile(r"^if \((?P<value>.*)\) begin$"), "if ({choice}) begin"),
    (re.compile(r"^(?P<target>assign [^=]+?) = (?P<value>.*);$"), "{target} = {choice};"),
    (re.compile(r"^(?P<target>[^=<>!]+?) <= (?P<value>.*);$"), "{target} <= {choice};"),
    (re.compile(r"^(?P<target>[^=<>!]+?) = (?P<value>.*);$"), "{target} = {choice};"),
]

# Where a built testbench lives under a copy's build folder, for suites whose rows can each
# run in a build folder of their own that links to it
SHARED_BUILDS = {"tb": ("tbv", "mesh*"), "router": ("rtv", "obj")}

# Suites in the order their copies start, the longest build first
SUITE_ORDER = ["tb", "router", "rob", "cdc"]


def select_name(row):
    return "mar_mutant_%s" % row["id"]


def guarded(row):
    """The row's line as a choice between its new and old text on the row's select, or None."""
    old = squeeze(row["old"])
    new = squeeze(row["new"])
    for shape, template in GUARDED_SHAPES:
        old_match = shape.match(old)
        new_match = shape.match(new)
        if not old_match or not new_match:
            continue
        if old_match.groupdict().get("target") != new_match.groupdict().get("target"):
            return None
        choice = "%s ? (%s) : (%s)" % (select_name(row), new_match.group("value"), old_match.group("value"))
        return template.format(target=old_match.groupdict().get("target"), choice=choice)
    return None


def make_copy(name, work):
    copy = os.path.join(work, name)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "obj_dir"))
    return copy


def equivalence_check(row):
    """The row's equivalence check as (tool, path), or (None, None) when it has none."""
    for tool in ("eqy", "sby"):
        check = os.path.join(ROOT, "dv", "mutants", "equivalence", "m%s.%s" % (row["id"], tool))
        if os.path.exists(check):
            return tool, check
    return None, None


def place_note(row, path, number):
    return "line %d" % number if path == row["file"] else "moved to %s:%d" % (path, number)


def plant_together(suite, rows, work):
    """Plant every row of a suite in one copy, each behind its own plusarg select.

    Returns the copy, the planted rows with their notes, the rows whose line is gone and the
    rows that need a copy of their own."""
    copy = make_copy(suite, work)
    planted = []
    gone = []
    alone = []
    edits = collections.defaultdict(dict)

    # Find every line in the untouched copy before any edit moves them
    for row in rows:
        path, number, lines = find_line(copy, row)
        if path is None:
            gone.append(row)
            continue
        text = guarded(row)
        if text is None or number in edits[path]:
            alone.append(row)
            continue
        original = lines[number - 1]
        indent = original[:len(original) - len(original.lstrip())]
        edits[path][number] = (row, indent + text + "\n", place_note(row, path, number))

    # Rewrite the lines, then declare each select after its module's port list
    for path, changes in edits.items():
        with open(os.path.join(copy, path)) as handle:
            lines = handle.readlines()
        header = None
        for index, text in enumerate(lines):
            if header is None and text.startswith("module "):
                header = -1
            elif header == -1 and text.strip().startswith(");"):
                header = index
                break
        if header is None or header < 0:
            alone.extend(row for row, _, _ in changes.values())
            continue
        declarations = []
        for number, (row, text, note) in sorted(changes.items()):
            lines[number - 1] = text
            declarations.append("  reg %s;\n" % select_name(row))
            declarations.append("  initial %s = $test$plusargs(\"MUTANT_%s\");\n" % (select_name(row), row["id"]))
            planted.append((row, note))
        lines[header + 1:header + 1] = ["\n"] + declarations
        with open(os.path.join(copy, path), "w") as handle:
            handle.writelines(lines)
    return copy, planted, gone, alone


def run_test(copy, test, plusargs, log, build=None, limit=1800, jobs=1):
    """Run a row's test in a copy and stop at the first check that fires in a test not listed
    as failing, since that decides the row. Returns the output by test, the exit status and
    whether the wall-clock limit cut the run off."""
    suite, _, tests = test.partition(" ")
    command = ["bash", "dv/%s/run.sh" % suite] + tests.split()
    listed = known_tests(SUITES.get(suite, suite))

    # Give a row's test a single job by default, since other rows and builds run beside it
    env = dict(os.environ, BUILD=build or os.path.join(copy, "build"), JOBS=str(jobs))
    extra = list(plusargs)
    if suite == "tb":
        extra.insert(0, "+STOP_ON_ERROR")
    if build:
        env["SKIP_BUILD"] = "1"
    env["TB_PLUSARGS"] = " ".join([env.get("TB_PLUSARGS", "")] + extra).strip()
    process = subprocess.Popen(command, cwd=copy, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", start_new_session=True)
    timer = threading.Timer(limit, os.killpg, (process.pid, signal.SIGKILL))
    timer.start()
    lines = []
    sections = []
    current = []
    for line in process.stdout:
        lines.append(line.rstrip("\n"))
        current.append(lines[-1])
        verdict = re.match(r"^(PASS|FAIL) ([^\s:]+)", lines[-1])
        if verdict:
            text = "\n".join(current + [read_logs(line) for line in current])
            sections.append((verdict.group(1), verdict.group(2), text))
            current = []
            if (verdict.group(1) == "FAIL" and verdict.group(2) not in listed and CHECK_FIRED.search(text) and
                    not BUILD_FAILED.search(text)):
                os.killpg(process.pid, signal.SIGTERM)
                break
    process.wait()
    timed_out = not timer.is_alive()
    timer.cancel()
    sections.append(("", "", "\n".join(current + [read_logs(line) for line in current])))
    with open(log, "w") as handle:
        handle.write("\n".join(text for state, name, text in sections))

    # A runner exits nonzero when any test fails, so count that status only when a test not
    # listed as failing failed too
    status = process.returncode
    failed = [name for state, name, text in sections if state == "FAIL"]
    if status != 0 and failed and all(name in listed for name in failed):
        status = 0
    return [section for section in sections if section[1] not in listed], status, timed_out


def judge(note, log, sections, status, timed_out):
    """A row's outcome from the output of its test, leaving out the tests listed as failing."""
    judged = "\n".join(text for state, name, text in sections)
    failed = [text for state, name, text in sections if state == "FAIL"]

    # A failure counts as a kill only when a check fired, not when the copy failed to build or ran out of time
    if timed_out:
        return "error", "%s, the test ran out of time (log in %s)" % (note, log)
    if BUILD_FAILED.search(judged):
        return "error", "%s, the copy did not build (log in %s)" % (note, log)
    if any(CHECK_FIRED.search(text) for text in failed):
        return "killed", note
    if failed:
        return "error", "%s, the test failed with no check firing (log in %s)" % (note, log)
    if status != 0:
        return "error", "%s, the test exited with status %d and no verdict (log in %s)" % (note, status, log)
    return "survived", note


def judge_clean(log, sections, status, timed_out):
    """Why a copy with no fault selected does not pass its tests, or None when it does."""
    if timed_out:
        return "ran out of time (log in %s)" % log
    if BUILD_FAILED.search("\n".join(text for state, name, text in sections)):
        return "did not build (log in %s)" % log
    failed = [name for state, name, text in sections if state == "FAIL"]
    if failed:
        return "failed %s (log in %s)" % (" ".join(failed), log)
    if not any(state == "PASS" for state, name, text in sections):
        return "gave no verdict (log in %s)" % log
    if status != 0:
        return "exited with status %d (log in %s)" % (status, log)
    return None


def run_alone(row, work):
    """Plant a row in a copy of its own, then prove it equivalent or build and run its test."""
    copy = make_copy("m%s" % row["id"], work)
    path, number, lines = find_line(copy, row)
    if path is None:
        return "line gone", "its old text is no longer in the RTL"
    note = place_note(row, path, number)
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(os.path.join(copy, path), "w") as handle:
        handle.writelines(lines)
    log = os.path.join(work, "m%s.log" % row["id"])

    # Prove a mutant equivalent where the table's row has an equivalence check, in eqy or, for a
    # miter of the RTL and a copy of the faulted module renamed with _gate, in SymbiYosys
    tool, check = equivalence_check(row)
    if tool:
        return prove(row, work, copy, path, note, log, tool, check)
    return judge(note, log, *run_test(copy, row["test"], [], log))


def suite_tests(rows):
    """The test names that cover every row of a suite; a row naming no test asks for all."""
    names = []
    for row in rows:
        suite, _, tests = row["test"].partition(" ")
        if not tests.split():
            return suite
        names += [name for name in tests.split() if name not in names]
    return " ".join([suite] + names)


def run_planted(row, note, copy, work, shared):
    """Run a planted row's test with its select set, in a build folder of its own when the suite allows."""
    log = os.path.join(work, "m%s.log" % row["id"])
    build = None
    if shared:
        folder, pattern = shared
        build = os.path.join(copy, "build-m%s" % row["id"])
        shutil.rmtree(build, ignore_errors=True)
        os.makedirs(os.path.join(build, folder))
        for built in glob.glob(os.path.join(copy, "build", folder, pattern)):
            os.symlink(built, os.path.join(build, folder, os.path.basename(built)))
    return judge(note, log, *run_test(copy, row["test"], ["+MUTANT_%s" % row["id"]], log, build))


def run_suite(suite, copy, planted, work, jobs):
    """Build a suite's copy and run its tests with no fault selected, then its rows with theirs.

    Rows run in this task one after another, or, where the suite allows, come back as tasks
    of their own."""
    log = os.path.join(work, "%s.log" % suite)
    started = time.time()
    rows = [row for row, note in planted]
    test = suite_tests(rows)
    say("mutants: %s copy with %d rows planted, running %s with no fault selected" % (suite, len(rows), test))
    problem = judge_clean(log, *run_test(copy, test, [], log, limit=7200, jobs=jobs))
    if problem:
        say("mutants: %s copy with no fault selected %s" % (suite, problem))
        return [(row["id"], "error", "%s, the copy of its suite with no fault selected %s" % (note, problem),
                 time.time() - started) for row, note in planted], []
    say("mutants: %s copy with no fault selected passed in %d s" % (suite, time.time() - started))
    shared = SHARED_BUILDS.get(suite)
    if shared:
        return [], [(row_task, row, run_planted, row, note, copy, work, shared) for row, note in planted]
    outcomes = []
    for row, note in planted:
        outcomes += row_task(row, run_planted, row, note, copy, work, None)[0]
    return outcomes, []


PRINT_LOCK = threading.Lock()


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)


def report(row, outcome, note, seconds):
    say("mutants: row %s finished: %s (%s, %d s)" % (row["id"], outcome, note, seconds))


def row_task(row, function, *arguments):
    """Decide one row, report it and return its outcome with no further tasks."""
    start = time.time()
    outcome, note = function(*arguments)
    seconds = time.time() - start
    report(row, outcome, note, seconds)
    return [(row["id"], outcome, note, seconds)], []


def read_logs(line):
    """The text of the logs a line points to, so that they count with the test that wrote it."""
    text = ""
    for logged in re.findall(r"\(log in (\S+)\)", line):
        if os.path.isfile(logged):
            with open(logged, errors="replace") as handle:
                text += handle.read()
    return text


def prove(row, work, copy, path, note, log, tool, check):
    gate = os.path.join(work, "m%s_gate" % row["id"], os.path.basename(path).replace(".v", "_gate.v"))
    os.makedirs(os.path.dirname(gate), exist_ok=True)
    with open(os.path.join(copy, path)) as handle:
        text = re.sub(r"^module (\w+)", r"module \1_gate", handle.read(), flags=re.M)
    with open(gate, "w") as handle:
        handle.write(text)
    with open(check) as handle:
        text = handle.read().replace("{root}", ROOT).replace("{copy}", copy).replace("{gate}", gate)
    config = os.path.join(work, "m%s.%s" % (row["id"], tool))
    with open(config, "w") as handle:
        handle.write(text)
    output = os.path.join(work, "m%s_%s" % (row["id"], tool))
    shutil.rmtree(output, ignore_errors=True)
    command = ["eqy", "-j", "1", "-f", config, "-d", output] if tool == "eqy" else ["sby", "-f", "-d", output, config]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "error", "%s, %s ran out of time" % (note, tool)
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "equivalent", note
    return "error", "%s, %s did not prove it (log in %s)" % (note, tool, log)


def read_known():
    """The known failures list, as reason by entry name (suite/test)."""
    entries = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.strip().partition(" ")
                entries[name] = reason
    return entries


def known_tests(suite):
    """Names of the suite's tests listed as failing without any fault."""
    return {name.split("/", 1)[1] for name in read_known() if name.startswith(suite + "/")}


def run(arguments):
    enabled = set()
    if os.path.exists(ENABLED):
        enabled = {line.split()[0] for line in open(ENABLED) if line.strip() and not line.startswith("#")}
    waived = {}
    if os.path.exists(WAIVERS):
        for line in open(WAIVERS):
            if line.strip() and not line.startswith("#"):
                number, _, reason = line.strip().partition(" ")
                waived[number] = reason
    if len(waived) > 2:
        print("mutants: more than two waivers in %s" % WAIVERS)
        return 1
    known = {name.split("-")[-1]: reason for name, reason in read_known().items()
             if name.startswith("mutants/mutant-")}
    rows = [row for row in read_table() if row["unit"] in enabled]
    if arguments.rows:
        rows = [row for row in rows if row["id"] in arguments.rows]
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    jobs = max(1, int(os.environ.get("JOBS", "2")))
    print("mutants: running %d rows, %d tasks at a time" % (len(rows), jobs), flush=True)
    started = time.time()

    # Group the rows that run a test by suite, and plant each group in one copy
    outcomes = {}
    tasks = []
    alone = []
    suites = collections.OrderedDict()
    for row in rows:
        if arguments.apart or equivalence_check(row)[0]:
            alone.append(row)
        else:
            suites.setdefault(row["test"].partition(" ")[0], []).append(row)
    order = sorted(suites, key=lambda suite: SUITE_ORDER.index(suite) if suite in SUITE_ORDER else len(SUITE_ORDER))
    for suite in order:
        members = suites[suite]
        copy, planted, gone, apart = plant_together(suite, members, work)
        for row in gone:
            outcomes[row["id"]] = ("line gone", "its old text is no longer in the RTL", 0)
            report(row, "line gone", "its old text is no longer in the RTL", 0)
        for row in apart:
            say("mutants: row %s cannot sit behind a select, so it gets a copy of its own" % row["id"])
        alone += apart
        if planted:
            tasks.append((run_suite, suite, copy, planted, work, jobs))
    tasks += [(row_task, row, run_alone, row, work) for row in alone]

    # Run the tasks, adding the rows that a suite's clean run hands back
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(*task) for task in tasks}
        while pending:
            done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                finished, more = future.result()
                for number, outcome, note, seconds in finished:
                    outcomes[number] = (outcome, note, seconds)
                pending |= {pool.submit(*task) for task in more}

    # Tally in table order
    counts = collections.Counter()
    for row in rows:
        outcome, note, seconds = outcomes[row["id"]]
        if outcome == "survived" and row["id"] in waived:
            outcome = "waived"
        elif outcome == "survived" and row["id"] in known:
            outcome = "known"
        counts[outcome] += 1
        if outcome == "killed":
            print("PASS mutant-%s: killed by %s" % (row["id"], row["test"]))
        elif outcome == "equivalent":
            print("PASS mutant-%s: proved equivalent" % row["id"])
        elif outcome == "waived":
            print("PASS mutant-%s: survived %s, waived: %s" % (row["id"], row["test"], waived[row["id"]]))
        elif outcome == "known":
            print("KNOWN mutant-%s: survived %s, a known failure: %s" % (row["id"], row["test"], known[row["id"]]))
        elif outcome == "survived":
            print("FAIL mutant-%s: survived %s" % (row["id"], row["test"]))
        elif outcome == "line gone":
            print("FAIL mutant-%s: line gone, %s %s; take the row out of the table" % (row["id"], row["file"], note))
        else:
            print("FAIL mutant-%s: error, %s" % (row["id"], note))
    print("mutants: %d rows of units %s in %d s" % (len(rows), " ".join(sorted(enabled)) or "(none)",
                                                    time.time() - started))
    print("mutants: " + ", ".join("%d %s" % (counts[state], state) for state in
                                  ("killed", "equivalent", "waived", "known", "survived", "line gone", "error")))
    good = counts["killed"] + counts["waived"] + counts["equivalent"]
    print("%d passed, %d failed" % (good, len(rows) - good - counts["known"]))
    return 0 if rows and good + counts["known"] == len(rows) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", default="marostica")
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--apart", action="store_true",
                            help="plant every row in a copy of its own instead of behind selects")
    run_parser.add_argument("rows", nargs="*", help="row ids to run, all enabled rows by default")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
