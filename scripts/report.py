#!/usr/bin/env python3
import argparse
import glob
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


class Known:
    # a listed failure: the status of the run and a pattern that every
    # failure line of its log matches
    def __init__(self, status, pattern, reason):
        self.status = status
        self.pattern = pattern
        self.reason = reason

    def __str__(self):
        return self.reason


KNOWN_LINE = re.compile(r'^(\S+)\s+"([^"]*)"\s+"([^"]*)"\s+(\S.*)$')


def read_known_issues(path):
    # A cover point or a surviving mutant is listed with its reason alone,
    # because it fails in one way only. Every test and proof gives its status
    # and the pattern of its failure lines in double quotes ahead of the reason.
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith(("cover:", "mutant:")):
            name, _, reason = line.partition(" ")
            if not reason.strip():
                raise SystemExit(f"known issues: {path}:{number} gives no reason")
            known[name] = Known(None, None, reason.strip())
            continue
        match = KNOWN_LINE.match(line)
        if not match:
            raise SystemExit(f"known issues: {path}:{number} is not name \"status\" \"pattern\" reason")
        name, status, pattern, reason = match.groups()
        try:
            known[name] = Known(status, re.compile(pattern), reason)
        except re.error as error:
            raise SystemExit(f"known issues: {path}:{number} has a bad pattern: {error}")
    return known


def known_reason(known, test):
    if test in known:
        return known[test]
    build = re.sub(r"_s\d+$", "", test)
    return known.get(build)


# Lines of a test log that report a failure: the testbench's ERROR lines and
# the simulator's errors, failed assertions and fatal stops. The simulator's
# own line for the stop that ends a run after a failed $error only repeats it.
FAILURE_LINE = re.compile(r"^ERROR |%Error|%Fatal")
STOP_LINE = re.compile(r"%Error: \S+: Verilog \$stop$")


def failure_lines(log):
    lines = []
    for line in log.read_text(errors="replace").splitlines() if log.exists() else []:
        if not FAILURE_LINE.search(line):
            continue
        if lines and STOP_LINE.search(line):
            continue
        lines.append(line.strip())
    return lines


def unlisted_failure(entry, status, lines):
    # why a failed run is not the failure its line names, or None when it is
    if status != entry.status:
        return f"status is not the listed \"{entry.status}\""
    if not lines:
        return "no failure line in the log"
    for line in lines:
        if not entry.pattern.search(line):
            return f"failure line not listed: {line}"
    return None


def model_results(results):
    # pytest exit codes other than 0 and 1 mean the run itself broke
    rows = []
    code_file = results / "model.rc"
    xml_file = results / "model.xml"
    code = int(code_file.read_text().strip()) if code_file.exists() else 2
    if xml_file.exists():
        for case in ElementTree.parse(xml_file).getroot().iter("testcase"):
            name = "model:" + case.get("classname", "") + "::" + case.get("name", "")
            failed = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            if skipped:
                rows.append((name, "FAIL skipped"))
            else:
                rows.append((name, "FAIL" if failed else "PASS"))
    if code not in (0, 1) or not rows:
        rows.append(("model:pytest", f"FAIL pytest exit {code}, see {results}/model.log"))
    return rows


def report_tests(args):
    results = Path(args.results)
    known = read_known_issues(Path(args.known))
    rows = []
    for test in args.tests:
        result = results / f"{test}.result"
        status = result.read_text().strip() if result.exists() else "FAIL not run"
        rows.append((test, status))
    if args.model:
        rows.extend(model_results(Path(args.model)))

    passed = failed = blocking = 0
    for test, status in rows:
        entry = known_reason(known, test)
        if status == "PASS":
            passed += 1
            note = "  (listed as a known issue but passes)" if entry else ""
            print(f"PASS    {test}{note}")
            continue
        failed += 1
        log = results / f"{test}.log"
        other = unlisted_failure(entry, status, failure_lines(log)) if entry else None
        if entry and other is None:
            print(f"KNOWN   {test}: {status}, known issue: {entry.reason}")
        elif entry:
            blocking += 1
            print(f"FAIL    {test}: {status}, listed but failed otherwise ({other}), log {log}")
        else:
            blocking += 1
            print(f"FAIL    {test}: {status}, log {log}")
    print_timing(results, [test for test, _ in rows])
    print(f"test: {passed} passed, {failed} failed")
    return 1 if blocking else 0


def read_times(path):
    # wall, user and system seconds summed over the lines of a .time file,
    # and the build named on them
    wall = cpu = 0.0
    build = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) < 3:
            continue
        try:
            wall += float(fields[0])
            cpu += float(fields[1]) + float(fields[2])
        except ValueError:
            continue
        if len(fields) > 3:
            build = fields[3]
    return wall, cpu, build


def test_times(results):
    # {test: (wall, cpu, build)} and {build: (wall, cpu)} of the last run
    tests = {path.stem: read_times(path) for path in results.glob("*.time")}
    builds = {}
    for path in (results.parent / "sim").glob("*/build.time"):
        wall, cpu, _ = read_times(path)
        builds[path.parent.name] = (wall, cpu)
    return tests, builds


def print_timing(results, names):
    # CPU time and the longest chain of one build and one run, which bounds
    # the wall time of the target however many cores it has
    tests, builds = test_times(results)
    timed = [name for name in names if name in tests]
    if not timed:
        return
    used = ({tests[name][2] for name in timed} | {"verilated_runtime"}) & set(builds)
    build_cpu = sum(builds[build][1] for build in used)
    run_cpu = sum(tests[name][1] for name in timed)
    chains = sorted(((builds.get(tests[name][2], (0.0, 0.0))[0] + tests[name][0], name)
                     for name in timed), reverse=True)
    longest = sorted(((tests[name][0], name) for name in timed), reverse=True)[:8]
    slowest = sorted(((builds[build][0], build) for build in used), reverse=True)[:4]
    print(f"timing: {len(timed)} of {len(names)} tests timed, {len(used)} builds, "
          f"CPU {build_cpu / 60:.1f} min in builds and {run_cpu / 60:.1f} min in runs")
    print(f"timing: longest chain {chains[0][0] / 60:.1f} min, "
          f"build {tests[chains[0][1]][2]} then {chains[0][1]}")
    print("timing: longest runs " + ", ".join(f"{name} {wall:.0f} s" for wall, name in longest))
    print("timing: longest builds " + ", ".join(f"{build} {wall:.0f} s" for wall, build in slowest))


def order_tests(args):
    # Longest build and run first, from the times of the last run. A test
    # with no time yet goes first, top-level measurements ahead of the
    # other top-level tests and those ahead of the units.
    tests, builds = test_times(Path(args.results))

    def cost(indexed):
        index, name = indexed
        if name not in tests:
            rank = 2 if name.startswith("tb_measure") else 1 if name.startswith("tb_") else 0
            return (1, rank, -index)
        wall, _, build = tests[name]
        return (0, builds.get(build, (0.0, 0.0))[0] + wall, -index)

    print(" ".join(name for _, name in sorted(enumerate(args.tests), key=cost, reverse=True)))
    return 0


def read_points(path):
    # one record per coverage point of verilator_coverage --write
    points = []
    for line in Path(path).read_text().splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        points.append((fields, int(count)))
    return points


def conditional_blocks(name, kind, macro):
    # First and last line of the branch of every `ifdef or `ifndef on the
    # macro. An `else or `elsif ends the branch, because the lines after it
    # are built when the macro is in the other state.
    blocks, stack = [], []
    for number, text in enumerate(Path(name).read_text().splitlines(), 1):
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if not directive:
            continue
        word = directive.group(1)
        if word in ("ifdef", "ifndef"):
            matches = word == kind and directive.group(2) == macro
            stack.append([number if matches else None])
        elif stack and stack[-1][0] is not None:
            blocks.append((stack[-1][0], number))
            stack[-1][0] = None
        if word == "endif" and stack:
            stack.pop()
    return blocks


def read_exclusions(path):
    # Either a file, first-last and a reason, where the range must still cover
    # a whole conditional block, so an edit that moves the block fails here.
    # Or a file pattern, ifdef:MACRO or ifndef:MACRO and a reason, which
    # covers every such block in the matching files.
    ranges = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name, span, reason = (line.split(None, 2) + ["", ""])[:3]
        if ":" in span:
            kind, _, macro = span.partition(":")
            files = sorted(glob.glob(name, recursive=True))
            if not reason or kind not in ("ifdef", "ifndef") or not macro or not files:
                raise SystemExit(f"coverage: exclusion {path}:{number} matches no file or is malformed")
            for match in files:
                ranges.setdefault(match, []).extend(conditional_blocks(match, kind, macro))
            continue
        first, _, last = span.partition("-")
        source = Path(name).read_text().splitlines() if Path(name).exists() else []
        if not reason or not first.isdigit() or not last.isdigit() or int(last) > len(source) \
                or not source[int(first) - 1].lstrip().startswith("`if") \
                or not source[int(last) - 1].lstrip().startswith("`endif"):
            raise SystemExit(f"coverage: exclusion {path}:{number} does not match {name}")
        ranges.setdefault(name, []).append((int(first), int(last)))
    return ranges


def report_coverage(args):
    points = read_points(args.data)
    excluded = read_exclusions(args.exclusions)
    lines, arms, bins, illegal = {}, {}, {}, {}
    skipped = 0
    for fields, count in points:
        name, kind = fields.get("f", ""), fields.get("t", "")
        if kind == "covergroup":
            key = fields.get("h", "").replace("__vlAnonCG_", "")
            if fields.get("bin_type") in ("illegal", "ignore"):
                illegal[key] = illegal.get(key, 0) + count
            else:
                bins[key] = bins.get(key, 0) + count
            continue
        if kind == "user":
            key = f"{fields.get('o', '')} ({name}:{fields.get('l')})"
            bins[key] = bins.get(key, 0) + count
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        number = int(fields["l"])
        if any(first <= number <= last for first, last in excluded.get(name, [])):
            skipped += 1
            continue
        if kind == "line":
            for span in fields.get("S", str(number)).split(","):
                first, _, last = span.partition("-")
                for covered in range(int(first), int(last or first) + 1):
                    lines[(name, covered)] = max(lines.get((name, covered), 0), count)
        else:
            key = (name, number, fields.get("n", ""), fields.get("o", ""))
            arms[key] = max(arms.get(key, 0), count)
    results = Path(args.results)
    known = read_known_issues(Path(args.known)) if args.known else {}
    without = [test for test in args.tests if not (results / f"{test}.dat").exists()]
    print(f"coverage data: {len(args.tests) - len(without)} of {len(args.tests)} tests")
    # a listed test that fails may end before it writes its data
    for test in without:
        listed = known_reason(known, test)
        print(f"  no data from {test}" + (", listed as a known issue" if listed else ""))
    without = [test for test in without if not known_reason(known, test)]
    if not lines or not arms:
        print("coverage: no RTL line or branch points in the coverage data")
        return 1
    if not bins:
        print("coverage: no cover points in the coverage data")
        return 1

    # per unit folder of rtl/
    units = sorted({key[0].split("/")[1] for key in list(lines) + list(arms)})
    print(f"{'unit':10} {'lines hit':>20} {'branch arms hit':>22}")
    for unit in units + ["total"]:
        row = f"{unit:10}"
        for table in (lines, arms):
            counts = [count for key, count in table.items()
                      if unit == "total" or key[0].split("/")[1] == unit]
            hit = sum(1 for count in counts if count > 0)
            percent = 100.0 * hit / len(counts) if counts else 0.0
            row += f" {hit:6} of {len(counts):<6} {percent:5.1f}%"
        print(row)
    print(f"excluded points: {skipped} in {sum(len(r) for r in excluded.values())} ranges "
          f"of {args.exclusions}")

    # every bin of the test plan's covergroups must be hit, and no illegal bin
    missed = sorted(key for key, count in bins.items() if count == 0)
    print(f"cover points: {len(bins) - len(missed)} of {len(bins)} bins hit")
    for key in missed:
        reason = known.get(f"cover:{key}")
        print(f"  missed {key}" + (f", known issue: {reason}" if reason else ""))
    missed = [key for key in missed if f"cover:{key}" not in known]
    hit_illegal = sorted(key for key, count in illegal.items() if count > 0)
    for key in hit_illegal:
        print(f"  illegal bin hit {key}")
    if args.uncovered:
        with open(args.uncovered, "w") as out:
            for (name, number), count in sorted(lines.items()):
                if count == 0:
                    out.write(f"line {name}:{number}\n")
            for (name, number, _, comment), count in sorted(arms.items()):
                if count == 0:
                    out.write(f"branch {name}:{number} {comment}\n")
    line_percent = 100.0 * sum(1 for count in lines.values() if count) / len(lines)
    arm_percent = 100.0 * sum(1 for count in arms.values() if count) / len(arms)
    print(f"coverage: lines {line_percent:.1f}%, branch arms {arm_percent:.1f}%, "
          f"{len(missed)} bins missed (minimum {args.minimum}%)")
    passed = line_percent >= args.minimum and arm_percent >= args.minimum and not missed \
        and not hit_illegal
    return 0 if passed and not without else 1


def report_synth(args):
    directory = Path(args.dir)
    stat = (directory / "stat.txt").read_text() if (directory / "stat.txt").exists() else ""
    timing = (directory / "timing.txt").read_text() if (directory / "timing.txt").exists() else ""
    cells = re.findall(r"^\s*(\d+)\s+(?:[-\d.E+]+\s+)?cells$", stat, re.M) or \
        re.findall(r"Number of cells:\s+(\d+)", stat)
    area = re.findall(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", stat)
    slack = re.findall(r"^worst slack max (\S+)", timing, re.M)
    lines = [f"unit: {args.unit}", f"file lists: {args.filelist}",
             f"parameters: {args.params or 'defaults'}", "corner: ASAP7 RVT SS, clock 1875 ps"]
    missing = []
    if cells:
        lines.append(f"cells: {cells[-1]}")
    else:
        missing.append("cells")
    if area:
        lines.append(f"area: {area[-1]} um2")
    else:
        missing.append("area")
    if slack and slack[-1] not in ("INF", "-INF"):
        lines.append(f"worst setup slack: {float(slack[-1]):.1f} ps")
    else:
        missing.append("worst setup slack")
    path = re.search(r"^Startpoint:.*?slack \(\w+\)", timing, re.M | re.S)
    if path:
        lines.append("critical path:")
        lines.extend("  " + line for line in path.group(0).splitlines())
    else:
        missing.append("critical path")
    units = directory / "units.txt"
    rows = [line.split("\t") for line in units.read_text().splitlines()[1:]] if units.exists() else []
    parts = [row for row in rows if row[0] and row[0].count("/") < 2]
    if rows:
        lines.append("worst setup slack by instance, ps, endpoints, failing, worst endpoint:")
        lines.extend(f"  {row[0]:40} {row[1]:>9} {row[2]:>7} {row[3]:>7}  {row[4]}" for row in parts)
    else:
        missing.append("slack by instance")
    (directory / "report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines[:7]))
    for row in parts:
        if "/" not in row[0]:
            print(f"  {row[0]:40} {row[1]:>9} ps, {row[3]} of {row[2]} endpoints failing")
    if missing:
        print(f"synth: report is missing {', '.join(missing)}")
        return 1
    print(f"synth: report in {directory}/report.txt")
    return 0


def proof_name(sby):
    # the proof as the known issues name it, and its build folder name
    proof = Path(sby).with_suffix("").relative_to("dv/formal").as_posix()
    return proof, proof.replace("/", "__")


def proof_method(sby):
    # the method and depth a proof states, from its .sby options and engine
    text = Path(sby).read_text()
    mode = re.search(r"^mode\s+(\w+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    engine = re.search(r"^\[engines\]\s*\n\s*(.+)$", text, re.M)
    mode = mode.group(1) if mode else "?"
    depth = int(depth.group(1)) if depth else 20
    engine = engine.group(1).strip() if engine else "?"
    if mode == "bmc":
        return f"bounded, {depth} cycles from reset ({engine})"
    if "pdr" in engine:
        return f"unbounded ({engine})"
    if mode == "prove":
        return f"k-induction at depth {depth} ({engine})"
    return f"{mode}, depth {depth} ({engine})"


def order_proofs(args):
    # Longest first, by the seconds of the last run. A proof with no time yet
    # goes first, those with a time limit of their own ahead of the others,
    # because a proof that is left undecided runs until its limit, and then
    # the deepest.
    def cost(indexed):
        index, sby = indexed
        _, name = proof_name(sby)
        seconds = Path(args.results) / f"{name}.seconds"
        words = seconds.read_text().split() if seconds.exists() else []
        if words and words[0].isdigit():
            return (0, int(words[0]), 0, -index)
        text = Path(sby).read_text()
        limit = re.search(r"^timeout\s+(\d+)", text, re.M)
        depth = re.search(r"^depth\s+(\d+)", text, re.M)
        return (1, int(limit.group(1)) if limit else 0, int(depth.group(1)) if depth else 0, -index)

    print(" ".join(sby for _, sby in sorted(enumerate(args.proofs), key=cost, reverse=True)))
    return 0


def report_formal(args):
    known = read_known_issues(Path(args.known))
    blocking = passed = listed = 0
    for sby in args.proofs:
        proof, name = proof_name(sby)
        status_file = Path(args.results) / name / "status"
        words = status_file.read_text().split() if status_file.exists() else []
        status = words[0] if words else "no status"
        entry = known.get(f"formal:{proof}")
        method = proof_method(sby)
        log = Path(args.results) / f"{name}.log"
        if status == "PASS":
            passed += 1
            note = "  (listed as a known issue but passes)" if entry else ""
            print(f"PASS    {sby}: {method}{note}")
        elif entry and status == entry.status and any(
                entry.pattern.search(line) for line in
                (log.read_text(errors="replace").splitlines() if log.exists() else [])):
            listed += 1
            print(f"KNOWN   {sby}: {status}, {method}, known issue: {entry.reason}")
        elif entry:
            blocking += 1
            print(f"FAIL    {sby}: {status}, {method}, listed but failed otherwise "
                  f"(not \"{entry.status}\" with a line of the listed pattern), log {log}")
        else:
            blocking += 1
            print(f"FAIL    {sby}: {status}, {method}, log {log}")
    print(f"formal: {passed} passed, {listed} failed and listed, {blocking} failed")
    return 1 if blocking else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    test = commands.add_parser("test")
    test.add_argument("--results", required=True)
    test.add_argument("--known", required=True)
    test.add_argument("--model")
    test.add_argument("tests", nargs="*")
    coverage = commands.add_parser("coverage")
    coverage.add_argument("--data", required=True)
    coverage.add_argument("--exclusions", required=True)
    coverage.add_argument("--uncovered")
    coverage.add_argument("--results", required=True)
    coverage.add_argument("tests", nargs="*")
    coverage.add_argument("--minimum", type=float, default=90.0)
    coverage.add_argument("--known")
    formal = commands.add_parser("formal")
    formal.add_argument("--results", required=True)
    formal.add_argument("--known", required=True)
    formal.add_argument("proofs", nargs="*")
    formal_order = commands.add_parser("formal-order")
    formal_order.add_argument("--results", required=True)
    formal_order.add_argument("proofs", nargs="*")
    order = commands.add_parser("order")
    order.add_argument("--results", required=True)
    order.add_argument("tests", nargs="*")
    synth = commands.add_parser("synth")
    synth.add_argument("--dir", required=True)
    synth.add_argument("--unit", required=True)
    synth.add_argument("--filelist", default="")
    synth.add_argument("--params", default="")
    args = parser.parse_args()
    handlers = {"test": report_tests, "coverage": report_coverage, "synth": report_synth,
                "formal": report_formal, "formal-order": order_proofs,
                "order": order_tests}
    sys.exit(handlers[args.command](args))


if __name__ == "__main__":
    main()
