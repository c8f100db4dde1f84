#!/usr/bin/env python3
"""Line, branch and cover-point figures per unit from a merged Verilator coverage file."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

# Source lines after a point that its exclusion pattern can see
CONTEXT_LINES = 3

UNITS = ["enc", "gcm", "frg", "sad", "ras", "dec", "csr", "common", "top"]


def parse_point(text):
    body = text[3:text.rindex("'")]
    count = int(text[text.rindex("'") + 1:])
    fields = {}
    for item in body.split("\x01"):
        if item:
            key, _, value = item.partition("\x02")
            fields[key] = value
    return fields, count


def span_lines(span, line):
    if not span:
        return [line]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 3)
            if len(parts) < 4 or not parts[3].strip():
                sys.exit(f"{path}:{number}: need file, kind, match and a reason")
            pattern, kind, match, reason = parts
            if match.startswith("/") and match.endswith("/") and len(match) > 1:
                test = ("text", re.compile(match[1:-1]))
            elif re.fullmatch(r"\d+(-\d+)?", match):
                first, _, last = match.partition("-")
                test = ("range", (int(first), int(last or first)))
            elif match == "*":
                test = ("all", None)
            else:
                sys.exit(f"{path}:{number}: match must be *, a line range or /regex/")
            rules.append({"where": f"{os.path.basename(path)}:{number}", "file": pattern,
                          "kind": kind, "test": test, "reason": reason, "hits": 0, "covered": 0})
    return rules


class Sources:
    def __init__(self):
        self.cache = {}

    def line(self, path, number):
        if path not in self.cache:
            with open(path, errors="replace") as handle:
                self.cache[path] = handle.read().split("\n")
        lines = self.cache[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""


def excluded(rules, sources, rel, path, kind, line, span):
    for rule in rules:
        if not fnmatch.fnmatch(rel, rule["file"]):
            continue
        if rule["kind"] != "any" and rule["kind"] not in kind:
            continue
        how, value = rule["test"]
        if how == "range" and not value[0] <= line <= value[1]:
            continue
        if how == "text":
            last = max([line + CONTEXT_LINES] + span)
            text = " ".join(sources.line(path, number).strip() for number in range(line, last + 1))
            if not value.search(text):
                continue
        rule["hits"] += 1
        return rule
    return None


def load_plan(path, prefix=None, skip_prefix=None):
    plan = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if prefix and not parts[0].startswith(prefix):
                continue
            if skip_prefix and parts[0].startswith(tuple(skip_prefix)):
                continue
            state = parts[1] if len(parts) > 1 else "hit"
            if state not in ("hit", "excluded", "gap"):
                sys.exit(f"{path}:{number}: state must be excluded or gap, or left out")
            if state != "hit" and (len(parts) < 3 or not parts[2].strip()):
                sys.exit(f"{path}:{number}: an excluded point or a gap needs a reason")
            plan.append((parts[0], state, parts[2].strip() if len(parts) > 2 else ""))
    return plan


def unit_of(rel):
    parts = rel.split("/")
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}%" if total else "    n/a"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl-dat", required=True, help="RTL points left after exclusions")
    parser.add_argument("--missed", required=True, help="list of missed lines and branches")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--cover-plan", help="cover points of the test plan with their states")
    parser.add_argument("--plan-prefix", help="check only the plan's points named with this prefix")
    parser.add_argument("--plan-skip-prefix", action="append", default=[],
                        help="leave out the plan's points named with this prefix, may be repeated")
    parser.add_argument("--units", help="comma-separated units to report, all units of rtl/ if left out")
    parser.add_argument("merged")
    args = parser.parse_args()

    root = os.path.realpath(args.root)
    rules = load_exclusions(args.exclusions)
    units = args.units.split(",") if args.units else None
    sources = Sources()

    # Points summed over instances and parameter sets, keyed by source place
    merged = defaultdict(int)
    covers = defaultdict(int)
    cover_names = defaultdict(int)
    with open(args.merged) as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            fields, count = parse_point(text)
            path = os.path.realpath(fields.get("f", ""))
            rel = os.path.relpath(path, root)
            kind = fields.get("t", "")
            page = fields.get("page", "")
            if kind not in ("line", "branch"):
                if page.startswith("v_user") or kind == "user":
                    name = f"{fields.get('h', '')} {rel}:{fields.get('l')} {fields.get('o', '')}"
                    covers[name.strip()] += count
                    cover_names[fields.get("o", "")] += count
                continue
            if unit_of(rel) is None or (units and unit_of(rel) not in units):
                continue
            fields["f"] = path
            fields.pop("h", None)
            section, _, module = page.partition("/")
            fields["page"] = section + "/" + module.split("__")[0]
            merged[tuple(fields.items())] += count

    # Exclusions, and with each excluded point every point inside its span
    dropped = defaultdict(int)
    inside = defaultdict(set)
    keep = {}
    for key, count in merged.items():
        fields = dict(key)
        rel = os.path.relpath(fields["f"], root)
        line = int(fields["l"])
        span = span_lines(fields.get("S"), line)
        labels = (fields["t"], fields.get("o", ""))
        rule = excluded(rules, sources, rel, fields["f"], labels, line, span)
        if rule:
            dropped[unit_of(rel)] += 1
            inside[fields["f"]].update(span)
            if count:
                rule["covered"] += 1
        else:
            keep[key] = count
    for key in list(keep):
        fields = dict(key)
        if int(fields["l"]) in inside[fields["f"]]:
            dropped[unit_of(os.path.relpath(fields["f"], root))] += 1
            del keep[key]

    with open(args.rtl_dat, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in keep.items():
            body = "".join(f"\x01{name}\x02{value}" for name, value in key)
            handle.write(f"C '{body}' {count}\n")

    branches = defaultdict(int)
    lines = defaultdict(int)
    for key, count in keep.items():
        fields = dict(key)
        rel = os.path.relpath(fields["f"], root)
        unit = unit_of(rel)
        line = int(fields["l"])
        if fields["t"] == "branch":
            branches[(unit, rel, line, fields.get("n"), fields.get("o"))] += count
        for number in span_lines(fields.get("S"), line):
            lines[(unit, rel, number)] = max(lines[(unit, rel, number)], count)

    totals = {unit: [0, 0, 0, 0] for unit in (units or UNITS)}
    for (unit, _rel, _number), count in lines.items():
        totals.setdefault(unit, [0, 0, 0, 0])
        totals[unit][0] += 1
        totals[unit][1] += count > 0
    for (unit, _rel, _line, _column, _label), count in branches.items():
        totals.setdefault(unit, [0, 0, 0, 0])
        totals[unit][2] += 1
        totals[unit][3] += count > 0

    # Missed places, by file and line
    with open(args.missed, "w") as handle:
        for (unit, rel, number), count in sorted(lines.items()):
            if count == 0:
                handle.write(f"{rel}:{number} line  {sources.line(os.path.join(root, rel), number).strip()}\n")
        for (unit, rel, line, _column, label), count in sorted(branches.items()):
            if count == 0:
                handle.write(f"{rel}:{line} {label}  {sources.line(os.path.join(root, rel), line).strip()}\n")

    print(f"{'unit':<8} {'lines':>13} {'line %':>8} {'branches':>13} {'branch %':>8} {'excluded':>9}")
    all_lines = [0, 0]
    all_branches = [0, 0]
    for unit in sorted(totals, key=lambda u: UNITS.index(u) if u in UNITS else len(UNITS)):
        line_total, line_hit, branch_total, branch_hit = totals[unit]
        all_lines[0] += line_total
        all_lines[1] += line_hit
        all_branches[0] += branch_total
        all_branches[1] += branch_hit
        print(f"{unit:<8} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>8} "
              f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>8} "
              f"{dropped.get(unit, 0):>9}")
    print(f"{'total':<8} {all_lines[1]:>6}/{all_lines[0]:<6} {percent(all_lines[1], all_lines[0]):>8} "
          f"{all_branches[1]:>6}/{all_branches[0]:<6} {percent(all_branches[1], all_branches[0]):>8} "
          f"{sum(dropped.values()):>9}")

    hit = sum(1 for count in covers.values() if count)
    print(f"cover points: {hit} of {len(covers)} hit")
    for name, count in sorted(covers.items()):
        print(f"  {count:>10}  {name}")

    failed = False
    if args.cover_plan:
        plan = load_plan(args.cover_plan, args.plan_prefix, args.plan_skip_prefix)
        print(f"test plan cover points: {sum(1 for n, st, _ in plan if st == 'hit')} required, "
              f"{sum(1 for n, st, _ in plan if st == 'excluded')} excluded, "
              f"{sum(1 for n, st, _ in plan if st == 'gap')} known gaps")
        for name, state, reason in plan:
            count = cover_names.get(name)
            if count is None:
                print(f"cover point {name} of the plan is not in the coverage data")
                failed = True
            elif state == "hit" and count == 0:
                print(f"cover point {name} was never hit")
                failed = True
            elif state == "excluded" and count:
                print(f"cover point {name} is excluded but was hit {count} times, so it is reachable")
                failed = True
            elif state == "gap" and count == 0:
                print(f"cover point {name} was never hit, known gap: {reason}")
                failed = True
            elif state == "gap":
                print(f"cover point {name} is listed as a gap but was hit {count} times, "
                      "take it off the list")
                failed = True
    for rule in rules:
        if rule["hits"] == 0:
            print(f"stale exclusion {rule['where']}: {rule['file']} {rule['kind']} matches nothing")
            failed = True
        if rule["covered"]:
            print(f"exclusion {rule['where']}: {rule['file']} {rule['kind']} drops {rule['covered']} "
                  "covered points, so the code it names is reachable")
            failed = True
    for label, (total, hit_count) in (("line", all_lines), ("branch", all_branches)):
        if total == 0:
            print(f"no {label} points found")
            failed = True
        elif 100.0 * hit_count / total < args.minimum:
            print(f"{label} coverage below {args.minimum:.0f}%")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
