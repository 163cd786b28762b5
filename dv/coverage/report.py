#!/usr/bin/env python3
# =============================================================================
# report.py : RTL line, branch and cover-point figures from merged data
# =============================================================================
"""Usage: report.py MERGED_DAT EXCLUSIONS TEST_PLAN COVER_SOURCES...

Reads the data file written by verilator_coverage --write. A line or branch
point counts as hit when any instance in any test reached it. Exits 1 when the
RTL as a whole is below the target, a cover point is missed and not waived, an
exclusion is stale or reached, the cover points of the test plan's table
(section 5.3) and of the cover sources differ, or any input line cannot be
parsed. A shortfall
(coverage/line, coverage/branch or coverage/<cover point>) listed in
dv/known_failures.txt is reported as known, and does not fail the run, when its
message matches the entry's expected message.
"""
import re
import sys
from collections import defaultdict

TARGET = 90.0
CODE_TYPES = {"line", "branch"}
COVER_TYPES = {"user", "covergroup"}

errors = []
known = []


def fail(message):
    errors.append(message)


def expected(entry):
    """Expected message of a listed entry, None when it is not listed."""
    try:
        with open("dv/known_failures.txt", encoding="utf-8") as listing:
            for text in listing:
                fields = text.rstrip("\n").split(" | ")
                if len(fields) >= 3 and fields[0] == entry:
                    return fields[1]
    except OSError:
        pass
    return None


def shortfall(entry, message):
    pattern = expected(entry)
    if pattern is not None and re.search(pattern, message):
        known.append(f"{message} (known, listed as {entry})")
    elif pattern is not None:
        fail(f"{message} (listed as {entry} with {pattern!r}, which does not match)")
    else:
        fail(message)


# -----------------------------------------------------------------------------
# merged data
# -----------------------------------------------------------------------------
def read_points(path):
    code = defaultdict(int)
    cover = defaultdict(int)
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().split("\n")
    if not lines or lines[0] != "# SystemC::Coverage-3":
        fail(f"{path}: not a Verilator coverage data file")
        return code, cover
    for number, text in enumerate(lines[1:], start=2):
        if text == "" and number == len(lines):
            continue
        match = record.match(text)
        if not match:
            fail(f"{path}:{number}: cannot parse: {text[:80]!r}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep or key in fields:
                fail(f"{path}:{number}: bad key field {item[:40]!r}")
            fields[key] = value
        kind = fields.get("t")
        if "f" not in fields or "l" not in fields or not fields["l"].isdigit():
            fail(f"{path}:{number}: point without file and line")
            continue
        count = int(match.group(2))
        if kind in CODE_TYPES:
            if not fields["f"].startswith("rtl/"):
                continue
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            code[key] += count
        elif kind in COVER_TYPES:
            cover[fields.get("o" if kind == "user" else "h", "")] += count
        else:
            fail(f"{path}:{number}: unexpected coverage type {kind!r}")
    return code, cover


# -----------------------------------------------------------------------------
# exclusions and waivers
# -----------------------------------------------------------------------------
def read_exclusions(path, code):
    excluded = set()
    waived = {}
    location = re.compile(r"^(rtl/\S+):(\d+)$")
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            where = f"{path}:{number}"
            if len(fields) == 3 and fields[0] == "cover" and fields[1] and fields[2]:
                waived[fields[1]] = fields[2]
                continue
            match = location.match(fields[0]) if len(fields) == 4 else None
            if not match or not all(fields[1:]):
                fail(f"{where}: cannot parse: {text[:80]!r}")
                continue
            file_name, line = match.group(1), int(match.group(2))
            point, snippet = fields[1], fields[2]
            try:
                with open(file_name, encoding="utf-8") as source:
                    source_lines = source.read().split("\n")
            except OSError:
                fail(f"{where}: {file_name} not found")
                continue
            if line > len(source_lines) or snippet not in source_lines[line - 1]:
                fail(f"{where}: {snippet!r} not on {file_name}:{line}")
                continue
            matched = [key for key in code
                       if key[0] == file_name and key[1] == line and point in ("*", key[4])]
            if not matched:
                fail(f"{where}: no {point} point on {file_name}:{line}")
            for key in matched:
                if code[key]:
                    fail(f"{where}: excluded {key[3]} {key[4]} on {file_name}:{line} was reached "
                         f"{code[key]} times")
                excluded.add(key)
    return excluded, waived


def declared_covers(sources):
    names = []
    label = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b")
    for path in sources:
        with open(path, encoding="utf-8") as source:
            names += [m.group(1) for m in map(label.match, source) if m]
    return names


def planned_covers(path):
    """Cover point names in the test plan's section 5.3."""
    names = []
    inside = False
    heading = re.compile(r"^(\d+(\.\d+)*) \S")
    with open(path, encoding="utf-8") as plan:
        for text in plan:
            match = heading.match(text)
            if match:
                inside = match.group(1) == "5.3"
                continue
            if inside:
                names += re.findall(r"``(c_\w+)``", text)
    if not names:
        fail(f"{path}: no cover points in section 5.3")
    return names


# -----------------------------------------------------------------------------
# report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) < 5:
        print(__doc__)
        return 2
    code, cover = read_points(sys.argv[1])
    excluded, waived = read_exclusions(sys.argv[2], code)
    planned = planned_covers(sys.argv[3])
    declared = declared_covers(sys.argv[4:])
    for name in sorted(set(planned) - set(declared)):
        fail(f"cover point {name} of the test plan is not in the cover sources")
    for name in sorted(set(declared) - set(planned)):
        fail(f"cover point {name} is not in the test plan, section 5.3")

    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = defaultdict(list)
    for key, count in sorted(code.items()):
        unit = key[0].split("/")[1]
        if key in excluded:
            units[unit]["excluded"] += 1
            continue
        units[unit][key[3]][1] += 1
        if count:
            units[unit][key[3]][0] += 1
        else:
            missed[unit].append(key)

    print(f"{'Unit':<16}{'Lines':>16}{'':>9}{'Branches':>16}{'':>9}{'Excluded':>10}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        row = units[unit]
        for kind in total:
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        print(f"{unit:<16}{row['line'][0]:>8}/{row['line'][1]:<7}{percent(*row['line']):>8.1f}%"
              f"{row['branch'][0]:>8}/{row['branch'][1]:<7}{percent(*row['branch']):>8.1f}%"
              f"{row['excluded']:>10}")
    line_pct, branch_pct = percent(*total["line"]), percent(*total["branch"])
    print(f"{'rtl':<16}{total['line'][0]:>8}/{total['line'][1]:<7}{line_pct:>8.1f}%"
          f"{total['branch'][0]:>8}/{total['branch'][1]:<7}{branch_pct:>8.1f}%"
          f"{len(excluded):>10}")
    if not code:
        fail("no RTL coverage points in the data")

    for unit in sorted(units):
        row = units[unit]
        if percent(*row["line"]) < TARGET or percent(*row["branch"]) < TARGET:
            print(f"\nMissed in {unit}:")
            for file_name, line, _, kind, comment in missed[unit]:
                print(f"  {file_name}:{line}  {kind} {comment}")

    print(f"\n{'Cover point':<32}{'Hits':>12}")
    for name in dict.fromkeys(declared):
        if name not in cover:
            fail(f"cover point {name} is not in the data")
            continue
        hits = cover.pop(name)
        note = ""
        if hits == 0 and name in waived:
            note = f"  waived: {waived.pop(name)}"
        elif hits == 0:
            shortfall(f"coverage/{name}", f"cover point {name} was not hit")
        elif name in waived:
            fail(f"cover point {name} is waived but was hit")
            waived.pop(name)
        print(f"{name:<32}{hits:>12}{note}")
    for name in sorted(cover):
        print(f"{name:<32}{cover[name]:>12}  (not in the cover point files)")
    for name in waived:
        fail(f"waiver for unknown cover point {name}")

    if line_pct < TARGET:
        shortfall("coverage/line", f"RTL line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
    if branch_pct < TARGET:
        shortfall("coverage/branch", f"RTL branch coverage {branch_pct:.1f}% is below {TARGET:.0f}%")
    for message in known:
        print(f"coverage: {message}")
    for message in errors:
        print(f"coverage: {message}")
    print("coverage " + ("FAILED" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
