#!/usr/bin/env python3
# Merges the coverage data of the last `make test` run with verilator_coverage and reports
# RTL line and branch coverage per file, per unit and overall, and the bound checkers' cover
# points (doc/verification.rst, Coverage, says what a line and a branch are).
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

LINE_MIN = 90.0  # overall, lines and branches
UNIT_MIN = 85.0  # every unit, lines and branches
RESPONSE_MAX = 8  # utmi_clk cycles, RxActive falling on the token to TxValid
CONFIG_LISTS = ["rtl/mkv_usbdev_composite.f", "rtl/mkv_usbdev_single.f"]
EXCLUSIONS = "dv/coverage.vlt"
MISSES = "dv/coverage_misses.txt"  # known misses of cover points, each with its reason
# Unit of an RTL file by name prefix; the shared cells go with the wrappers.
UNITS = [("pkt", ("mkv_pkt_", "mkv_crc_")), ("prot", ("mkv_prot",)),
         ("pbuf", ("mkv_pbuf", "mkv_ram_1r1w")), ("dma", ("mkv_dma",)),
         ("lpm", ("mkv_lpm",)), ("regs", ("mkv_regs",)), ("wrappers", ("mkv_",))]

errors = []
skipped = []  # known failures without data


def unit_of(path):
    name = os.path.basename(path)
    return next(unit for unit, prefixes in UNITS if name.startswith(prefixes))


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    out, numbers = [], sorted(numbers)
    for n in numbers:
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return [(a, b) for a, b in out]


def rtl_files():
    files = []
    for flist in CONFIG_LISTS:
        for line in open(flist):
            line = line.strip()
            if line.startswith("rtl/") and line.endswith(".sv") and line not in files:
                files.append(line)
    return files


def data_files(specs):
    """Each test of each list must have coverage data newer than its binary."""
    found = []
    for spec in specs:
        binary, test_list, logdir = spec.split(":")
        for line in open(test_list):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            known_fail = line.startswith("xfail:")
            name = line.split("|", 1)[1].split()[0] if known_fail else line.split()[0]
            dat = os.path.join(logdir, name + ".dat")
            if os.path.isfile(dat) and os.path.getmtime(dat) >= os.path.getmtime(binary):
                found.append(dat)
            elif known_fail:  # a listed known failure may stop before writing its data
                skipped.append(f"{test_list}: {name}")
            else:
                errors.append(f"no coverage data from the current {binary} for {name} ({dat}): run make test")
    return found


def read_misses():
    """Cover points that no test reaches yet: name -> reason (README known issues)."""
    misses = {}
    for line in open(MISSES):
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.strip().partition(" ")
            if not reason.strip():
                errors.append(f"{MISSES}: {name} has no reason")
            misses[name] = reason.strip()
    return misses


def response_classes(specs):
    """Worst response and answer count per class from the MEASURE lines of every test log."""
    classes = {}
    for spec in specs:
        for log in glob.glob(os.path.join(spec.split(":")[2], "*.log")):
            for line in open(log, errors="replace"):
                if not line.startswith("MEASURE response_cycles "):
                    continue
                m = re.match(r"MEASURE response_cycles (\w+) worst (\d+) count (\d+)$", line.strip())
                if not m:
                    errors.append(f"{log}: cannot parse '{line.strip()}'")
                    continue
                worst, count, tests = classes.get(m.group(1), (0, 0, 0))
                classes[m.group(1)] = (max(worst, int(m.group(2))), count + int(m.group(3)),
                                       tests + (int(m.group(3)) != 0))
    return classes


def read_exclusions():
    """RTL coverage_off lines of the exclusion file, each with the comment above it as reason."""
    excl, reason = [], ""
    for number, line in enumerate(open(EXCLUSIONS), 1):
        line = line.strip()
        if line.startswith("//"):
            reason = (reason + " " + line[2:].strip()).strip()
            continue
        if not line or line == "`verilator_config":
            reason = ""
            continue
        match = re.fullmatch(r'coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?)?', line)
        if not match:
            errors.append(f"{EXCLUSIONS}:{number}: cannot parse: {line}")
        elif match.group(1).startswith("rtl/"):
            if not reason:
                errors.append(f"{EXCLUSIONS}:{number}: RTL exclusion without a reason")
            lines = f"{match.group(2)}-{match.group(3) or match.group(2)}" if match.group(2) else "all"
            excl.append((match.group(1), lines, reason))
        reason = ""
    return excl


def read_info(path):
    """Lines: the lcov DA records of verilator_coverage --write-info, per RTL source line."""
    lines = collections.defaultdict(dict)
    source = None
    for number, text in enumerate(open(path), 1):
        text = text.rstrip("\n")
        if text.startswith("SF:"):
            source = text[3:]
        elif re.fullmatch(r"DA:\d+,\d+", text) and source:
            line, count = map(int, text[3:].split(","))
            lines[source][line] = lines[source].get(line, 0) + count
        elif text == "end_of_record":
            source = None
        elif not re.fullmatch(r"(TN:.*|BRDA:\d+,\d+,[^,]+,(\d+|-)|BRF:\d+|BRH:\d+|LF:\d+|LH:\d+)", text):
            errors.append(f"{path}:{number}: cannot parse: {text}")
    return lines


# Decision arms of --coverage-line points (the point's comment): if and else arms (an
# absent else is an arm too), else-if arms, case items, the two sides of ?:.
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def read_points(path):
    """Branch arms of the RTL and cover points of the bound checkers (dv/sva) from the merged
    data. An arm is one source position (file, line, column, kind): its count adds up over
    every instance, bench and configuration."""
    branches = collections.defaultdict(collections.Counter)
    points = collections.Counter()
    where = {}
    for number, text in enumerate(open(path, encoding="latin-1"), 1):
        text = text.rstrip("\n")
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            errors.append(f"{path}:{number}: cannot parse: {text[:80]}")
            continue
        fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if f)
        kind, source, count = fields.get("t"), fields.get("f", ""), int(match.group(2))
        if kind in ("line", "branch") and source.startswith("rtl/") and fields.get("o") in ARMS:
            branches[source][(int(fields["l"]), int(fields.get("n", 0)), fields["o"])] += count
        elif kind == "user" and source.startswith("dv/sva/"):
            # One point per statement: generate copies and both configurations add up.
            module = os.path.splitext(os.path.basename(source))[0]
            key = (module, fields.get("o", "?"), fields.get("l", "?"))
            points[key] += count
            where[key] = f"{source}:{fields.get('l', '?')}"
        elif kind not in ("line", "branch", "user"):
            errors.append(f"{path}:{number}: unexpected point type {kind}")
    return branches, points, where


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("specs", nargs="+", help="<binary>:<test list>:<log dir> of each run")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    merged, info = os.path.join(args.out, "merged.dat"), os.path.join(args.out, "merged.info")

    dats = data_files(args.specs)
    excl = read_exclusions()
    if dats:
        for cmd in (["verilator_coverage", "--write", merged] + dats,
                    ["verilator_coverage", "--write-info", info, merged]):
            if subprocess.run(cmd, stdout=subprocess.DEVNULL).returncode != 0:
                errors.append("failed: " + " ".join(cmd[:3]))
    if not (os.path.isfile(merged) and os.path.isfile(info)) or errors:
        sys.exit("coverage: " + "\n coverage: ".join(errors or ["no data"]))

    lines = read_info(info)
    branches, points, where = read_points(merged)
    out = []
    holes = []
    unit_sum = collections.defaultdict(lambda: [0, 0, 0, 0])
    out.append(f"RTL line and branch coverage, {len(dats)} tests, merged (per file)")
    out.extend(f"  no data from known failure {name}" for name in skipped)
    out.append(f"  {'file':34} {'unit':8} {'lines':>15} {'branches':>15}")
    for src in rtl_files():
        unit = unit_of(src)
        line_hit = sum(1 for c in lines[src].values() if c)
        branch_hit = sum(1 for c in branches[src].values() if c)
        nlines, nbranches = len(lines[src]), len(branches[src])
        if not nlines and not nbranches:
            out.append(f"  {src:34} {unit:8} {'no line or branch points':>31}")
            continue
        for i, n in enumerate((line_hit, nlines, branch_hit, nbranches)):
            unit_sum[unit][i] += n
        out.append(f"  {src:34} {unit:8} {line_hit:5}/{nlines:<5}{pct(line_hit, nlines):5.1f}% "
                   f"{branch_hit:5}/{nbranches:<5}{pct(branch_hit, nbranches):5.1f}%")
        missed = set(l for l, c in lines[src].items() if not c)
        missed |= set(l for (l, _, _), c in branches[src].items() if not c)
        for a, b in ranges(missed):
            size = sum(1 for l in range(a, b + 1) if l in lines[src] and not lines[src][l])
            size += sum(1 for (l, _, _), c in branches[src].items() if a <= l <= b and not c)
            holes.append((unit, size, f"{src}:{a}" + (f"-{b}" if b > a else "")))
    for name in sorted(set(lines) | set(branches)):
        if not name.startswith("rtl/"):
            out.append(f"  {name}: outside rtl/, not counted")

    out.append("")
    out.append("Per unit (lines, branches; each needs >= %.0f %%)" % UNIT_MIN)
    total = [0, 0, 0, 0]
    for unit, _ in UNITS:
        if unit not in unit_sum:
            errors.append(f"unit {unit}: no coverage points")
            continue
        lh, lt, bh, bt = unit_sum[unit]
        total = [t + n for t, n in zip(total, unit_sum[unit])]
        verdict = "ok" if min(pct(lh, lt), pct(bh, bt)) >= UNIT_MIN else "BELOW TARGET"
        if verdict != "ok":
            errors.append(f"unit {unit}: lines {pct(lh, lt):.1f} %, branches {pct(bh, bt):.1f} %")
        out.append(f"  {unit:9} lines {lh:5}/{lt:<5} {pct(lh, lt):5.1f}%   "
                   f"branches {bh:5}/{bt:<5} {pct(bh, bt):5.1f}%   {verdict}")

    lh, lt, bh, bt = total
    out.append("")
    out.append(f"Overall: lines {lh}/{lt} {pct(lh, lt):.1f} %, branches {bh}/{bt} {pct(bh, bt):.1f} % "
               f"(each needs >= {LINE_MIN:.0f} %)")
    if not lt or pct(lh, lt) < LINE_MIN or pct(bh, bt) < LINE_MIN:
        errors.append(f"overall: lines {pct(lh, lt):.1f} %, branches {pct(bh, bt):.1f} %")

    out.append("")
    out.append(f"Exclusions ({EXCLUSIONS}; test code, checkers and cover properties are not RTL)")
    out.extend(f"  {f} lines {l}: {r}" for f, l, r in excl)
    if not excl:
        out.append("  none in the RTL")

    out.append("")
    out.append("Cover points of the bound checkers (each needs a hit)")
    if not points:
        errors.append("no cover points in the data")
    misses = read_misses()
    for key, hits in sorted(points.items()):
        module, name, _ = key
        known = misses.get(name)
        out.append(f"  {module + '.' + name:58} {hits:10}  {where[key]}"
                   + (f"  KNOWN MISS: {known}" if known and not hits else ""))
        if not hits and not known:
            errors.append(f"cover point {module}.{name} ({where[key]}) never hit")
    names = {name for _, name, _ in points}
    for name in misses:
        if name not in names:
            errors.append(f"{MISSES}: {name} is no cover point")
        elif all(hits for (_, n, _), hits in points.items() if n == name):
            errors.append(f"{MISSES}: {name} is hit now; remove it from the list")

    out.append("")
    out.append("Response time per answer class, RxActive falling to TxValid, over every test "
               f"(each needs an answer, worst <= {RESPONSE_MAX} utmi_clk cycles)")
    classes = response_classes(args.specs)
    if not classes:
        errors.append("no response_cycles lines in the test logs")
    for name, (worst, count, tests) in sorted(classes.items()):
        verdict = "ok" if count and worst <= RESPONSE_MAX else "FAIL"
        if verdict != "ok":
            errors.append(f"answer class {name}: worst {worst}, {count} answers")
        out.append(f"  {name:12} worst {worst:3}  answers {count:8}  in {tests:4} tests   {verdict}")

    out.append("")
    out.append("Largest holes per unit (uncovered lines and branch arms, file:line range)")
    for unit, _ in UNITS:
        top = sorted((h for h in holes if h[0] == unit), key=lambda h: -h[1])[:8]
        out.append(f"  {unit}: " + ", ".join(f"{where} ({size})" for _, size, where in top))
    with open(os.path.join(args.out, "holes.txt"), "w") as f:
        f.writelines(f"{unit} {size} {where}\n" for unit, size, where in sorted(holes))

    report = "\n".join(out) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as f:
        f.write(report)
    print(report, end="")
    if errors:
        sys.exit("coverage: FAIL\n coverage: " + "\n coverage: ".join(errors))
    print("coverage: PASS")


if __name__ == "__main__":
    main()
