#!/usr/bin/env python3
import argparse
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

HEADER = [
    "# Deliberate test bugs: each row is a one-line fault that is applied only to a",
    "# copy of the tree, and the test target named in the row must catch it.",
    "id\tkind\tfile\tline\told\tnew\ttarget",
]
COLUMNS = ["id", "kind", "file", "line", "old", "new", "target"]
PROOF_DIR = Path("dv/mutants")
CONTROL_WORDS = re.compile(r"\b(if|case)\b|state|valid|ready|count")
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule|import\b|typedef\b|package\b|endpackage|localparam\b|"
    r"parameter\b|input\b|output\b|inout\b|logic\b|wire\b|bit\b|int\b|genvar\b|function\b|"
    r"endfunction|task\b|endtask|begin\b|end\b|endcase|else\s*begin\s*$|default:\s*begin\s*$|"
    r"\)|\.|assert\b|assume\b|cover\b|[a-z_]+\s*:\s*$)")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-\s']+?\s*(?:<=|=)(?!=))(.*)$")


def operators(text):
    # (name, old, new) faults that apply to an expression, in a fixed order
    faults = []

    def swap(name, pattern, replacement):
        match = re.search(pattern, text)
        if match:
            faults.append((name, text[:match.start()] + replacement(match) + text[match.end():]))

    swap("eq to ne", r"==", lambda m: "!=")
    swap("ne to eq", r"!=", lambda m: "==")
    swap("and to or", r"&&", lambda m: "||")
    swap("or to and", r"\|\|", lambda m: "&&")
    swap("bitwise and to or", r"(?<![&|])&(?![&=])", lambda m: "|")
    swap("bitwise or to and", r"(?<![&|])\|(?![|=])", lambda m: "&")
    swap("plus to minus", r"(?<=[\w)\]])\s*\+\s*(?=[\w(])", lambda m: m.group(0).replace("+", "-"))
    swap("minus to plus", r"(?<=[\w)\]])\s+-\s+(?=[\w(])", lambda m: m.group(0).replace("-", "+"))
    swap("less to less-equal", r"(?<![<])<(?![<=])", lambda m: "<=")
    swap("less-equal to less", r"(?<![<])<=", lambda m: "<")
    swap("greater to greater-equal", r"(?<![>])>(?![>=])", lambda m: ">=")
    swap("constant bit flip", r"\b1'b([01])\b", lambda m: "1'b" + ("1" if m.group(1) == "0" else "0"))
    swap("drop an OR term", r"\s*\|\|\s*[\w.\[\]]+(?=\s*[);])", lambda m: "")
    swap("drop an AND term", r"\s*&&\s*!?[\w.\[\]]+(?=\s*[);])", lambda m: "")
    swap("invert a condition", r"\bif\s*\((.*)\)(\s*begin)?\s*$",
         lambda m: f"if (!({m.group(1)})){m.group(2) or ''}")
    swap("drop an inversion", r"!(?!=)\s*(?=[\w(])", lambda m: "")
    return faults


def mutations(line):
    # faults on the expression side only, never on the assignment operator
    match = ASSIGNMENT.match(line)
    if match and not re.match(r"^\s*if\b", line):
        prefix, expression = match.group(1), match.group(2)
        return [(name, prefix + new) for name, new in operators(expression)]
    return operators(line)


def unit_files(unit):
    filelist = Path("rtl") / unit / (f"vb_{unit}.f" if unit == "top" else f"{unit}.f")
    files = []
    for line in filelist.read_text().splitlines():
        line = line.strip()
        if line.startswith(f"rtl/{unit}/") and line.endswith(".sv"):
            files.append(line)
    return files


def candidates(path):
    # (line number, text, kind) for every synthesized line a fault can be
    # placed on, reading the file as synthesis does, with only SYNTHESIS set,
    # and leaving out what coverage leaves out
    rows = []
    in_block = False
    depth = 0
    branches = []
    excluded = False
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        stripped = text.strip()
        directive = re.match(r"`(ifdef|ifndef|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, macro = directive.groups()
            if word in ("ifdef", "ifndef"):
                branches.append((macro == "SYNTHESIS") == (word == "ifdef"))
            elif word == "else" and branches:
                branches[-1] = not branches[-1]
            elif word == "endif" and branches:
                branches.pop()
            continue
        if "coverage_off" in stripped or "coverage_on" in stripped:
            excluded = "coverage_off" in stripped
            continue
        synthesized = all(branches) and not excluded
        if re.search(r"\balways_(ff|comb|latch)\b", text):
            in_block = True
            depth = 0
        if in_block:
            depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        code = text.split("//")[0]
        structural = re.match(r"^\s*for\b", code) or re.search(r"\bbegin\s*:\s*\w+\s*$", code)
        if synthesized and not structural and code.strip() and not SKIP_LINE.match(code) \
                and "\t" not in text:
            if mutations(code):
                control = in_block and CONTROL_WORDS.search(code)
                rows.append((number, text, "control" if control else "datapath"))
        if in_block and depth <= 0 and (stripped.endswith(";") or stripped.startswith("end")):
            in_block = False
    return rows


def shuf(lines, count, random_source):
    command = ["shuf", "-n", str(count)]
    if random_source:
        command.append(f"--random-source={random_source}")
    result = subprocess.run(command, input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def draw(args):
    table = Path(args.table)
    existing = read_table(table)
    used = {(row["file"], row["line"]) for row in existing}
    pools = {"control": [], "datapath": []}
    for unit in args.units:
        for path in unit_files(unit):
            for number, text, kind in candidates(path):
                if (path, str(number)) not in used:
                    pools[kind].append(f"{unit}\t{path}\t{number}")
    # control lines make up half of the whole table, not of each draw
    total = len(existing) + args.count
    control = sum(1 for row in existing if row["kind"] == "control")
    control_wanted = min(args.count, max(0, total - total // 2 - control))
    wanted = {"control": control_wanted, "datapath": args.count - control_wanted}
    # a unit short of control lines gives the rest to its other lines
    drawn = []
    for kind in ("control", "datapath"):
        picks = shuf(pools[kind], wanted[kind], args.random_source)
        if len(picks) < wanted[kind]:
            print(f"draw: only {len(picks)} {kind} lines available", file=sys.stderr)
            if kind == "control":
                wanted["datapath"] += wanted[kind] - len(picks)
        drawn.extend((kind, pick) for pick in picks)

    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    lines = [] if table.exists() else list(HEADER)
    for kind, pick in drawn:
        unit, path, number = pick.split("\t")
        text = Path(path).read_text().splitlines()[int(number) - 1]
        choices = mutations(text.split("//")[0].rstrip())
        names = [name for name, _ in choices]
        name = shuf(names, 1, args.random_source)[0]
        new = dict(choices)[name]
        target = args.target
        lines.append("\t".join([f"M{next_id:03d}", kind, path, number, text, new, target]))
        print(f"M{next_id:03d} {kind:8} {path}:{number} {name}")
        next_id += 1
    with table.open("a") as handle:
        handle.write("\n".join(lines) + "\n")


def make_copy(row, copy):
    # the tree without build outputs, with the row's line replaced
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    source = copy / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip("\n") != row["old"]:
        return False
    lines[number - 1] = row["new"] + "\n"
    source.write_text("".join(lines))
    return True


def clean_environment():
    # A make above this script passes its variables (BUILD among them) down
    # through MAKEFLAGS, which would send the copy's results elsewhere.
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


class Slots:
    # A make jobserver shared by every row. A row takes one slot while its
    # command runs, and the make it starts takes more for parallel compiles,
    # so a whole-design build spreads over the slots the unit rows leave.

    def __init__(self, count):
        self.read, self.write = os.pipe()
        os.write(self.write, b"+" * count)

    def take(self):
        # make 4.4 sets the shared read end non-blocking, so wait until a
        # slot is free and read again
        while True:
            try:
                if os.read(self.read, 1):
                    return
            except BlockingIOError:
                select.select([self.read], [], [])

    def give(self):
        os.write(self.write, b"+")

    def environment(self):
        env = clean_environment()
        env["MAKEFLAGS"] = f"-j --jobserver-auth={self.read},{self.write}"
        return env


SLOTS = None


def run_command(command, folder, timeout, log):
    # the return code, or None after the whole process group was stopped
    if SLOTS:
        SLOTS.take()
    try:
        with log.open("w") as handle:
            process = subprocess.Popen(
                command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                env=SLOTS.environment() if SLOTS else clean_environment(),
                pass_fds=(SLOTS.read, SLOTS.write) if SLOTS else (), start_new_session=True)
            try:
                return process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None
    finally:
        if SLOTS:
            SLOTS.give()


def known_test(name, known):
    return name in known or re.sub(r"_s\d+$", "", name) in known


RUNTIME = None


def run_test(copy, test, timeout):
    # the status of one test in the copy, or None after a wall-clock time-out
    command = ["make", "test-results", f"SELECTED={test}", "BUILD=build"]
    if RUNTIME:
        command.append(f"SHARED_RUNTIME={RUNTIME}")
    log = copy / f"mutant.{test}.log"
    if run_command(command, copy, timeout, log) is None:
        return None
    result = copy / "build/results" / f"{test}.result"
    return result.read_text().strip() if result.exists() else "FAIL not run"


def verdict(status):
    # A build error or a time-out is no kill, the cycle watchdog is one.
    if status is None:
        return "timeout", "no result within the time limit"
    if status == "FAIL not run":
        return "no result", "the test wrote no result, check its name"
    if status == "FAIL build":
        return "no-build", "the test did not build"
    if status == "FAIL timeout":
        return "timeout", "the test ran out of wall-clock time"
    if status.startswith("FAIL"):
        return "killed", status
    return "survived", "the test passed"


def run_one(row, work, timeout, known):
    copy = work / row["id"]
    if not make_copy(row, copy):
        return "line gone", "the line no longer matches the table"
    test = row["target"]
    if known_test(test, known):
        return "no test", f"{test} is a known issue, so it is no evidence"
    status, detail = verdict(run_test(copy, test, timeout))
    return status, f"{test}: {detail}"


def finish_row(row, work, args, known):
    start = time.monotonic()
    status, detail = run_one(row, work, args.timeout, known)
    if status == "survived" and proof_files(row):
        status, detail = prove_one(row, work, 1, args.proof_timeout)
    if status == "survived" and f"mutant:{row['id']}" in known:
        status, detail = "waived", known[f"mutant:{row['id']}"]
    if status in ("killed", "equivalent") and not args.keep:
        shutil.rmtree(work / row["id"], ignore_errors=True)
    return status, detail, round(time.monotonic() - start)


def run(args):
    rows = read_table(Path(args.table))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: no rows to run")
        return 1
    known = read_known()
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    counts = {}
    report = {}
    listed = subprocess.run(["make", "-s", "list-tests"], capture_output=True, text=True,
                            env=clean_environment()).stdout.split()
    for row in [row for row in rows if row["target"] not in listed]:
        rows.remove(row)
        counts["no test"] = counts.get("no test", 0) + 1
        print(f"{row['id']} no test    {row['target']} is not a test of make test", flush=True)
    # longest first, from the last run's times, whole-design targets first
    # when there are none
    last_seconds = {}
    if (work / "results.tsv").exists():
        for line in (work / "results.tsv").read_text().splitlines():
            fields = line.split("\t")
            if len(fields) > 2 and fields[2].isdigit():
                last_seconds[fields[0]] = int(fields[2])
    table_order = list(rows)
    rows.sort(key=lambda row: (row["id"] not in last_seconds, row["target"].startswith("tb_"),
                               last_seconds.get(row["id"], 0)), reverse=True)
    # one Verilator runtime for every copy
    global SLOTS, RUNTIME
    runtime = work / "runtime/sim/verilated_runtime"
    subprocess.run(["make", f"BUILD={work / 'runtime'}", f"{runtime}/build.rc"],
                   env=clean_environment(), stdout=subprocess.DEVNULL, check=False)
    if (runtime / "build.rc").exists():
        RUNTIME = runtime
    SLOTS = Slots(args.jobs)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(finish_row, row, work, args, known): row for row in rows}
        for future in as_completed(futures):
            row = futures[future]
            status, detail, seconds = future.result()
            counts[status] = counts.get(status, 0) + 1
            report[row["id"]] = f"{row['id']}\t{status}\t{seconds}\t{detail}"
            print(f"{row['id']} {status:10} {seconds:5d} s {row['file']}:{row['line']} {detail}",
                  flush=True)
    (work / "results.tsv").write_text("".join(report[row["id"]] + "\n" for row in table_order))
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    return 0 if set(counts) <= {"killed", "equivalent", "waived"} else 1


def find(args):
    # Runs each row's candidate tests one at a time, cheapest build first, and
    # prints the first test that kills it, for the target column.
    rows = [row for row in read_table(Path(args.table)) if row["id"] in args.ids]
    known = read_known()
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    def search(row):
        copy = work / f"{row['id']}_find"
        if not make_copy(row, copy):
            return row, "line gone", ""
        for test in args.tests:
            if known_test(test, known):
                continue
            status, detail = verdict(run_test(copy, test, args.timeout))
            if status == "killed":
                shutil.rmtree(copy, ignore_errors=True)
                return row, test, detail
        return row, "survived", ", ".join(args.tests)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, test, detail in pool.map(search, rows):
            print(f"{row['id']}\t{test}\t{detail}", flush=True)
    return 0


def read_known():
    known = {}
    known_file = Path("dv/known_issues.txt")
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def proof_files(row):
    return sorted(PROOF_DIR.glob(f"{row['id']}.eqy")) + sorted(PROOF_DIR.glob(f"{row['id']}.sby"))


def prove_one(row, work, jobs, timeout):
    # Each proof file is a template: @TREE@ is this tree, @MUTANT@ the copy
    # with the row applied and @RENAMED@ the mutated file with its module
    # renamed to <name>_mutant, for miters that hold both designs.
    folder = work / f"{row['id']}_proof"
    copy = folder / "tree"
    if not make_copy(row, copy):
        return "line gone", "the line no longer matches the table"
    renamed = folder / Path(row["file"]).name
    renamed.write_text(re.sub(r"^(\s*module\s+)(\w+)", r"\1\2_mutant",
                              (copy / row["file"]).read_text(), count=1, flags=re.M))
    details = []
    for template in proof_files(row):
        config = folder / template.name
        config.write_text(template.read_text()
                          .replace("@TREE@", str(Path.cwd().resolve()))
                          .replace("@MUTANT@", str(copy.resolve()))
                          .replace("@RENAMED@", str(renamed.resolve())))
        output = folder / template.stem
        tool = "eqy" if template.suffix == ".eqy" else "sby"
        command = [tool, "-f", "-d", str(output), config.name]
        if tool == "eqy":
            command[1:1] = ["-j", str(jobs)]
        log = folder / f"{template.stem}.log"
        code = run_command(command, folder, timeout, log)
        # sby writes its result into status, eqy leaves an empty file named after it
        status_file = output / "status"
        marks = [name for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")
                 if (output / name).exists()]
        if status_file.exists() and status_file.read_text().split():
            status = status_file.read_text().split()[0]
        else:
            status = marks[0] if len(marks) == 1 else "no status"
        if code is None:
            status = f"no result within {timeout} s"
        if code != 0 or status != "PASS":
            return "survived", f"{template.name} did not pass ({status}), see {log}"
        details.append(template.name)
    return "equivalent", "proved by " + ", ".join(details)


def prove(args):
    rows = [row for row in read_table(Path(args.table)) if proof_files(row)]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: no proofs to run")
        return 1
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    failed = 0
    for row in rows:
        status, detail = prove_one(row, work, args.jobs, args.proof_timeout)
        failed += status != "equivalent"
        print(f"{row['id']} {status:10} {row['file']}:{row['line']} {detail}", flush=True)
    print(f"mutants: {len(rows) - failed} proved, {failed} not proved")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="dv/mutants.tsv")
    draw_parser.add_argument("--units", nargs="+", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--target", required=True)
    draw_parser.add_argument("--random-source")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="dv/mutants.tsv")
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--proof-timeout", type=int, default=1800)
    run_parser.add_argument("--keep", action="store_true")
    find_parser = commands.add_parser("find")
    find_parser.add_argument("--table", default="dv/mutants.tsv")
    find_parser.add_argument("--work", default="build/mutants")
    find_parser.add_argument("--ids", nargs="+", required=True)
    find_parser.add_argument("--tests", nargs="+", required=True)
    find_parser.add_argument("--jobs", type=int, default=2)
    find_parser.add_argument("--timeout", type=int, default=1800)
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("--table", default="dv/mutants.tsv")
    prove_parser.add_argument("--work", default="build/mutants")
    prove_parser.add_argument("--ids", nargs="*")
    prove_parser.add_argument("--jobs", type=int, default=2)
    prove_parser.add_argument("--proof-timeout", type=int, default=1800)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove(args)
    if args.command == "find":
        return find(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
