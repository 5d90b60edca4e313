#!/usr/bin/env python3
"""Coverage by module from a merged Verilator coverage file."""
import collections
import os
import sys

TARGET = 90.0
KINDS = ["line", "branch", "toggle"]
EXCLUSIONS = "dv/coverage/exclusions.list"


def read_exclusions():
    rules = []
    if not os.path.exists(EXCLUSIONS):
        return rules
    with open(EXCLUSIONS) as handle:
        for text in handle:
            body, _, reason = text.partition("#")
            if not body.strip():
                continue
            kinds, place = body.split()
            path, _, lines = place.partition(":")
            first, _, last = lines.partition("-")
            rules.append((kinds.split(","), path, int(first or 0), int(last or first or 1 << 30),
                          reason.strip()))
    return rules


def excluded(rules, kind, path, line):
    for kinds, rule_path, first, last, reason in rules:
        if kind in kinds and os.path.relpath(path).endswith(rule_path) and first <= line <= last:
            return reason
    return None


def points(path):
    with open(path, errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, count = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
            yield fields, int(count)


def main():
    merged, report = sys.argv[1], sys.argv[2]

    # Fold instances together; a point is hit when any instance hit it
    hits = {}
    for fields, count in points(merged):
        page = fields.get("page", "")
        kind = page.split("/")[0].replace("v_", "")
        if kind not in KINDS:
            continue
        # Fold parameterized copies of a module together
        module = page.split("/", 1)[1].split("__")[0] if "/" in page else "?"
        key = (module, kind, fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
               fields.get("o", ""))
        hits[key] = hits.get(key, 0) + count

    # Count by module and kind
    rules = read_exclusions()
    total = collections.Counter()
    hit = collections.Counter()
    holes = collections.defaultdict(list)
    dropped = collections.Counter()
    for (module, kind, path, line, _, comment), count in sorted(hits.items()):
        reason = excluded(rules, kind, path, line)
        if reason:
            dropped[f"{kind} {os.path.relpath(path)}: {reason}"] += 1
            continue
        total[module, kind] += 1
        total["all", kind] += 1
        if count:
            hit[module, kind] += 1
            hit["all", kind] += 1
        else:
            holes[module].append(f"{kind:7} {os.path.relpath(path) if path else '?'}:{line} {comment}")

    def percent(module, kind):
        return 100.0 * hit[module, kind] / total[module, kind] if total[module, kind] else None

    def cell(module, kind):
        value = percent(module, kind)
        if value is None:
            return f"{'-':>22}"
        return f"{hit[module, kind]:>7}/{total[module, kind]:<7} {value:5.1f}%"

    modules = sorted({module for module, _ in total if module != "all"})
    lines = [f"{'module':24} {'line':>22} {'branch':>22} {'toggle':>22}"]
    for module in modules + ["all"]:
        lines.append(f"{module:24} " + " ".join(cell(module, kind) for kind in KINDS))
    lines.append("")
    lines.append("excluded points:")
    for text, count in sorted(dropped.items()):
        lines.append(f"  {count:4} {text}")
    with open(report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(os.path.dirname(report), "holes.txt"), "w") as handle:
        for module in modules:
            for hole in holes[module]:
                handle.write(f"{module:24} {hole}\n")
    print("\n".join(lines))

    # Judge lines and branches against the target
    failed = False
    for kind in ["line", "branch"]:
        value = percent("all", kind)
        if value is None or value < TARGET:
            print(f"coverage: {kind} coverage {value or 0:.1f}% is below the {TARGET:.0f}% target")
            failed = True
        else:
            print(f"coverage: {kind} coverage {value:.1f}% meets the {TARGET:.0f}% target")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
