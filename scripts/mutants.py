#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies)."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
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


def run_one(row, out):
    work = os.path.join(out, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "scripts", "Makefile"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        else:
            shutil.copy(item, work)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    # Follow the drawn line when edits above it have moved it
    number = int(row["line"])
    places = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return row, "line gone"
    number = min(places, key=lambda place: abs(place - number))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    with open(os.path.join(work, "list"), "w") as handle:
        handle.write(row["test"] + "\n")
    env = dict(os.environ, OUT="build", JOBS="1",
               VJOBS=str(max(1, (os.cpu_count() or 2) // JOBS_SHARE[0])))
    result = subprocess.run(["bash", "scripts/run_tests.sh", "list"], cwd=work, env=env,
                            capture_output=True, text=True)
    build, kind, name, _ = row["test"].split()
    binary = f"unit_{name}_{build}/Vtb" if kind == "unit" else f"top_{build}/Vtb"
    if "test: PASS" in result.stdout:
        verdict = "survived"
    elif not os.path.exists(os.path.join(work, "build", binary)):
        verdict = "not built"
    else:
        verdict = "killed"
    shutil.rmtree(work, ignore_errors=True)
    return row, verdict


KNOWN = "dv/mutants/known_survivors.list"
JOBS_SHARE = [1]


def known_survivors():
    """Mutants that survive today, each listed with its reason in the README."""
    if not os.path.exists(KNOWN):
        return set()
    with open(KNOWN) as handle:
        return {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}


def run(units, jobs, out):
    rows = [row for row in read_table()
            if not units or any(os.path.basename(row["file"]).startswith(u) for u in units)]
    known = known_survivors()
    JOBS_SHARE[0] = jobs
    print(f"mutants: running {len(rows)} of {len(read_table())}")
    killed = survived = listed = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, verdict in pool.map(lambda r: run_one(r, out), rows):
            if verdict == "survived" and row["id"] in known:
                verdict = "survived (known issue, see README)"
                listed += 1
            elif verdict == "survived":
                survived += 1
            killed += verdict == "killed"
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} -> {verdict}",
                  flush=True)
    print(f"mutants: {killed} killed, {survived} survived, {listed} known survivors")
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
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--out", default="build/mutants")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args.count, args.seed, args.units)
        return 0
    return run(args.units, args.jobs, os.path.abspath(args.out))


if __name__ == "__main__":
    sys.exit(main())
