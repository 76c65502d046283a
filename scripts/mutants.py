#!/usr/bin/env python3
"""Planted test bugs: draw one-line RTL faults into a table, or run the table."""

import argparse
import collections
import concurrent.futures
import csv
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


def run_one(row, work):
    copy = os.path.join(work, "m%s" % row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "obj_dir"))
    path, number, lines = find_line(copy, row)
    if path is None:
        return "line gone", "its old text is no longer in the RTL"
    note = "line %d" % number if path == row["file"] else "moved to %s:%d" % (path, number)
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(os.path.join(copy, path), "w") as handle:
        handle.writelines(lines)
    log = os.path.join(work, "m%s.log" % row["id"])

    # Prove a mutant equivalent where the table's row has an equivalence check, in eqy or, for a
    # miter of the RTL and a copy of the faulted module renamed with _gate, in SymbiYosys
    for tool in ("eqy", "sby"):
        check = os.path.join(ROOT, "dv", "mutants", "equivalence", "m%s.%s" % (row["id"], tool))
        if os.path.exists(check):
            return prove(row, work, copy, path, note, log, tool, check)

    suite, _, tests = row["test"].partition(" ")
    command = ["bash", "dv/%s/run.sh" % suite] + tests.split()
    listed = known_tests(SUITES.get(suite, suite))

    # Run the test, each mutant on a single job since the mutants already run side by side, and
    # stop at the first check that fires in a test not listed as failing, since that decides the row
    env = dict(os.environ, BUILD=os.path.join(copy, "build"), JOBS="1")
    if suite == "tb":
        env["TB_PLUSARGS"] = (env.get("TB_PLUSARGS", "") + " +STOP_ON_ERROR").strip()
    process = subprocess.Popen(command, cwd=copy, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", start_new_session=True)
    timer = threading.Timer(1800, os.killpg, (process.pid, signal.SIGKILL))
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
    if not timer.is_alive():
        return "error", "%s, the test ran out of time" % note
    timer.cancel()
    sections.append(("", "", "\n".join(current + [read_logs(line) for line in current])))
    with open(log, "w") as handle:
        handle.write("\n".join(text for state, name, text in sections))

    # Judge each test on its own output, leaving out the tests listed as failing without any fault
    judged = "\n".join(text for state, name, text in sections if name not in listed)
    failed = [text for state, name, text in sections if state == "FAIL" and name not in listed]

    # A failure counts as a kill only when a check fired, not when the copy failed to build or ran out of time
    if BUILD_FAILED.search(judged):
        return "error", "%s, the copy did not build (log in %s)" % (note, log)
    if any(CHECK_FIRED.search(text) for text in failed):
        return "killed", note
    if failed:
        return "error", "%s, the test failed with no check firing (log in %s)" % (note, log)
    if process.returncode != 0 and not any(state == "FAIL" for state, name, text in sections):
        return "error", "%s, the test exited with status %d and no verdict (log in %s)" % (note, process.returncode, log)
    return "survived", note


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
    print("mutants: running %d rows, %d at a time" % (len(rows), jobs), flush=True)

    # Report each row as it finishes
    outcomes = {}
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(timed, run_one, row, work): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, note, seconds = future.result()
            outcomes[row["id"]] = (outcome, note, seconds)
            print("mutants: row %s finished: %s (%s, %d s)" % (row["id"], outcome, note, seconds), flush=True)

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


def timed(function, *arguments):
    start = time.time()
    outcome, note = function(*arguments)
    return outcome, note, time.time() - start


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
    run_parser.add_argument("rows", nargs="*", help="row ids to run, all enabled rows by default")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
