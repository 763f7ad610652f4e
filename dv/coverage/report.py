#!/usr/bin/env python3
"""Line, branch and cover point report from Verilator coverage data files."""

import argparse
import os
import re
import subprocess
import sys

LIMIT = 90.0

# Bounds on the counts of one run. Every instrumented testbench toggles its clock
# every time unit of its own timescale or slower, so the run's simulated time in those
# units over SHORTEST_PERIOD can only overstate its cycles.
# A cover property of one instance (no '*' in its hierarchy) samples once a cycle, so
# it never counts more than the cycles. Any other point is summed over the instances
# of its module and counts every evaluation of its block, and a statement inside a
# for loop counts every iteration, so it gets the loose COUNT_PER_CYCLE instead. The
# highest valid figure seen is about 10^4 per cycle, and counts read from freed memory
# reached 6 x 10^7, so this bound catches a broken write like that, but not every
# wrong count.
SHORTEST_PERIOD = 2
COUNT_PER_CYCLE = 65536


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def rtl_path(name):
    """Path below the repository root of an RTL file, or None for other files."""
    match = re.search(r"(?:^|/)(rtl/.*)$", name)
    return match.group(1) if match else None


def read_flists(flists):
    files = set()
    for flist in flists:
        for line in open(flist, encoding="utf-8"):
            line = line.strip()
            if line and not line.startswith("-"):
                files.add(line)
    return files


def read_exclusions(path, files, root):
    """Rows of file, line, kind, text and reason. The text must still be on the line.

    A cover row names an unreachable cover point in the text field, and the instance
    after its '@' must still be on the line.
    """
    exclusions = {}
    covers = {}
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 5 or not fields[1].isdigit() or \
                fields[2] not in ("line", "branch", "file", "cover"):
            fail(f"{path}:{number}: cannot parse the exclusion")
        name, line_no, kind, text, reason = fields
        if name not in files:
            fail(f"{path}:{number}: {name} is not in the shipped file lists")
        if not reason.strip():
            fail(f"{path}:{number}: exclusion without a reason")
        anchor = text.rpartition("@")[2] if kind == "cover" else text
        source = open(os.path.join(root, name), encoding="utf-8").read().split("\n")
        if int(line_no) > len(source) or not anchor or anchor not in source[int(line_no) - 1]:
            fail(f"{path}:{number}: '{anchor}' is no longer on {name} line {line_no}")
        if kind == "cover":
            covers[text] = reason
        else:
            exclusions.setdefault((name, int(line_no)), set()).add(kind)
    return exclusions, covers


def read_info(path, files):
    """DA records of the RTL files, hit counts summed over instances."""
    lines = {}
    current = None
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        line = line.rstrip("\n")
        if line.startswith("SF:"):
            current = rtl_path(line[3:])
            if current is not None and current not in files:
                current = None
        elif line.startswith("DA:"):
            match = re.fullmatch(r"DA:(\d+),(\d+)", line)
            if not match:
                fail(f"{path}:{number}: cannot parse '{line}'")
            if current:
                key = (current, int(match.group(1)))
                lines[key] = lines.get(key, 0) + int(match.group(2))
        elif line.startswith("BRDA:"):
            if not re.fullmatch(r"BRDA:(\d+),(\d+),([^,]+),(\d+|-)", line):
                fail(f"{path}:{number}: cannot parse '{line}'")
        elif line == "end_of_record":
            current = None
        elif not re.match(r"(TN|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):", line):
            fail(f"{path}:{number}: cannot parse '{line}'")
    return lines


def read_branches(path, files):
    """Branch arms of the RTL files in the merged data, hit counts summed over instances.

    The BRDA records of --write-info are not used. They repeat every arm once for each
    parameter set and hierarchy that the data holds it under, and they also carry the
    line and cover points. An arm is told apart by its line, column and kind.
    """
    branches = {}
    for fields, count in read_data(path):
        if fields.get("t") != "branch":
            continue
        name = rtl_path(fields.get("f", ""))
        if name not in files:
            continue
        if not fields.get("l", "").isdigit():
            fail(f"{path}: branch point without a line in {name}")
        key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        branches[key] = branches.get(key, 0) + count
    return branches


def read_data(path):
    """Points of one data file as (fields, count) pairs."""
    points = []
    for number, line in enumerate(open(path, encoding="latin-1"), 1):
        line = line.rstrip("\n")
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: cannot parse the data line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def check_counts(path):
    """Cycles of one run, its highest count per cycle, and the counts over the bound.

    The end-of-run hook of the testbench (dv/coverage/rvr_cov_exit.cpp) writes the
    simulated time as the point of page v_run/time.
    """
    points = read_data(path)
    times = [(fields, count) for fields, count in points if fields.get("page") == "v_run/time"]
    if len(times) != 1 or not all(re.fullmatch(r"-?\d+", times[0][0].get(key, ""))
                                  for key in ("unit", "precision")):
        fail(f"{path}: no run length in the data")
    fields, time = times[0]
    scale = 10 ** (int(fields["unit"]) - int(fields["precision"]))
    cycles = time // (scale * SHORTEST_PERIOD) + 1
    worst = (0.0, "")
    over = []
    for fields, count in points:
        if fields.get("page") == "v_run/time":
            continue
        name = f"{fields.get('f', '?')}:{fields.get('l', '?')} {fields.get('o', '')} " \
            f"({fields.get('h', '')})"
        if fields.get("t") == "user" and "*" not in fields.get("h", "*"):
            limit = cycles
        else:
            limit = cycles * COUNT_PER_CYCLE
            if count / cycles > worst[0]:
                worst = (count / cycles, name)
        if count > limit:
            over.append(f"{path}: {name} counted {count}, limit {limit} for at most "
                        f"{cycles} cycles")
    return cycles, worst, over


def read_points(path):
    """User points of the merged data: hits summed by name over the instances.

    A point of a cover checker (rvr_cover_*) goes by its bare name. A point of any
    other checker goes by checker.point, because the unit checkers reuse names. The
    second result holds the names of the cover properties, without the arbiter site.
    """
    points = {}
    properties = set()
    for fields, count in read_data(path):
        page = fields.get("page", "")
        if fields.get("t") != "user":
            continue
        if not page.startswith("v_user/"):
            fail(f"{path}: user point {fields.get('h', '')} without a checker page")
        # Verilator adds the parameters to the name of a specialized module
        checker = page[len("v_user/"):].split("__")[0]
        hier = fields.get("h", "").split(".")
        name = hier[-1]
        if not checker.startswith("rvr_cover_"):
            name = f"{checker}.{name}"
            properties.add(name)
            points[name] = points.get(name, 0) + count
            continue
        properties.add(name)
        # An arbiter's point is named by its instance, and a plain u_arb by the unit
        # that holds it. Verilator can leave generate scopes and inlined parents out of
        # the hierarchy, so only these two names are relied on.
        if name == "c_arb_oldest_wins" and len(hier) >= 3:
            site = hier[-3]
            if site == "u_arb":
                scopes = [s for s in hier[:-3] if not s.startswith("g_")]
                site = f"{scopes[-1] if scopes else '?'}.{site}"
            name = f"{name}@{site}"
        points[name] = points.get(name, 0) + count
    return points, properties


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--flist", action="append", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    missing = [d for d in args.data if not os.path.isfile(d)]
    if missing:
        for name in missing:
            print(f"coverage: data file {name} is missing")
        fail(f"{len(missing)} of {len(args.data)} data files missing")

    # Every count must be possible in its own run. A count past the bound comes from
    # a counter read after its model was freed, or from some other broken write.
    worst = (0.0, "", "")
    impossible = []
    for name in args.data:
        cycles, (ratio, point), over = check_counts(name)
        impossible += over
        if ratio > worst[0]:
            worst = (ratio, point, name)
    for line in impossible[:20]:
        print(f"coverage: {line}")
    if impossible:
        fail(f"{len(impossible)} counts more than their run can make, so the data is not valid")
    print(f"coverage: every count within its run's bound, highest {worst[0]:.0f} per cycle "
          f"({worst[1]} in {worst[2]}, limit {COUNT_PER_CYCLE})")

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + args.data,
                    ["verilator_coverage", "--write-info", info, merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            fail(f"{command[0]} {command[1]} failed")

    files = read_flists(args.flist)
    exclusions, excluded_points = read_exclusions(args.exclude, files, args.root)
    lines = read_info(info, files)
    branches = read_branches(merged, files)
    points, properties = read_points(merged)

    # every file of the shipped builds must have been seen, except a file excluded as a
    # whole because it holds no statement that carries a point
    seen = {name for name, _ in lines}
    structural = {name for (name, _), kinds in exclusions.items() if "file" in kinds}
    for name in sorted(structural & seen):
        fail(f"{name} is excluded as a whole but has coverage points")
    for name in sorted(files - seen - structural):
        fail(f"no coverage data for {name}")

    per_file = {}
    excluded_lines = excluded_branches = 0
    for (name, number), count in lines.items():
        if "line" in exclusions.get((name, number), ()):
            excluded_lines += 1
            continue
        entry = per_file.setdefault(name, [0, 0, 0, 0])
        entry[0] += 1
        entry[1] += count > 0
    for (name, number, _, _), count in branches.items():
        if "branch" in exclusions.get((name, number), ()):
            excluded_branches += 1
            continue
        entry = per_file.setdefault(name, [0, 0, 0, 0])
        entry[2] += 1
        entry[3] += count > 0

    report = [f"{'file':44} {'lines':>15} {'branches':>15}"]
    totals = [0, 0, 0, 0]
    for name in sorted(per_file):
        entry = per_file[name]
        totals = [a + b for a, b in zip(totals, entry)]
        report.append(f"{name:44} {entry[1]:6}/{entry[0]:<6}  {entry[3]:6}/{entry[2]:<6}")
    line_pct = 100.0 * totals[1] / max(totals[0], 1)
    branch_pct = 100.0 * totals[3] / max(totals[2], 1)
    report.append(f"lines {totals[1]} of {totals[0]} ({line_pct:.1f}%), branches {totals[3]} of "
                  f"{totals[2]} ({branch_pct:.1f}%), {excluded_lines} lines and "
                  f"{excluded_branches} branches excluded, {len(args.data)} data files")

    # lines and branches never reached, for the test writer
    unhit = [f"{n}:{l} line" for (n, l), c in sorted(lines.items())
             if c == 0 and "line" not in exclusions.get((n, l), ())]
    unhit += [f"{n}:{l} branch {b} (column {col})" for (n, l, col, b), c in sorted(branches.items())
              if c == 0 and "branch" not in exclusions.get((n, l), ())]
    with open(os.path.join(args.out, "unhit.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(unhit) + "\n")

    # cover points that the known issues list as missed: reported, not failed
    known = {}
    for number, line in enumerate(open(args.known, encoding="utf-8"), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 2 or not fields[1].strip():
            fail(f"{args.known}:{number}: a known miss needs a name and a reason")
        known[fields[0]] = fields[1]

    # cover points of the test plan
    errors = 0
    known_missed = 0
    listed = set()
    report.append("")
    for number, line in enumerate(open(args.points, encoding="utf-8"), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) not in (2, 3):
            fail(f"{args.points}:{number}: cannot parse the cover point")
        name, what = fields[:2]
        listed.add(name)
        count = points.get(name)
        # a third field names the RTL file of the unit; without it the point is not built
        if len(fields) == 3 and fields[2] not in files:
            state = f"not built ({fields[2]} is not in the file lists)"
        elif name in excluded_points and count:
            state = f"hit {count}, but excluded as unreachable"
            errors += 1
        elif name in excluded_points:
            state = "excluded, unreachable"
        elif (count is None or count == 0) and name in known:
            state = "MISSED, known issue"
            known_missed += 1
        elif name in known:
            # the known issue says why these hits do not count
            state = f"hit {count}, known miss"
            known_missed += 1
        elif count is None:
            state = "MISSED (not in the data)"
            errors += 1
        elif count == 0:
            state = "MISSED"
            errors += 1
        else:
            state = f"hit {count}"
        report.append(f"cover {name:44} {state:24} {what}")

    for name in sorted(set(excluded_points) - listed):
        fail(f"{args.exclude}: {name} is not a cover point of {args.points}")

    # Every cover property of the data must be listed. Verilator joins the sites of an
    # arbiter's point in some builds (u_*_arb), so that point counts as listed when
    # any of its sites is.
    sites = {name.partition("@")[0] for name in listed}
    for name in sorted(properties - sites):
        report.append(f"cover {name:44} {'NOT LISTED':24} in the data, not in {args.points}")
        errors += 1

    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    if line_pct < LIMIT:
        errors += 1
        print(f"coverage: lines at {line_pct:.1f}%, under {LIMIT:.0f}%")
    if branch_pct < LIMIT:
        errors += 1
        print(f"coverage: branches at {branch_pct:.1f}%, under {LIMIT:.0f}%")
    if known_missed:
        print(f"coverage: {known_missed} cover points missed and listed as known issues")
    if errors:
        fail(f"{errors} checks failed, see {args.out}/report.txt and unhit.txt")
    print("coverage: PASS")


if __name__ == "__main__":
    main()
