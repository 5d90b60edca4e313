#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies)."""
import argparse
import csv
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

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
    "shn_snoop": "small unit snoop 1",
    "shn_rsp_rx": "small unit rsp_rx 1",
    "shn_egress": "small unit egress 1",
    "shn_axi_master": "small unit axi_master 1",
    "shn_axi_wbb": "small unit axi_master 1",
    "shn_databuf": "small unit databuf 1",
    "shn_tracker": "small unit tracker_table 1",
    "shn_tracker_arb": "small unit tracker_table 1",
    "shn_tracker_fields": "small unit tracker_table 1",
    "shn_tracker_rr": "small unit tracker_table 1",
    "shn_tracker_table": "small unit tracker_table 1",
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


def changed_lines(path, since):
    """Line numbers of a file that differ from a git revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def candidates(units=(), since=None):
    rows = []
    for name in sorted(os.listdir("rtl/core")):
        if units and not any(name.startswith(unit) for unit in units):
            continue
        path = os.path.join("rtl/core", name)
        wanted = changed_lines(path, since) if since else None
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                line = text.rstrip("\n")
                if wanted is not None and number not in wanted:
                    continue
                # Signals named unused_ only feed lint, so no test can see them.
                if SKIP.search(line) or "SHN_ASSERT" in line or "|->" in line or \
                        "|=>" in line or "rst_ni" in line or "unused_" in line:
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


def draw(count, seed, units=(), since=None):
    existing = read_table()
    taken = {(row["file"], int(row["line"])) for row in existing}
    pool = candidates(units, since)
    keys = [f"{path}:{number}" for path, number, *_ in pool]
    order = shuffled(keys, seed)
    by_key = {f"{entry[0]}:{entry[1]}": entry for entry in pool}
    want = {"control": count // 2, "other": count - count // 2}
    rows = list(existing)
    # Number after the highest row, because rows that left the table keep their IDs
    next_id = max([int(row["id"][1:]) for row in existing], default=0) + 1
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


def listed(path):
    if not os.path.exists(path):
        return set()
    # Take the first field, because the equivalence list adds the proof's build
    with open(path) as handle:
        return {line.split("#")[0].split()[0] for line in handle if line.split("#")[0].strip()}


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


KNOWN = "dv/mutants/known_survivors.list"
EQUIVALENT = "dv/mutants/equivalent.list"
GIB = 2 ** 30

# Keep Verilator's C++ files apart and leave out its data-flow optimizer, so
# that a mutant changes few of them. Grouped files put the mutated module in
# one compile with most of the design, and the optimizer numbers its
# temporaries across the whole model, so one more of them changes every file.
SPLIT_FLAGS = "--output-groups 0 -fno-dfg"

# Memory held for one build with one compile job, and for each further job.
# The top testbench peaks at 2.7 GiB with two jobs and an empty cache, and
# the filter pipeline's unit testbench at 1.1 GiB with one.
BUILD_MEMORY = {"top": 2.5 * GIB, "unit": 1.5 * GIB}
JOB_MEMORY = 0.5 * GIB
SPARE_MEMORY = 3 * GIB

SETTINGS = {"vjobs": 1, "smoke": [], "build_timeout": 3600, "test_timeout": 900}


def available_memory():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) * 1024
    return 0


def build_memory(binary, vjobs):
    kind = "top" if binary.startswith("top_") else "unit"
    return BUILD_MEMORY[kind] + JOB_MEMORY * (vjobs - 1)


class MemoryBudget:
    """Hold back builds while their memory would not fit."""

    def __init__(self, total):
        self.total = total
        self.free = total
        self.ready = threading.Condition()

    def take(self, amount):
        amount = min(amount, self.total)
        with self.ready:
            self.ready.wait_for(lambda: self.free >= amount)
            self.free -= amount
        return amount

    def give(self, amount):
        with self.ready:
            self.free += amount
            self.ready.notify_all()


BUDGET = MemoryBudget(0)


def group_memory(group):
    """Resident memory of every process in a process group."""
    total = 0
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            with open(f"/proc/{name}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            if int(fields[2]) == group:
                with open(f"/proc/{name}/statm") as handle:
                    total += int(handle.read().split()[1]) * os.sysconf("SC_PAGE_SIZE")
        except (OSError, IndexError, ValueError):
            continue
    return total


def run_limited(command, cwd, env, limit, peak=None):
    """Run a command in its own process group: the exit code (None on a time-out) and output.

    When peak is a list, its first item becomes the group's peak resident memory.
    """
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    finished = threading.Event()

    # Sample the group's memory while it runs
    def sample():
        while not finished.wait(0.5):
            peak[0] = max(peak[0], group_memory(process.pid))
    sampler = None
    if peak is not None:
        peak[:] = [0]
        sampler = threading.Thread(target=sample, daemon=True)
        sampler.start()

    try:
        text, _ = process.communicate(timeout=limit)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        text, _ = process.communicate()
        code = None
    finished.set()
    if sampler:
        sampler.join()
    return code, text


BUILDS = []
BUILDS_LOCK = threading.Lock()


def record_build(*entry):
    with BUILDS_LOCK:
        BUILDS.append(entry)


def build_summary(out):
    """Write every build to builds.tsv and return a line per testbench kind and role."""
    with open(os.path.join(out, "builds.tsv"), "w") as handle:
        handle.write("role\ttestbench\tcompile jobs\tseconds\tpeak GiB\texit\n")
        for role, binary, vjobs, seconds, peak, code in BUILDS:
            handle.write(f"{role}\t{binary}\t{vjobs}\t{seconds:.0f}\t{peak / GIB:.2f}\t{code}\n")
    lines = []
    for role in ["unmutated", "mutant"]:
        for kind in ["top", "unit"]:
            chosen = [entry for entry in BUILDS if entry[0] == role and entry[1].startswith(kind + "_")]
            if not chosen:
                continue
            times = sorted(entry[3] for entry in chosen)
            lines.append(f"{len(chosen)} {role} {kind}-level builds, median {times[len(times) // 2]:.0f} s, "
                         f"longest {times[-1]:.0f} s, peak {max(entry[4] for entry in chosen) / GIB:.2f} GiB")
    return lines


def build(work, binary, env, vjobs, log):
    """Build one testbench of a copy: built, error, killed or timeout."""
    build_name = binary.split("/")[0].rsplit("_", 1)[1]
    os.makedirs(os.path.join(work, "build"), exist_ok=True)
    command = ["make", "--no-print-directory", f"BUILD={build_name}", "OUT=build",
               f"VJOBS={vjobs}", f"SIM_EXTRA_FLAGS={SPLIT_FLAGS}", f"build/{binary}"]
    outcome = "error"
    for attempt in (1, 2):
        # Retry a build killed for memory once, alone on the machine
        need = build_memory(binary, vjobs) if attempt == 1 else BUDGET.total
        held = BUDGET.take(need)
        peak = []
        start = time.time()
        try:
            code, text = run_limited(command, work, env, SETTINGS["build_timeout"], peak)
        finally:
            BUDGET.give(held)
        role = "unmutated" if os.path.basename(work) == "baseline" else "mutant"
        record_build(role, binary, vjobs, time.time() - start, peak[0], code)
        build_log = os.path.join(work, "build", binary.split("/")[0] + ".build.log")
        if os.path.exists(build_log):
            with open(build_log) as handle:
                text += handle.read()
        with open(log, "a") as handle:
            handle.write(f"== build {binary}, attempt {attempt}, exit {code}\n{text}\n")
        if code is None:
            return "timeout"
        if code == 0 and os.path.exists(os.path.join(work, "build", binary)):
            return "built"
        outcome = "killed" if re.search(r"Killed signal|\bKilled\b|signal 9", text) else "error"
        if outcome != "killed":
            return outcome
    return outcome


FAILURE = re.compile(r"^%(Error|Fatal).*|.*Assertion failed.*|.*assertion .* failed.*|.*ERROR:.*|"
                     r"^TEST FAILED.*", re.M)


def run_test(work, test, env, log):
    """Run one test of a copy: pass, fail, crash or timeout, and the line that decided it."""
    build_name, kind, name, seed = test.split()
    args = [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if kind == "top":
        args = [f"+TEST={name}", f"+SEED={seed}"] + args
    code, text = run_limited([os.path.join("build", binary_for(test))] + args, work, env,
                             SETTINGS["test_timeout"])
    with open(log, "a") as handle:
        handle.write(f"== test {test}, exit {code}\n{text}\n")
    if code is None:
        return "timeout", f"still running after {SETTINGS['test_timeout']} s"
    failure = FAILURE.search(text)
    if failure:
        return "fail", failure.group(0).strip().replace("\t", " ")[:160]
    if code < 0:
        return "crash", f"ended by signal {-code}"
    if code != 0 or "TEST PASSED" not in text:
        return "fail", f"exit {code} without TEST PASSED"
    return "pass", ""


def run_tests(work, tests, env, log, baseline):
    """Run tests in order until one fails: the verdict, the deciding test and its line."""
    built = {}
    for test in tests:
        binary = binary_for(test)

        # Judge a test only once it passes on the unmutated design
        outcome, line = baseline.result(test)
        if outcome != "pass":
            return "baseline fails", test, line

        if binary not in built:
            built[binary] = build(work, binary, env, SETTINGS["vjobs"], log)
        if built[binary] != "built":
            reason = {"error": "build error", "killed": "build killed twice",
                      "timeout": "build time-out"}[built[binary]]
            return "not built", test, reason
        outcome, line = run_test(work, test, env, log)
        if outcome == "fail":
            return "killed", test, line
        if outcome == "timeout":
            return "timed out", test, line
        if outcome == "crash":
            return "crashed", test, line
    return "survived", "", ""


def compile_env(out):
    env = dict(os.environ, OUT="build", TMPDIR="/tmp")
    if shutil.which("ccache"):
        # Every copy sits at the same depth below the base directory, so an
        # object that the mutant does not touch hits in the cache. Generated
        # headers are written before the compile starts, so their times are
        # left out of the hash.
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.environ.get("CCACHE_DIR", os.path.join(out, "ccache")),
                   CCACHE_BASEDIR=out, CCACHE_NOHASHDIR="true", CCACHE_MAXSIZE="20G",
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def tests_for(row):
    tests = split_tests(row["test"])
    if any(test.split()[1] == "top" for test in tests):
        tests += [test for test in SETTINGS["smoke"] if test not in tests]
    return tests


def kind_of(row):
    return "top" if any(test.split()[1] == "top" for test in split_tests(row["test"])) else "unit"


def run_one(row, out, slots, baseline):
    slot = slots.get()
    work = os.path.join(out, slot)
    log = os.path.join(out, "logs", f"{row['id']}.log")
    start = time.time()
    try:
        if os.path.exists(log):
            os.remove(log)
        copy_tree(work, os.path.join(out, "source"))
        if not apply(row, work):
            verdict, test, line = "line gone", "", ""
        else:
            verdict, test, line = run_tests(work, tests_for(row), compile_env(out), log, baseline)
    finally:
        shutil.rmtree(work, ignore_errors=True)
        slots.put(slot)
    return row, verdict, test, line, time.time() - start


class Baseline:
    """Build and run each test on the unmutated design once, when a row first needs it."""

    def __init__(self, out, cores):
        self.work = os.path.join(out, "baseline")
        self.log = os.path.join(out, "logs", "baseline.log")
        self.env = compile_env(out)
        self.cores = cores
        self.guard = threading.Lock()
        self.locks = {}
        self.binaries = {}
        self.tests = {}
        copy_tree(self.work, os.path.join(out, "source"))
        if os.path.exists(self.log):
            os.remove(self.log)

    def lock(self, key):
        with self.guard:
            return self.locks.setdefault(key, threading.Lock())

    def binary(self, binary):
        with self.lock(binary):
            if binary not in self.binaries:
                # Give the unmutated builds more compile jobs, because they start with an
                # empty cache and every mutant of their unit waits for them
                vjobs = max(SETTINGS["vjobs"], self.cores // 2)
                start = time.time()
                self.binaries[binary] = build(self.work, binary, self.env, vjobs, self.log)
                print(f"mutants: unmutated {binary} {self.binaries[binary]} "
                      f"({time.time() - start:.0f} s)", flush=True)
            return self.binaries[binary]

    def result(self, test):
        """The outcome of a test on the unmutated design and its deciding line."""
        with self.lock(test):
            if test not in self.tests:
                if self.binary(binary_for(test)) != "built":
                    self.tests[test] = ("not built", f"log {self.log}")
                else:
                    self.tests[test] = run_test(self.work, test, self.env, self.log)
                outcome, line = self.tests[test]
                print(f"mutants: unmutated {test} {outcome}{': ' + line if line else ''}", flush=True)
            return self.tests[test]


def cache_summary(env):
    if "OBJCACHE" not in env:
        return "no object cache"
    result = subprocess.run(["ccache", "--print-stats"], env=env, capture_output=True, text=True)
    stats = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = int(stats.get("direct_cache_hit", 0)) + int(stats.get("preprocessed_cache_hit", 0))
    return f"object cache {hits} hits, {stats.get('cache_miss', '0').strip()} misses"


def write_results(out, lines, summary):
    with open(os.path.join(out, "results.tsv"), "w") as results:
        results.write("id\tunit\tkind\tverdict\ttest\tline\tseconds\n")
        results.writelines(lines[ident] for ident in sorted(lines))
        results.write(summary)


def run(args):
    table = read_table()
    rows = [row for row in table
            if (not args.units or any(os.path.basename(row["file"]).startswith(u) for u in args.units))
            and (not args.only or row["id"] in args.only)]
    known = listed(KNOWN)
    equivalent = listed(EQUIVALENT)
    cores = os.cpu_count() or 2
    out = os.path.abspath(args.out)
    os.makedirs(os.path.join(out, "logs"), exist_ok=True)
    SETTINGS["smoke"] = read_list(args.smoke)
    SETTINGS["test_timeout"] = args.test_timeout
    SETTINGS["build_timeout"] = args.build_timeout

    # Size the run by cores and by the memory free now
    free = available_memory()
    BUDGET.total = BUDGET.free = max(free - SPARE_MEMORY, BUILD_MEMORY["top"])
    jobs = args.jobs or max(1, min(cores, int(BUDGET.total // build_memory("unit_", 1))))
    SETTINGS["vjobs"] = args.vjobs or max(1, cores // jobs)

    # Take every copy from one snapshot, so that edits during the run do not leak in
    shutil.rmtree(os.path.join(out, "unmutated"), ignore_errors=True)
    copy_tree(os.path.join(out, "source"))
    if shutil.which("ccache"):
        subprocess.run(["ccache", "--zero-stats"], env=compile_env(out), capture_output=True)
    start = time.time()
    print(f"mutants: running {len(rows)} of {len(table)}, {jobs} at a time, "
          f"{SETTINGS['vjobs']} compile jobs each, {cores} cores, "
          f"{free / GIB:.1f} GiB free, {BUDGET.total / GIB:.1f} GiB for builds", flush=True)

    baseline = Baseline(out, cores)

    # Start the top-level rows first, because their builds take longest
    order = sorted(rows, key=lambda row: kind_of(row) != "top")
    slots = queue.Queue()
    for number in range(jobs):
        slots.put(f"slot{number}")
    counts = {}
    lines = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        running = [pool.submit(run_one, row, out, slots, baseline) for row in order]
        for done in as_completed(running):
            row, verdict, test, line, seconds = done.result()
            if verdict == "survived" and row["id"] in equivalent:
                verdict = "equivalent"
            elif verdict == "survived" and row["id"] in known:
                verdict = "waived"
            counts[verdict] = counts.get(verdict, 0) + 1
            unit = os.path.basename(row["file"])[:-3]
            fields = [row["id"], unit, kind_of(row), verdict, test, line, f"{seconds:.0f}"]
            lines[row["id"]] = "\t".join(fields) + "\n"
            write_results(out, lines, "")
            by = f" by {test}" if test else ""
            why = f": {line}" if line else ""
            print(f"mutants: {row['id']} {unit} {row['operator']} -> {verdict}{by}{why} "
                  f"({seconds:.0f} s, {len(lines)} of {len(rows)})", flush=True)

    # Summarize the run
    minutes = (time.time() - start) / 60
    summary = ", ".join(f"{counts.get(name, 0)} {name}" for name in
                        ["killed", "equivalent", "waived", "survived", "not built", "timed out",
                         "crashed", "baseline fails", "line gone"])
    write_results(out, lines, f"# {len(rows)} mutants: {summary}; {minutes:.1f} minutes, "
                              f"{jobs} at a time, {cores} cores\n")
    passed = sum(outcome == "pass" for outcome, _ in baseline.tests.values())
    print(f"mutants: unmutated design, {len(baseline.binaries)} testbenches, "
          f"{passed} of {len(baseline.tests)} tests passed")

    # Keep the unmutated binaries, which make test can run its unit tests on
    keep = os.path.join(out, "unmutated")
    for binary, outcome in baseline.binaries.items():
        if outcome == "built":
            os.makedirs(os.path.join(keep, os.path.dirname(binary)), exist_ok=True)
            shutil.copy2(os.path.join(baseline.work, "build", binary), os.path.join(keep, binary))
    shutil.rmtree(baseline.work, ignore_errors=True)
    for line in build_summary(out):
        print(f"mutants: {line}")
    print(f"mutants: {cache_summary(compile_env(out))}")
    print(f"mutants: {len(rows)} mutants in {minutes:.1f} minutes, {jobs} at a time on {cores} cores")
    print(f"mutants: {summary}")
    good = counts.get("killed", 0) + counts.get("equivalent", 0) + counts.get("waived", 0)
    return 0 if good == len(rows) else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, default=1)
    d.add_argument("--units", nargs="*", default=[])
    d.add_argument("--changed-since", default=None,
                   help="draw only lines that differ from this git revision")
    r = sub.add_parser("run")
    r.add_argument("--units", nargs="*", default=[])
    r.add_argument("--only", nargs="*", default=[])
    r.add_argument("--smoke", default="")
    r.add_argument("--jobs", type=int, default=0)
    r.add_argument("--vjobs", type=int, default=0)
    r.add_argument("--test-timeout", type=int, default=900)
    r.add_argument("--build-timeout", type=int, default=3600)
    r.add_argument("--out", default="build/mutants")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args.count, args.seed, args.units, args.changed_since)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
