#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies)."""
import argparse
import csv
import os
import queue
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"\+ 1'b1|\+ 1\b", "- 1'b1"),
    ("drop-not", r"!(?=[a-z_(])", ""),
]

CONTROL = re.compile(r"valid|ready|busy|credit|count|state|grant|pend|done|sent|head|chain|full|empty|take|req\b|_q\b")
SKIP = re.compile(r"^\s*(//|`|\.|input|output|localparam|parameter|typedef|import|module|endmodule|logic\b)")

# the test that must kill a mutant of each unit
UNIT_TEST = {
    "shn_ingress": "small unit ingress 1",
    "shn_slice_hash": "small unit ingress 1",
    "shn_hazard": "small unit hazard 1",
    "shn_hazard_stream": "small unit hazard 1",
    "shn_sf_evict": "small unit sf_evict 1",
    "shn_sf_maint": "small unit sf_pipe 1",
    "shn_atomic": "small unit atomic 1",
    "shn_atomic_alu": "small unit atomic 1",
    "shn_maint": "small unit maint 1",
    "shn_maint_ctrl": "small unit maint 1",
}
SF_TEST = "small unit sf_pipe 1"
TOP_TEST = "small top random_mix 3"


def test_for(path):
    name = os.path.basename(path)[:-3]
    if name in UNIT_TEST:
        return UNIT_TEST[name]
    if name.startswith("shn_sf_") or name.startswith("shn_secded"):
        return SF_TEST
    return TOP_TEST


def mutate(text):
    for op, pattern, repl in OPERATORS:
        if re.search(pattern, text):
            return op, re.sub(pattern, repl, text, count=1)
    return None, None


def candidates(units=()):
    rows = []
    for name in sorted(os.listdir("rtl/core")):
        if units and not any(name.startswith(unit) for unit in units):
            continue
        path = os.path.join("rtl/core", name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                line = text.rstrip("\n")
                if SKIP.search(line) or "SHN_ASSERT" in line or "|->" in line or \
                        "|=>" in line or "rst_ni" in line:
                    continue
                op, new = mutate(line)
                if op:
                    kind = "control" if CONTROL.search(line) else "other"
                    rows.append((path, number, kind, op, line, new))
    return rows


def shuffled(lines, seed):
    """Order lines with shuf on a fixed random source."""
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1048576"],
                            capture_output=True, check=True).stdout
    with open("/tmp/shn_mutant_seed", "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "--random-source=/tmp/shn_mutant_seed"],
                            input="\n".join(lines), capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(count, seed, units=()):
    existing = read_table()
    taken = {(row["file"], int(row["line"])) for row in existing}
    pool = candidates(units)
    keys = [f"{path}:{number}" for path, number, *_ in pool]
    order = shuffled(keys, seed)
    by_key = {f"{entry[0]}:{entry[1]}": entry for entry in pool}
    want = {"control": count // 2, "other": count - count // 2}
    rows = list(existing)
    next_id = len(existing) + 1
    for key in order:
        path, number, kind, op, old, new = by_key[key]
        if (path, number) in taken or want[kind] == 0:
            continue
        want[kind] -= 1
        rows.append({"id": f"M{next_id:02d}", "file": path, "line": number, "class": kind,
                     "operator": op, "old": old.strip(), "new": new.strip(),
                     "test": test_for(path)})
        next_id += 1
    write_table(rows)
    print(f"mutants: {len(rows) - len(existing)} drawn, {len(rows)} in {TABLE}")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# One-line RTL faults planted on purpose to test the tests. Each is applied\n")
        handle.write("# to a copy of the repository by scripts/mutants.py, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def split_tests(field):
    return [test.strip() for test in field.split(";") if test.strip()]


def read_list(path):
    if not path:
        return []
    with open(path) as handle:
        return [" ".join(line.split("#")[0].split()) for line in handle
                if len(line.split("#")[0].split()) == 4]


def binary_for(test):
    build, kind, name, _ = test.split()
    return f"unit_{name}_{build}/Vtb" if kind == "unit" else f"top_{build}/Vtb"


def copy_tree(work, source="."):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "scripts", "Makefile"]:
        if os.path.isdir(os.path.join(source, item)):
            shutil.copytree(os.path.join(source, item), os.path.join(work, item))
        else:
            shutil.copy(os.path.join(source, item), work)


def apply(row, work):
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()

    # Follow the drawn line when edits above it have moved it
    number = int(row["line"])
    places = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return False
    number = min(places, key=lambda place: abs(place - number))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def build(work, binary, env):
    """Build one testbench of a copy; False on a compile error or time-out."""
    build_name = binary.split("/")[0].rsplit("_", 1)[1]
    os.makedirs(os.path.join(work, "build"), exist_ok=True)
    try:
        result = subprocess.run(["make", "--no-print-directory", f"BUILD={build_name}", "OUT=build",
                                 f"VJOBS={SETTINGS['vjobs']}", f"build/{binary}"], cwd=work, env=env,
                                capture_output=True, text=True, timeout=SETTINGS["build_timeout"])
    except subprocess.TimeoutExpired:
        return False
    if result.returncode != 0:
        with open(work + ".build.log", "w") as handle:
            handle.write(result.stdout + result.stderr)
    return result.returncode == 0 and os.path.exists(os.path.join(work, "build", binary))


def run_test(work, test, env):
    """Run one test of a copy: pass, fail or timeout."""
    build_name, kind, name, seed = test.split()
    args = [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if kind == "top":
        args = [f"+TEST={name}", f"+SEED={seed}"] + args
    try:
        result = subprocess.run([os.path.join("build", binary_for(test))] + args, cwd=work,
                                env=env, capture_output=True, text=True,
                                timeout=SETTINGS["test_timeout"])
    except subprocess.TimeoutExpired:
        return "timeout"
    text = result.stdout + result.stderr
    failed = re.search(r"^%Error|Assertion failed|assertion .* failed", text, re.M)
    if "TEST PASSED" in text and not failed and result.returncode == 0:
        return "pass"
    return "fail"


def run_tests(work, tests, env):
    """Run tests in order until one fails; return the verdict and the deciding test."""
    built = {}
    timed_out = None
    for test in tests:
        binary = binary_for(test)
        if binary not in built:
            built[binary] = build(work, binary, env)
        if not built[binary]:
            return "not built", test
        outcome = run_test(work, test, env)
        if outcome == "fail":
            return "killed", test
        if outcome == "timeout" and timed_out is None:
            timed_out = test
    if timed_out:
        return "timed out", timed_out
    return "survived", ""


def compile_env(work_root):
    env = dict(os.environ, OUT="build", TMPDIR="/tmp")
    if shutil.which("ccache"):
        # Cache objects across copies; the copies differ in one source line only
        cache = os.environ.get("CCACHE_DIR", os.path.join(work_root, "ccache"))
        env.update(OBJCACHE="ccache", CCACHE_DIR=cache,
                   CCACHE_BASEDIR=work_root, CCACHE_NOHASHDIR="true", CCACHE_MAXSIZE="20G")
    return env


def run_one(row, out, slots):
    slot = slots.get()
    work = os.path.join(out, slot)
    start = time.time()
    try:
        copy_tree(work, os.path.join(out, "source"))
        if row is None:
            verdict, test = run_tests(work, SETTINGS["smoke"], compile_env(out))
        elif not apply(row, work):
            verdict, test = "line gone", ""
        else:
            tests = split_tests(row["test"])
            tests += [test for test in SETTINGS["smoke"] if test not in tests]
            verdict, test = run_tests(work, tests, compile_env(out))
    finally:
        shutil.rmtree(work, ignore_errors=True)
        slots.put(slot)
    return row, verdict, test, time.time() - start


KNOWN = "dv/mutants/known_survivors.list"
EQUIVALENT = "dv/mutants/equivalent.list"
SETTINGS = {"vjobs": 1, "smoke": [], "build_timeout": 3600, "test_timeout": 900}


def listed(path):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}


def known_survivors():
    """Mutants that survive today, each listed with its reason in the README."""
    return listed(KNOWN)


def run(args):
    table = read_table()
    rows = [row for row in table
            if (not args.units or any(os.path.basename(row["file"]).startswith(u) for u in args.units))
            and (not args.only or row["id"] in args.only)]
    known = known_survivors()
    equivalent = listed(EQUIVALENT)
    cores = os.cpu_count() or 2
    SETTINGS["vjobs"] = args.vjobs or max(1, cores // args.jobs)
    SETTINGS["smoke"] = read_list(args.smoke)
    SETTINGS["test_timeout"] = args.test_timeout
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    # Take every copy from one snapshot, so that edits during the run do not leak in
    copy_tree(os.path.join(out, "source"))

    slots = queue.Queue()
    for number in range(args.jobs):
        slots.put(f"slot{number}")
    start = time.time()
    print(f"mutants: running {len(rows)} of {len(table)}, {args.jobs} at a time, "
          f"{SETTINGS['vjobs']} compile jobs each, {cores} cores", flush=True)

    # Check the unmutated design against the smoke list first
    if SETTINGS["smoke"]:
        _, verdict, test, seconds = run_one(None, out, slots)
        outcome = "passed" if verdict == "survived" else f"{verdict} {test}"
        print(f"mutants: smoke list on the unmutated design {outcome} ({seconds:.0f} s)", flush=True)
        if verdict != "survived":
            print("mutants: the smoke list must pass on the unmutated design")
            return 1

    killed = survived = waived = proved = 0
    with open(os.path.join(out, "results.tsv"), "w") as results, \
            ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results.write("id\tverdict\ttest\tseconds\n")
        for row, verdict, test, seconds in pool.map(lambda r: run_one(r, out, slots), rows):
            if verdict == "survived" and row["id"] in equivalent:
                verdict = "survived, proved equivalent (make mutants-equiv)"
                proved += 1
            elif verdict == "survived" and row["id"] in known:
                verdict = "survived (known issue, see README)"
                waived += 1
            elif verdict != "killed":
                survived += 1
            killed += verdict == "killed"
            results.write(f"{row['id']}\t{verdict}\t{test}\t{seconds:.0f}\n")
            results.flush()
            by = f" by {test}" if test else ""
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} -> "
                  f"{verdict}{by} ({seconds:.0f} s)", flush=True)

    minutes = (time.time() - start) / 60
    print(f"mutants: {len(rows)} mutants in {minutes:.1f} minutes with {args.jobs} at a time "
          f"on {cores} cores")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {waived} known survivors, "
          f"{survived} not killed")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, default=1)
    d.add_argument("--units", nargs="*", default=[])
    r = sub.add_parser("run")
    r.add_argument("--units", nargs="*", default=[])
    r.add_argument("--only", nargs="*", default=[])
    r.add_argument("--smoke", default="")
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--vjobs", type=int, default=0)
    r.add_argument("--test-timeout", type=int, default=900)
    r.add_argument("--out", default="build/mutants")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args.count, args.seed, args.units)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
