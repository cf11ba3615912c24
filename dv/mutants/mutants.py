#!/usr/bin/env python3
"""Planted faults (mutants) in copies of the RTL, and the verdict of the tests on them."""

import argparse
import csv
import io
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "file", "line", "class", "operator", "test", "before", "after", "result"]
COPIED = ["Makefile", "requirements-dv.txt", "rtl", "include", "doc", "dv", "tools"]
MAX_WAIVED = 2

HEADER = """\
# Deliberate test bugs. Each row plants one fault in a copy of the RTL, never in
# the RTL itself, and names the test that must fail on it.
# Rows are drawn by dv/mutants/mutants.py draw (seed {seed}); the test column is
# chosen by hand and the result column is kept by hand after a run of make mutants.
# A test written as test:case,case runs only the named cases of the test.
# Rows m41 to m46 are not drawn. They were chosen by hand, each for a fault that
# had been planted by hand in a copy or for a compare that no drawn row changed,
# and later draws number their rows after them.
# Rows m47 to m54 are not drawn. They were chosen by hand in the queue-depth
# telemetry logic, four control faults and four data faults, and later draws
# number their rows after them.
# A result is killed, equivalent (with the equivalence check that shows it) or
# waived: with the reason. A row leaves the table only when it does not build or
# its line is gone from the RTL. Later draws only add rows.
"""

# the fastest test of each unit, by folder or by file
DEFAULT_TESTS = {
    "rtl/kp_link": "link_kp1",
    "rtl/kp_pfc": "pfc_kp1",
    "rtl/kp_sched": "sched_kp1",
    "rtl/kp_sched/kp_sched_depth.v": "sched_depth_kp1",
    "rtl/kp_buf": "buf_kp1",
    "rtl/kp_csr_pm": "csr_pm_kp1",
    "rtl/kp_admission": "admit_kp1",
    "rtl/kp_admit": "admit_kp1",
    "rtl/kp_qpctx": "qpctx_kp1",
    "rtl/kp_ecn": "ecn_kp1",
    "rtl/kp_ecn/kp_ecn_rewrite.v": "ecn_rewrite",
    "rtl/kp_icrc": "icrc_kp1",
    "rtl/kp_ingress": "ingress_kp1",
    "rtl/kp_ingress/kp_ingress_ctrl.v": "ingress_kp1_ctrl",
    "rtl/kp_pfc_rx": "pfc_rx_kp1",
    "rtl/kp_parser": "parser_kp1",
    "rtl/lib/kp_fifo.v": "lib_fifo_d4",
    "rtl/lib/kp_entry_store.v": "lib_fifo_d4",
    "rtl/lib/kp_skid.v": "lib_skid",
    "rtl/lib/kp_secded_enc.v": "lib_secded_enc",
    "rtl/lib/kp_secded_dec.v": "lib_secded_dec",
    "rtl/lib/kp_secded_syndrome.v": "lib_secded_dec",
    "rtl/lib/kp_secded_correct.v": "lib_secded_dec",
    "rtl/lib/kp_ram_sp.v": "lib_ram_sp_64x16",
    "rtl/lib/kp_ram_1r1w.v": "lib_ram_1r1w_32x16",
    "rtl/lib/kp_clock_gate.v": "lib_clock_gate",
    "rtl/lib/kp_reset_sync.v": "lib_reset_sync",
}

CONTROL_WORDS = re.compile(
    r"valid|ready|fire|state|count|cnt|credit|grant|gnt|req|arb|ptr|full|empty|push|pop|busy|sleep|"
    r"wake|fwd|forward|head|tail|stall|take|pick|last|first|pend|hold|wait|timer|tick|enable|done|"
    r"start|idle|ack|sel|(^|_)en(_|\b)|(^|_)go(_|\b)|(^|_)rr(_|\b)"
)
LITERAL = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<!['\w$])(\d+)\b(?!')")
BINARY = [" && ", " || ", " & ", " | ", " ^ ", " + ", " - "]


# parsing of one line

def is_control(code):
    """Whether a line names a state, handshake, counter, arbiter or forward signal."""
    return bool(CONTROL_WORDS.search(re.sub(r"\b[A-Z][A-Z0-9_]*\b", "", code)))


def literal_rank(expression, position):
    """Plain values first, then the low end of a bit range; replication counts never."""
    before = expression[:position]
    depth = 0
    for index in range(len(before) - 1, -1, -1):
        char = before[index]
        if char in ")]}":
            depth += 1
        elif char in "([{" and depth:
            depth -= 1
        elif char in "([{":
            if char == "(" and index > 0 and before[index - 1] == "{":
                return None
            if char == "{" and re.search(r"\{\s*$", before[:index]) and re.fullmatch(r"\d+", before[index + 1:].strip()):
                return None
            if char == "[":
                return 1 if ":" in before[index:] else 2
    if re.search(r"\{\s*\d*$", before) and expression[position:].lstrip("0123456789").startswith("{"):
        return None
    return 0


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def balanced_end(text, start):
    """Index just past the operand that starts at start, stopping at a top-level operator."""
    depth = 0
    for index in range(start, len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return index
            depth -= 1
        elif depth == 0 and (char in ";,?:" or any(text.startswith(op, index) for op in BINARY)):
            return index
    return len(text)


def top_level(expression, wanted):
    depth = 0
    for index, char in enumerate(expression):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == wanted:
            return index
    return None


def if_condition(code):
    match = re.search(r"\bif \(", code)
    depth = 1
    for index in range(match.end() if match else len(code), len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return match.end(), index
    return None


def assignment(code):
    match = re.match(r"^(\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?)([A-Za-z_]\w*(?:\[[^\]]*\])?)\s*(<=|=)\s*", code)
    if not match or not code.rstrip().endswith(";"):
        return None
    return match.group(2), match.group(3), match.end(), code.rstrip().rindex(";")


def expression_span(code):
    assigned = assignment(code)
    return if_condition(code) or (assigned[2:] if assigned else None)


def is_candidate(code):
    stripped = code.strip()
    if not stripped or stripped.startswith(("`", "*", "/*", "input", "output", "parameter", "localparam", "for ", "for(")):
        return False
    if re.match(r"^(reg|integer|genvar|module|endmodule|case|default|end|begin)\b", stripped):
        return False
    if re.match(r"^\.\w+\(", stripped) or stripped.startswith("wire") and "=" not in stripped:
        return False
    span = expression_span(code)
    # reset values and constant defaults are left out
    if not span or "rst_n" in code:
        return False
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\d+'[bdh][0-9a-fA-F_]+", "", code[span[0]:span[1]]))
    return any(not re.fullmatch(r"[A-Z][A-Z0-9_]*", name) for name in names)


# The operators change the condition of an if or the right side of an
# assignment; assigned is None for a condition. Each returns None where it
# does not apply.

def op_inverted(expression, assigned):
    if assigned is None:
        return "!(" + expression + ")"
    for old, new in (("==", "!="), ("!=", "==")):
        if old in expression:
            return expression.replace(old, new, 1)
    match = re.search(r"!(?!=)", expression)
    if match:
        return expression[:match.start()] + expression[match.end():]
    question = top_level(expression, "?")
    if question is not None:
        return "!(" + expression[:question].rstrip() + ") " + expression[question:]
    return None


def op_swapped(expression, assigned):
    question = top_level(expression, "?")
    colon = top_level(expression[question + 1:], ":") if question is not None else None
    if colon is not None:
        first, second = expression[question + 1:question + 1 + colon].strip(), expression[question + 2 + colon:].strip()
        if first != second:
            return expression[:question + 1] + " " + second + " : " + first
    for match in re.finditer(r"([\w.]+(?:\[[^\]]*\])?) (-|<|>) ([\w.']+(?:\[[^\]]*\])?)(?! ?=)", expression):
        if match.group(1) != match.group(3) and literal_rank(expression, match.start()) == 0:
            swapped = f"{match.group(3)} {match.group(2)} {match.group(1)}"
            return expression[:match.start()] + swapped + expression[match.end():]
    return None


def op_off_by_one(expression, assigned):
    ranked = [(literal_rank(expression, found.start()), found) for found in LITERAL.finditer(expression)]
    ranked = sorted((item for item in ranked if item[0] is not None), key=lambda item: (item[0], item[1].start()))
    if not ranked:
        return None
    match = ranked[0][1]
    if match.group(4) is not None:
        new = str(int(match.group(4)) + 1)
    else:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = value + 1 if value + 1 < (1 << width) else value - 1
        new = f"{width}'{base}{format(value, {'b': 'b', 'd': 'd', 'h': 'x'}[base])}"
    return expression[:match.start()] + new + expression[match.end():]


def op_dropped(expression, assigned):
    """Drops the shallowest binary operator, the first on a tie, with its right operand."""
    best = None
    depth = 0
    for index, char in enumerate(expression):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        op = next((op for op in BINARY if expression.startswith(op, index)), None)
        if op and (best is None or depth < best[0]):
            best = (depth, index, balanced_end(expression, index + len(op)))
    return None if best is None else expression[:best[1]] + expression[best[2]:]


def op_stuck(expression, assigned):
    if assigned is None:
        return "1'b1"
    target, kind = assigned[:2]
    if kind == "<=":
        return None if expression.strip() == target else target
    if is_control(target) or re.search(r"&&|\|\||[!=]=|!", expression):
        return "1'b1"
    return None


OPERATORS = {"inverted condition": op_inverted, "swapped operand": op_swapped, "off-by-one constant": op_off_by_one,
             "dropped term": op_dropped, "stuck enable": op_stuck}


def mutate(text, used):
    """The applicable operator used least so far, in the order of OPERATORS on a tie."""
    code, comment = split_comment(text)
    condition = if_condition(code)
    assigned = None if condition else assignment(code)
    if not (condition or assigned):
        return None, None
    start, end = condition or assigned[2:]
    for name in sorted(OPERATORS, key=lambda name: used.get(name, 0)):
        new = OPERATORS[name](code[start:end], assigned)
        if new is not None and new != code[start:end]:
            return name, (code[:start] + new + code[end:]).rstrip() + (" " + comment if comment else "")
    return None, None


# the table

def read_table(path=TABLE):
    if not path.exists():
        return [], None
    lines = path.read_text().splitlines()
    seeds = [match.group(1) for line in lines if line.startswith("#") for match in [re.search(r"\(seed (\S+)\)", line)] if match]
    rows = list(csv.DictReader(io.StringIO("\n".join(line for line in lines if not line.startswith("#")))))
    if any(list(row) != FIELDS for row in rows):
        raise SystemExit(f"error: {path} does not have the columns {','.join(FIELDS)}")
    return rows, (seeds or [None])[-1]


def write_table(rows, seed, path=TABLE):
    out = io.StringIO()
    out.write(HEADER.format(seed=seed))
    writer = csv.DictWriter(out, FIELDS, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
    path.write_text(out.getvalue())


def rtl_files():
    return sorted(path for path in (ROOT / "rtl").glob("*/*.v") if path.parent.name != "include")


def shuffled(lines, seed):
    with tempfile.TemporaryFile() as source:
        source.write((seed + "\n").encode() * 200000)
        source.seek(0)
        result = subprocess.run(["shuf", f"--random-source=/dev/fd/{source.fileno()}"], input="\n".join(lines) + "\n",
                                capture_output=True, text=True, check=True, pass_fds=(source.fileno(),))
    return result.stdout.splitlines()


def draw(arguments):
    rows, seed = read_table()
    seed = seed or arguments.seed
    taken = {(row["file"], row["before"]) for row in rows}
    pools = {"control": [], "data": []}
    for path in rtl_files():
        relative = str(path.relative_to(ROOT))
        if arguments.under and not any(relative.startswith(prefix) for prefix in arguments.under):
            continue
        in_block = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "/*" in text or in_block:
                in_block = "*/" not in text
                continue
            code = split_comment(text)[0]
            if is_candidate(code) and (relative, text) not in taken:
                pools["control" if is_control(code) else "data"].append(f"{relative}:{number}")
    order = {kind: shuffled(pool, seed) for kind, pool in pools.items()}
    counts = {kind: sum(row["class"] == kind for row in rows) for kind in pools}
    used = {name: sum(row["operator"] == name for row in rows) for name in OPERATORS}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = 0
    while added < arguments.count:
        kind = "control" if counts["control"] <= counts["data"] else "data"
        if not order[kind]:
            raise SystemExit(f"error: no {kind} line is left to draw")
        relative, number = order[kind].pop(0).rsplit(":", 1)
        text = (ROOT / relative).read_text().splitlines()[int(number) - 1]
        operator, after = mutate(text, used)
        if operator is None:
            continue
        test = DEFAULT_TESTS.get(relative) or DEFAULT_TESTS.get(str(pathlib.PurePath(relative).parent), "")
        indent = text[:len(text) - len(text.lstrip())]
        rows.append({"id": f"m{next_id:02d}", "file": relative, "line": number, "class": kind, "operator": operator,
                     "test": test, "before": text, "after": indent + after.lstrip(), "result": ""})
        counts[kind] += 1
        used[operator] += 1
        next_id += 1
        added += 1
    write_table(rows, seed)
    print(f"{added} rows added to {TABLE.relative_to(ROOT)}, {len(rows)} in all")


# one row's run

def test_of(row):
    """The row's test and the cases of it that the row runs, none named for all."""
    test, _, cases = row["test"].partition(":")
    return test, [case for case in cases.split(",") if case]


def find_row(identifier):
    for row in read_table()[0]:
        if row["id"] == identifier:
            return row
    raise SystemExit(f"error: no row {identifier} in {TABLE}")


def remove(path):
    if path.is_dir():
        shutil.rmtree(path)
    elif path.exists():
        path.unlink()


def prepare(arguments):
    row = find_row(arguments.id)
    folder = pathlib.Path(arguments.folder)
    for name in COPIED + ["verdict", "equivalence", "eqy", "start", "seconds", "build/" + test_of(row)[0]]:
        remove(folder / name)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "start").write_text(f"{time.time():.0f}\n")
    for entry in COPIED:
        if (ROOT / entry).is_dir():
            shutil.copytree(ROOT / entry, folder / entry, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(ROOT / entry, folder / entry)

    # the row's text must still be in the file; the line number is only where to look first
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    hint = int(row["line"]) - 1
    matches = [index for index, line in enumerate(lines) if line.rstrip("\n") == row["before"]]
    if not matches:
        (folder / "verdict").write_text("gone\tthe line is no longer in the file\n")
        print(f"mutant {row['id']}  gone")
        return
    index = min(matches, key=lambda found: abs(found - hint))
    lines[index] = row["after"] + "\n"
    path.write_text("".join(lines))
    note = f" (line {index + 1})" if index != hint else ""
    print(f"mutant {row['id']}  planted in {row['file']}{note}")


EQUIVALENCE = """\
[gold]
{others}read_verilog -sv {includes} {gold}
prep -top {top}

[gate]
{others}read_verilog -sv {includes} {gate}
prep -top {top}

[strategy sat]
use sat
depth 5
"""


def check_equivalence(row, folder, jobs):
    """Prove the planted module equal to the original at its default parameters."""
    gold = ROOT / row["file"]
    top = re.search(r"^module\s+(\w+)", gold.read_text(), re.MULTILINE).group(1)
    # only the modules it instantiates are read, as black boxes
    used = set(re.findall(r"^\s*(kp_\w+)\s+(?:#|u_|g_|\w+\s*\()", gold.read_text(), re.MULTILINE))
    others = " ".join(str(path) for path in rtl_files() if path.stem in used and path != gold)
    includes = f"-I {ROOT / 'rtl' / 'include'} -I {gold.parent}"
    work = folder / "eqy"
    work.mkdir(exist_ok=True)
    config = work / f"{row['id']}.eqy"
    others = f"read_verilog -sv {includes} -lib {others}\n" if others else ""
    gate = (folder / row["file"]).resolve()
    config.write_text(EQUIVALENCE.format(includes=includes, others=others, gold=gold, gate=gate, top=top))
    result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / "run"), str(config)],
                            capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout
    return passed, f"{'pass' if passed else 'fail'}\teqy on {top}, exit {result.returncode}"


def judge(arguments):
    sys.path.insert(0, str(ROOT / "tools"))
    import results

    row = find_row(arguments.id)
    folder = pathlib.Path(arguments.folder)
    verdict_file = folder / "verdict"
    if verdict_file.exists():
        verdict, detail = verdict_file.read_text().rstrip("\n").split("\t", 1)
    else:
        verdict, detail = classify(results, row, folder)
        verdict_file.write_text(f"{verdict}\t{detail}\n")
    if verdict == "survived" and row["result"].startswith("equivalent"):
        passed, line = check_equivalence(row, folder, arguments.jobs)
        (folder / "equivalence").write_text(line + "\n")
        detail += f"; equivalence {'shown' if passed else 'not shown'} by eqy"
    start, seconds = folder / "start", folder / "seconds"
    if start.exists() and not seconds.exists():
        seconds.write_text(f"{time.time() - float(start.read_text()):.0f}\n")
    took = f"  {seconds.read_text().strip()} s" if seconds.exists() else ""
    print(f"mutant {row['id']}  {row['test']}  {verdict}{took}  {detail}")


def classify(results, row, folder):
    test, named = test_of(row)
    run = folder / "build" / test / "verilator"
    if not (run / "rc").exists():
        return "no result", "the test left no exit status"
    rc = (run / "rc").read_text().strip()
    if rc == "build":
        return "no build", f"see {run.parent.relative_to(folder)}/verilator/build.log"
    if rc in ("124", "137"):
        return "timed out", f"exit {rc} after the wall-clock limit"
    known = results.read_known_issues(ROOT / "dv" / "known_issues.txt", [])
    outcomes = results.read_run(f"{test}:verilator:{run}")
    cases = [outcome for outcome in outcomes if outcome.name != test]
    killers = [case for case in cases if case.status == "failed" and not results.known_reason(known, case.name)]
    if killers:
        return "killed", f"{killers[0].name}: {killers[0].message}"
    # Verilator can end at a failed assertion before cocotb writes its results
    log = run / "sim.log"
    for line in log.read_text(errors="replace").splitlines() if log.exists() else []:
        if "Assertion failed" in line:
            return "killed", line.strip()
    run_failures = [outcome for outcome in outcomes if outcome.name == test]
    if run_failures:
        return "no result", run_failures[0].message
    # a named case that is gone from the test would otherwise leave the row with fewer cases
    missing = [case for case in named if not any(re.search(rf"[.]{re.escape(case)}(/|$)", outcome.name) for outcome in cases)]
    if missing:
        return "no result", f"the named cases {', '.join(missing)} did not run"
    if not any(case.status == "passed" for case in cases):
        return "no result", "no test passed or failed"
    return "survived", f"{sum(case.status == 'passed' for case in cases)} tests passed"


def report(arguments):
    rows = read_table()[0]
    folder = pathlib.Path(arguments.folder)
    problems = []
    waived = 0
    lines = ["id,file,test,verdict,seconds,result,detail"]
    counts = {}
    for row in rows:
        run = folder / row["id"]
        verdict, detail = "not run", ""
        if (run / "verdict").exists():
            verdict, detail = (run / "verdict").read_text().rstrip("\n").split("\t", 1)
        seconds = (run / "seconds").read_text().strip() if (run / "seconds").exists() else ""
        result = row["result"].strip()
        counts[verdict] = counts.get(verdict, 0) + 1
        equivalent = result.startswith("equivalent")
        if result.startswith("waived"):
            waived += 1
            if not re.match(r"waived: \S", result):
                problems.append(f"{row['id']} is waived without a reason")
        if verdict == "killed" and equivalent:
            problems.append(f"{row['id']} is listed as equivalent but its test killed it")
        elif verdict == "survived" and equivalent:
            check = run / "equivalence"
            if not (check.exists() and check.read_text().startswith("pass")):
                problems.append(f"{row['id']} survived and its equivalence check did not pass")
        elif verdict == "survived" and not result.startswith("waived"):
            problems.append(f"{row['id']} survived {row['test']} and is neither shown equivalent nor waived")
        elif verdict == "gone":
            problems.append(f"{row['id']} is gone from {row['file']}, so the row must leave the table")
        elif verdict == "no build":
            problems.append(f"{row['id']} does not build, so the row must leave the table")
        elif verdict not in ("killed", "survived"):
            problems.append(f"{row['id']} could not be run: {verdict} {detail}".rstrip())
        writer = io.StringIO()
        csv.writer(writer, lineterminator="").writerow([row["id"], row["file"], row["test"], verdict, seconds, result, detail])
        lines.append(writer.getvalue())
    if waived > MAX_WAIVED:
        problems.append(f"{waived} rows are waived, more than {MAX_WAIVED}")
    (folder / "results.csv").write_text("\n".join(lines) + "\n")
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} rows: {summary}")
    for problem in problems:
        print(f"error: {problem}")
    print(f"results in {folder / 'results.csv'}")
    return 1 if problems or not rows else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("draw", help="add rows drawn with shuf from the RTL lines under rtl/")
    command.add_argument("--count", type=int, default=30)
    command.add_argument("--seed", default="karpathos")
    command.add_argument("--under", action="append", default=[], metavar="PATH",
                         help="draw only from RTL files whose path starts with PATH (repeatable)")
    commands.add_parser("ids", help="print each row as id:test")
    for name, text in (("prepare", "copy the tree for one row and plant its fault in the copy"),
                       ("judge", "give the verdict of one row from its copy's test results")):
        command = commands.add_parser(name, help=text)
        command.add_argument("id")
        command.add_argument("folder")
    command.add_argument("--jobs", type=int, default=1)
    commands.add_parser("report", help="check every verdict against the result column").add_argument("folder")
    arguments = parser.parse_args()

    if arguments.command == "ids":
        print(" ".join(f"{row['id']}:{row['test']}" for row in read_table()[0]))
        return 0
    return {"draw": draw, "prepare": prepare, "judge": judge, "report": report}[arguments.command](arguments) or 0


if __name__ == "__main__":
    sys.exit(main())
