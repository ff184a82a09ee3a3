#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run deliberate one-line RTL faults
# ============================================================================
"""Draw and run the mutant table.

The faults in the table are deliberate test bugs. Each is applied to a copy of
the RTL in the build folder, never to rtl/, and the named test must fail on
it. A failure counts as a kill only when the simulator itself reports an
error (a check, an assertion or the testbench's cycle watchdog); a build error
or a wall-clock time-out is not a kill.

draw: picks lines with shuf, half in control logic, and one operator from the
fixed list for each, and appends rows to the table. A file may be given as
path:first-last to draw on those lines only, --since keeps the lines changed
after a revision, and --exclude path=regex drops the lines of that file that
match. Rows are never rewritten, and a row leaves only when it does not build
or its line is gone.
run: checks that each row names a test of regress.list or unit.list, runs each
distinct test once on an unmutated copy, which must pass, then applies each
row to a copy and runs its test. A survivor whose waiver reads "equivalent" is
then checked with eqy, the module holding the line against its mutated copy
at one build, and only a PASS makes it proved. A waiver that reads
"equivalent in name cut at pattern" checks the enclosing module of that name
instead, with the changed instance flattened into it and named only on the
nets that match the pattern.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import zlib

from run_tests import cfg_of, outcome, seed_of

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("add-to-sub", r"(?<=\w|\)|\]) \+ (?=\w|\(|\{)", " - "),
    ("sub-to-add", r"(?<=\w|\)|\]) - (?=\w|\(|\{)", " + "),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("ashr-to-shr", r">>>", ">>"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
]

CONTROL_HINTS = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||\bstate\b|<= 1'b|valid|pending|busy|start|enable")
SKIP = re.compile(r"^\s*(//|`|for \(|assert|assume|cover|a_\w+\s*:|else \$error|\$error|localparam|parameter|typedef|"
                  r"input|output|logic|module|endmodule|import|default)")

FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# at most two rows of the table may be waived
MAX_WAIVERS = 2

# equivalence proof of a survivor
PREPARE = """\
read_slang -D CHG_BUILD={cfg} -f {filelist} --top {top} --keep-hierarchy
hierarchy -top {instance}
rename -top {module}
prep -top {module}
memory_map
opt_clean
rename -hide w:* t:$*dff* %co:+[Q] w:* %i %d
write_rtlil {output}
"""

PROOF = """\
[gold]
read_rtlil {gold}
{commands}

[gate]
read_rtlil {gate}
{commands}

[collect *]
group * \\1

[strategy sby]
use sby
depth 4
engine smtbmc yices
"""


def unit_of(path):
    # the parts of the error former, the engine and the register file belong to their unit
    name = os.path.basename(path)[len("chg_"):-len(".sv")]
    for unit in ("error", "adapt", "regs"):
        if name.startswith(unit + "_"):
            return unit
    return {"lane_fir": "correct"}.get(name, name)


def first_match(pattern, code):
    # a match inside a width cast such as (W + 1)'(x) changes a width, not logic
    for match in re.finditer(pattern, code):
        rest = code[match.end():]
        close = rest.find(")")
        if close >= 0 and rest[close + 1:].lstrip()[:1] in ("'", "{") and "(" not in rest[:close]:
            continue
        return match
    return None


def candidates(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = []
    reset_depth = 0
    in_formal = False
    for index, line in enumerate(lines):
        if "`ifndef SYNTHESIS" in line:
            break
        # proof-only checks are not simulated
        if "`ifdef FORMAL" in line:
            in_formal = True
        if in_formal:
            in_formal = "`endif" not in line
            continue
        code = line.split("//", 1)[0]
        if re.search(r"if \(!rst_n\)", code):
            reset_depth = len(re.findall(r"\bbegin\b", code))
            continue

        # reset values, up to the end that closes the reset branch
        if reset_depth:
            for token in re.finditer(r"\b(begin|end)\b", code):
                reset_depth += 1 if token.group(1) == "begin" else -1
                if not reset_depth:
                    code = code[token.end():]
                    break
            if reset_depth:
                continue
        if not code.strip() or SKIP.match(code):
            continue
        for name, pattern, _ in OPERATORS:
            if first_match(pattern, code):
                kind = "control" if CONTROL_HINTS.search(code) else "data"
                found.append((index + 1, kind))
                break
    return found


def changed_since(path, revision):
    # lines whose last change is not part of revision
    blame = subprocess.run(["git", "blame", "--line-porcelain", path], capture_output=True, text=True,
                           check=True).stdout
    older = {}
    changed = set()
    for match in re.finditer(r"^([0-9a-f]{40}) \d+ (\d+)", blame, re.M):
        commit, line = match.groups()
        if commit not in older:
            older[commit] = subprocess.run(["git", "merge-base", "--is-ancestor", commit, revision],
                                           capture_output=True).returncode == 0
        if not older[commit]:
            changed.add(int(line))
    return changed


def shuffled(items, count, seed_name):
    text = "\n".join(items) + "\n"
    with tempfile.NamedTemporaryFile(prefix="mutant_seed_") as source:
        source.write((seed_name.encode() * 4096)[:65536])
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"], input=text,
                                capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    specs = [re.fullmatch(r"(.+?)(?::(\d+)-(\d+))?", spec).groups() for spec in args.files]
    excludes = [item.split("=", 1) for item in args.exclude]
    for path, _ in excludes:
        if path not in [spec[0] for spec in specs]:
            sys.exit(f"--exclude names {path}, which is not drawn on")
    if args.since and subprocess.run(["git", "rev-parse", "--verify", "--quiet", args.since + "^{commit}"],
                                     capture_output=True).returncode:
        sys.exit(f"--since: no revision {args.since}")

    pools = {"control": [], "data": []}
    for path, first, last in specs:
        with open(path) as handle:
            text = handle.read().split("\n")
        changed = changed_since(path, args.since) if args.since else None
        for line, kind in candidates(path):
            if first and not int(first) <= line <= int(last):
                continue
            if changed is not None and line not in changed:
                continue
            if any(name == path and re.search(pattern, text[line - 1]) for name, pattern in excludes):
                continue
            if (path, str(line)) not in taken:
                pools[kind].append(f"{path}:{line}")
    half = args.count // 2
    picks = [(entry, "control") for entry in shuffled(pools["control"], half, args.seed_name + "-control")]
    picks += [(entry, "data") for entry in shuffled(pools["data"], args.count - half, args.seed_name + "-data")]
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for entry, kind in picks:
        path, line = entry.rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().split("\n")[int(line) - 1]
        code = text.split("//", 1)[0]
        applicable = [op for op in OPERATORS if first_match(op[1], code)]
        name, pattern, replacement = applicable[zlib.crc32(entry.encode()) % len(applicable)]
        match = first_match(pattern, code)
        new = code[:match.start()] + replacement + code[match.end():] + text[len(code):]
        rows.append({"id": f"M{next_id:02d}", "unit": unit_of(path), "file": path, "line": line, "kind": kind,
                     "operator": name, "old": text.strip(), "new": new.strip(),
                     "test": args.tests.get(unit_of(path), ""), "waiver": ""})
        next_id += 1
    write_table(args.table, rows)


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [row for row in csv.DictReader(line for line in handle if not line.startswith("#"))]


HEADER = ("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the RTL\n"
          "# in the build folder and run against its test, which must fail. Drawn by\n"
          "# scripts/mutants.py draw. Later draws only add rows, and a row leaves only\n"
          "# when it does not build or its line is gone.\n")


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def flatten(filelist, seen=None):
    words = []
    with open(filelist) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            for word in line.split():
                if word == "-f":
                    continue
                if word.endswith(".f"):
                    words += flatten(word)
                else:
                    words.append(word)
    return words


def locate(lines, row):
    # the recorded line, or the nearest line that still reads exactly the same
    index = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def module_at(lines, index):
    names = [re.match(r"\s*module\s+(\w+)", line) for line in lines[:index + 1]]
    return [name.group(1) for name in names if name][-1]


def rtlil_modules(path):
    # module texts without their source locations, which differ between copies
    modules = {}
    name = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                name = line.split()[1]
                modules[name] = []
            elif name and "attribute \\src" not in line:
                modules[name].append(line)
            if line.startswith("end"):
                name = None
    return modules


def escape(name):
    return re.sub(r"([][$*?\\])", r"\\\1", name)


def yosys_run(script, log):
    with open(log + ".ys", "w") as handle:
        handle.write(script)
    result = subprocess.run(["yosys", "-q", "-l", log, log + ".ys"], capture_output=True, text=True)
    return result.returncode == 0


def end_session(session):
    # make and the solvers run in process groups of their own inside the session
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            try:
                os.kill(int(entry), signal.SIGKILL)
            except ProcessLookupError:
                pass


def prove(module, cut, work, args):
    # The gold side reads rtl/ as it is and the gate side the mutated copy.
    # Names are kept only on ports and register outputs, so eqy cuts the
    # design at registers and never between the mutated line and its uses.
    # Each named net is one partition with all its bits. One partition for
    # the whole module left the proof of the register file running past
    # 300 s, and one per bit multiplies the solver runs.
    proof = os.path.join(work, "proof")
    shutil.rmtree(proof, ignore_errors=True)
    os.makedirs(proof)
    lists = {}
    for side, root in (("gold", os.path.abspath(".")), ("gate", work)):
        lists[side] = os.path.join(proof, side + ".f")
        with open(lists[side], "w") as handle:
            for word in flatten(args.rtl_list):
                if word.startswith("+incdir+"):
                    word = "+incdir+" + os.path.join(root, word[len("+incdir+"):])
                else:
                    word = os.path.join(root, word)
                handle.write(word + "\n")
    cfg = cfg_of(args.proof_build)

    listing = os.path.join(proof, "modules.txt")
    script = f"read_slang -D CHG_BUILD={cfg} -f {lists['gold']} --top {args.rtl_top} --keep-hierarchy\n" \
             f"tee -q -o {listing} ls\n"
    if not yosys_run(script, os.path.join(proof, "list.log")):
        return "not proved: the design does not read"
    with open(listing) as handle:
        instances = [word for word in handle.read().split() if word == module or word.startswith(module + "$")]
    if not instances:
        return f"not proved: no instance of {module}"

    for number, instance in enumerate(instances):
        designs = {}
        for side in ("gold", "gate"):
            designs[side] = os.path.join(proof, f"{side}_{number}.il")
            script = PREPARE.format(cfg=cfg, filelist=lists[side], top=args.rtl_top, instance="\\" + instance,
                                    module=module, output=designs[side])
            if not yosys_run(script, os.path.join(proof, f"{side}_{number}.log")):
                return f"not proved: {side} side of {instance} does not read"

        # Submodules identical on both sides stay matched black boxes. A
        # changed submodule, with all below and above it, is flattened into
        # the module.
        gold_modules = rtlil_modules(designs["gold"])
        gate_modules = rtlil_modules(designs["gate"])
        paths = {name: name.partition("$")[2] + "." for name in gold_modules if name != "\\" + module}
        changed = [paths[name] for name in paths if gate_modules.get(name) != gold_modules[name]]
        same = [name for name in paths
                if not any(paths[name].startswith(path) or path.startswith(paths[name]) for path in changed)]
        commands = "".join("blackbox " + escape(name[1:]) + "\n" for name in same)

        # A changed instance keeps names only on the nets of cut, so its other
        # registers stay inside the partitions with the logic that loads them.
        if changed:
            commands += f"flatten\nhierarchy -top {module}\n"
            here = instance.partition("$")[2] + "."
            for path in changed:
                commands += f"rename -hide w:{escape(path[len(here):])}*{f' w:{cut} %d' if cut else ''}\n"

        job = os.path.join(proof, f"job_{number}.eqy")
        with open(job, "w") as handle:
            handle.write(PROOF.format(gold=designs["gold"], gate=designs["gate"], commands=commands))
        folder = os.path.join(proof, f"eqy_{number}")
        # eqy leaves its solvers running when it is stopped, so a time-out
        # ends its whole session
        process = subprocess.Popen(["eqy", "-f", "-j", "1", "-d", folder, job], stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
        try:
            output = process.communicate(timeout=args.proof_timeout)[0]
        except subprocess.TimeoutExpired:
            end_session(process.pid)
            process.communicate()
            return f"not proved: time-out on {instance}"
        with open(os.path.join(proof, f"eqy_{number}.txt"), "w") as handle:
            handle.write(output)
        if process.returncode != 0 or not os.path.exists(os.path.join(folder, "PASS")):
            status = re.findall(r"DONE \((\w+)", output)
            return f"not proved: {status[-1] if status else 'error'} on {instance}"
    return "proved equivalent"


def copy_rtl(work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))


def run_test(test, work, args):
    # the row's test on the RTL copy in work
    build, name, seed_name, *plusargs = test.split()
    source_list, _, top = name.partition(":")
    if not top:
        source_list, top = args.filelist, args.top
    filelist = os.path.join(work, "files.f")
    with open(filelist, "w") as handle:
        for word in flatten(source_list):
            if word.startswith("+incdir+rtl"):
                word = "+incdir+" + os.path.join(work, word[len("+incdir+"):])
            elif word.startswith("rtl/"):
                word = os.path.join(work, word)
            handle.write(word + "\n")
    command = args.command.format(filelist=filelist, top=top, cfg=cfg_of(build), seed=seed_of(seed_name),
                                  seed_name=seed_name,
                                  test=name, plusargs=" ".join(plusargs))
    try:
        result = subprocess.run(command, shell=True, capture_output=True, text=True, timeout=args.timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output, code = "wall-clock time-out", None
    with open(os.path.join(work, "output.txt"), "w") as handle:
        handle.write(command + "\n" + output)
    return code, output


def run_baseline(test, work, args):
    # a pass as the test runner counts it
    copy_rtl(work)
    code, output = run_test(test, work, args)
    return outcome(output, code)[0]


def run_row(row, args):
    work = os.path.abspath(os.path.join(args.out, row["id"]))
    copy_rtl(work)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return row, "line gone", ""
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    module = module_at(lines, index)
    code, output = run_test(row["test"], work, args)
    if code is None:
        return row, "time-out", module
    if re.search(r"^\S+:\d+:(\d+:)? error:", output, re.M):
        return row, "build error", module
    # a kill is a failure the simulation reported: a check, an assertion or the watchdog
    verdicts = re.findall(r"^(PASS|FAIL)", output, re.M)
    if "FAIL" in verdicts or (code != 0 and re.search(r"ERROR|\$error|watchdog|[Aa]ssertion", output)):
        return row, "killed", module
    return row, "survived", module


def enclosing(row):
    # "equivalent in name cut at pattern": the module to prove, and the nets
    # of the changed instance that stay cut points
    match = re.match(r"equivalent in (\w+)(?: cut at ([\w.*]+))?", row["waiver"])
    return (match.group(1), match.group(2) or "") if match else ("", "")


def listed_tests(paths):
    # build and test of every line of the lists
    pairs = set()
    for path in paths:
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) >= 3:
                    pairs.add((words[0], words[1]))
    return pairs


def run(args):
    rows = read_table(args.table)
    enabled = set(args.units.split(",")) if args.units else None
    lists = args.lists.split(",")
    listed = listed_tests(lists)
    selected = []
    for row in rows:
        if enabled is not None and row["unit"] not in enabled:
            print(f"{row['id']} {row['unit']:8s} not in this run")
            continue
        if not row["test"]:
            sys.exit(f"{row['id']}: no catching test in the table")
        if tuple(row["test"].split()[:2]) not in listed:
            sys.exit(f"{row['id']}: {row['test']} is a test of none of {', '.join(lists)}")
        selected.append(row)

    # Each test also runs once on the unmutated RTL, and a kill counts only
    # against a test that passes there.
    tests = sorted({row["test"] for row in selected})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        folders = [os.path.abspath(os.path.join(args.out, "baseline", str(number))) for number in range(len(tests))]
        baseline_jobs = [pool.submit(run_baseline, test, folder, args) for test, folder in zip(tests, folders)]
        row_jobs = [pool.submit(run_row, row, args) for row in selected]
        passing = {test: job.result() for test, job in zip(tests, baseline_jobs)}
        results = [job.result() for job in row_jobs]

        # proofs wait for every simulation, so that they do not hold the workers
        proof_jobs = {}
        for row, state, module in results:
            if state == "survived" and row["waiver"].startswith("equivalent"):
                outer, cut = enclosing(row)
                proof_jobs[row["id"]] = pool.submit(prove, outer or module, cut,
                                                    os.path.abspath(os.path.join(args.out, row["id"])), args)
        proofs = {name: job.result() for name, job in proof_jobs.items()}
    for number, test in enumerate(tests):
        print(f"baseline {number:2d} {'pass' if passing[test] else 'FAIL':4s} {test}")

    waived = {row["id"] for row in rows if row.get("waiver")}
    killed = 0
    proved = 0
    failed = []
    for row, state, _ in results:
        proof = proofs.get(row["id"], "")
        print(f"{row['id']} {row['unit']:8s} {state:12s} {row['operator']:12s} {row['test']}")
        if not passing[row["test"]]:
            print(f"{row['id']} not counted, as its test fails unmutated")
            failed.append(row["id"])
        elif state == "killed":
            waived.discard(row["id"])
            killed += 1
        elif proof == "proved equivalent":
            print(f"{row['id']} proved equivalent")
            waived.discard(row["id"])
            proved += 1
        elif row["id"] in waived:
            print(f"{row['id']} waived{', ' + proof if proof else ''}: {row['waiver']}")
        else:
            failed.append(row["id"])
    unmutated = sum(1 for test in tests if not passing[test])
    print(f"mutants: {killed} of {len(results)} killed, {proved} proved equivalent, {len(waived)} waived, "
          f"{len(failed)} not killed and not waived, {unmutated} of {len(tests)} tests failing unmutated")
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} rows waived, more than the limit of {MAX_WAIVERS}")
    sys.exit(1 if failed or not results or len(waived) > MAX_WAIVERS else 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="action", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed-name", default="chegutu")
    draw_parser.add_argument("--test", action="append", default=[], help="unit=build test seed_name")
    draw_parser.add_argument("--since", default="", help="draw on lines changed after this revision")
    draw_parser.add_argument("--exclude", action="append", default=[], help="path=regex of lines left out")
    draw_parser.add_argument("files", nargs="+", help="path, or path:first-last")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--filelist", default="dv/tb/tb.f")
    run_parser.add_argument("--top", default="tb", help="top of the tests of the regression list")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--lists", default="dv/tests/cases/regress.list,dv/tests/cases/unit.list")
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--jobs", type=int, default=1)
    run_parser.add_argument("--command", required=True)
    run_parser.add_argument("--rtl-list", default="rtl/chg_tiadc.f")
    run_parser.add_argument("--rtl-top", default="chg_tiadc")
    run_parser.add_argument("--proof-build", default="default")
    run_parser.add_argument("--proof-timeout", type=int, default=300)
    args = parser.parse_args()
    if args.action == "draw":
        args.tests = dict(item.split("=", 1) for item in args.test)
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()
