#!/usr/bin/env python3
"""Draws one-line RTL faults into a table and runs each on a copy of the tree."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
UNITS = os.path.join(ROOT, "dv/mutants/units.tsv")
WAIVERS = os.path.join(ROOT, "dv/mutants/waivers.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
SEED_TEXT = "oakham-nvme mutant draw"

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" >= ", " > "),
    (" > ", " >= "),
    ("+ 1'b1", "- 1'b1"),
    ("- 1'b1", "+ 1'b1"),
    ("1'b1;", "1'b0;"),
    ("1'b0;", "1'b1;"),
    ("(!", "("),
    ("~", ""),
]
CONTROL_WORDS = re.compile(r"valid|ready|state|_q\b|count|full|empty|enable|pending|busy|done|grant|fire")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|typedef|end|begin|else\b|case|default|always|assign\s+\w+\s*=\s*'0)")


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            fields = raw.rstrip("\n").split("\t")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_units():
    units = {}
    with open(UNITS) as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            unit, files, suite, share, enabled = raw.rstrip("\n").split("\t")
            units[unit] = {"files": files.split(","), "suite": suite,
                           "share": int(share), "enabled": enabled == "yes"}
    return units


def shuf(items):
    """Orders items with shuf and a fixed random source, so a draw can be repeated."""
    source = os.path.join("/tmp", "okn_mutant_seed")
    with open(source, "wb") as handle:
        handle.write((SEED_TEXT * 4096).encode())
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def candidates(path):
    found = []
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            if SKIP.match(text) or "assert" in text or "rst_n" in text or re.search(r"\bfor\s*\(", text):
                continue
            for old, new in OPERATORS:
                if old in text:
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    found.append((path, number, kind, old, new))
                    break
    return found


def draw(args):
    rows = read_table()
    units = read_units()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for unit, info in units.items():
        if args.units and unit not in args.units.split(","):
            continue
        have = sum(1 for row in rows if row["unit"] == unit)
        want = info["share"] - have
        if want <= 0:
            continue
        pool = []
        for path in info["files"]:
            pool.extend(candidates(path))
        keyed = {f"{p}:{n}": (p, n, k, o, w) for p, n, k, o, w in pool if (p, str(n)) not in taken}
        order = shuf(sorted(keyed))
        control = [keyed[key] for key in order if keyed[key][2] == "control"]
        data = [keyed[key] for key in order if keyed[key][2] == "data"]
        picks = control[: (want + 1) // 2] + data[: want // 2]
        picks += [item for item in control + data if item not in picks][: want - len(picks)]
        for path, number, kind, old, new in picks:
            with open(os.path.join(ROOT, path)) as handle:
                line_text = handle.readlines()[number - 1].rstrip("\n")
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                         "kind": kind, "old": line_text.strip(),
                         "new": line_text.strip().replace(old, new, 1), "test": info["suite"]})
            next_id += 1
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is one fault applied to a copy of the tree, never to the product.\n")
        handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(rows)} rows in the table")


def known_entries():
    """Failures of the product listed in dv/known_issues.txt, as (test, seed, text)."""
    entries = []
    path = os.path.join(ROOT, "dv/known_issues.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                fields = raw.rstrip("\n").split("\t")
                if raw.startswith("#") or len(fields) < 3 or not fields[2]:
                    continue
                entries.append(tuple(fields[:3]))
    return entries


def suite_seed(suite):
    with open(os.path.join(ROOT, f"dv/unit/{suite}/run.mk")) as handle:
        found = re.search(r"^SEED \?= *(\S+)", handle.read(), re.MULTILINE)
    return found.group(1) if found else "-"


def listed(line, seed, entries):
    """A TEST FAIL or TEST ERROR line that an entry of its test and seed covers, as in the runner."""
    found = re.match(r"TEST (FAIL|ERROR) ([^:\s]+)(?: seed (\d+))?:", line)
    if not found:
        return False
    test, seed = found.group(2), found.group(3) or seed
    return any(test == name and seed == known_seed and text in line
               for name, known_seed, text in entries)


def run_one(row, build):
    work = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in ("rtl", "dv", "scripts", "Makefile"):
        source = os.path.join(ROOT, part)
        target = os.path.join(work, part)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        elif os.path.exists(source):
            shutil.copy(source, target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row["id"], "GONE", "line no longer matches the table"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    # The test column names a unit suite, or one make target of it as suite/target.
    suite, _, target = row["test"].partition("/")
    # The suite is stopped at its first failure line that is not a listed one, since that kills
    # the mutant. A listed failure kills it too when any of its error lines differs from the list.
    entries = known_entries()
    seed = suite_seed(suite)
    output = []
    killed_early = False
    process = subprocess.Popen(["make", "--no-print-directory", "-f", f"dv/unit/{suite}/run.mk",
                                f"BUILD={os.path.join(work, 'build')}", target or "run"],
                               cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    timed_out = threading.Event()

    def stop_on_time():
        timed_out.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(900, stop_on_time)
    timer.start()
    for text in process.stdout:
        output.append(text)
        verdict = re.match(r"TEST (FAIL|ERROR) ", text)
        if (verdict and not listed(text, seed, entries)) or (not verdict and "Assertion failed" in text):
            killed_early = True
            os.killpg(process.pid, signal.SIGKILL)
            break
    process.wait()
    timer.cancel()
    output = "".join(output)
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(output)
    if timed_out.is_set() and not killed_early:
        return row["id"], "SURVIVED", "wall-clock time-out (not a kill)"
    lines = output.splitlines()
    if any(re.match(r"TEST (FAIL|ERROR) ", line) and not listed(line, seed, entries) for line in lines):
        return row["id"], "KILLED", "a test failed other than as listed"
    if any("Assertion failed" in line and not re.match(r"TEST (FAIL|ERROR) ", line) for line in lines) \
            or "%Fatal" in output:
        return row["id"], "KILLED", "an assertion fired"
    if "TEST PASS" not in output:
        return row["id"], "NOBUILD", "did not build or ran no test"
    return row["id"], "SURVIVED", "every test passed"


def prove_or_run(row, build):
    """A row with an eqy script is proved first, because a proved mutant cannot be killed."""
    mutant = row["id"]
    if os.path.exists(os.path.join(ROOT, "dv/mutants/eqy", mutant + ".eqy")):
        proof = subprocess.run(["bash", os.path.join(ROOT, "dv/mutants/eqy/run_eqy.sh"), mutant],
                               cwd=ROOT, capture_output=True, text=True)
        if f"EQY PASS {mutant}" in proof.stdout:
            return mutant, "EQUIVALENT", "proved equivalent by eqy"
        mutant, verdict, reason = run_one(row, build)
        if verdict == "SURVIVED":
            reason += ", and eqy did not prove it equivalent"
        return mutant, verdict, reason
    return run_one(row, build)


def run(args):
    build = os.environ.get("BUILD", os.path.join(ROOT, "build"))
    rows = read_table()
    units = read_units()
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for raw in handle:
                if raw.strip() and not raw.startswith("#"):
                    mutant, reason = raw.rstrip("\n").split("\t", 1)
                    waived[mutant] = reason
    active = [row for row in rows if units.get(row["unit"], {}).get("enabled")]
    if args.only:
        active = [row for row in active if row["id"] in args.only.split(",")]
    if not rows:
        print("MUTANT FAIL the table is empty")
        print("0 passed, 1 failed")
        return 1
    skipped = len(rows) - len(active)
    passed = failed = 0
    # Proofs go first, as they are the longest jobs.
    def proved_first(row):
        return not os.path.exists(os.path.join(ROOT, "dv/mutants/eqy", row["id"] + ".eqy"))
    active.sort(key=proved_first)
    with ThreadPoolExecutor(max_workers=int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))) as pool:
        for mutant, verdict, reason in pool.map(lambda row: prove_or_run(row, build), active):
            if verdict in ("KILLED", "EQUIVALENT"):
                passed += 1
            elif verdict == "SURVIVED" and mutant in waived:
                passed += 1
                verdict = "WAIVED"
                reason = waived[mutant]
            else:
                failed += 1
            print(f"MUTANT {verdict} {mutant}: {reason}")
    if not args.only:
        print(f"mutants: {skipped} rows of units not yet in CI were not run")
    print(f"mutants: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--ci", action="store_true", help="run as part of CI")
    parser.add_argument("--units", default="", help="draw only for these units (comma separated)")
    parser.add_argument("--only", default="", help="run only these mutant ids (comma separated)")
    args = parser.parse_args()
    if args.action == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
