"""Collect cocotb results.xml files into one verdict.

Each run is given as TEST:SIMULATOR:FOLDER, where FOLDER holds the run's
results.xml, its simulator log (sim.log), its exit status (rc) and its wall
time (seconds). A test that runs in parts gives one such run per part.
"""

import argparse
import collections
import pathlib
import re
import sys
import xml.etree.ElementTree as ElementTree

Outcome = collections.namedtuple("Outcome", "name simulator status message log", defaults=("", None))


def read_known_issues(path, problems):
    known = {}
    lines = path.read_text().splitlines() if path.exists() else []
    for number, line in enumerate(lines, start=1):
        words = line.split(None, 1)
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 2:
            problems.append(f"{path}:{number}: a known issue needs a name and a reason")
            continue
        if words[0] in known:
            problems.append(f"{path}:{number}: {words[0]} is listed twice")
        known[words[0]] = words[1].strip()
    return known


def first_line(text):
    return ((text or "").strip().splitlines() or [""])[0]


def first_match(path, pattern):
    lines = path.read_text(errors="replace").splitlines() if path.exists() else []
    return next((line.strip() for line in lines if re.search(pattern, line.strip())), "")


def read_run(spec):
    try:
        test, simulator, folder = spec.split(":", 2)
    except ValueError:
        raise SystemExit(f"error: cannot parse run {spec!r}, expected TEST:SIMULATOR:FOLDER")
    folder = pathlib.Path(folder)
    log = folder / "sim.log"

    def run_failure(message, outcomes=None):
        outcomes = [] if outcomes is None else outcomes
        outcomes.append(Outcome(test, simulator, "failed", message, log))
        return outcomes

    if not (folder / "rc").exists():
        return run_failure("the run recorded no exit status")
    rc = (folder / "rc").read_text().strip()
    if rc == "build":
        model_log = pathlib.Path(first_line(log.read_text()).rsplit(" ", 1)[-1]) if log.exists() else None
        detail = first_match(model_log, r"(?i)\berror\b") if model_log else ""
        return run_failure(f"the model did not build: {detail or f'see {model_log}'}")
    if rc == "124":
        return run_failure("the run timed out")
    results = folder / "results.xml"
    if not results.exists():
        detail = first_match(log, r"(?i)\berror\b|%Fatal")
        return run_failure(f"no results.xml (exit status {rc}){': ' + detail if detail else ''}")
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as error:
        return run_failure(f"results.xml cannot be parsed: {error}")

    outcomes = []
    ended = False
    for case in root.iter("testcase"):
        name = f"{test}/{case.get('classname')}.{case.get('name')}"
        failure = case.find("failure") if case.find("failure") is not None else case.find("error")
        if failure is None:
            status = "skipped" if case.find("skipped") is not None else "passed"
            outcomes.append(Outcome(name, simulator, status))
            continue
        message = failure.get("message") or failure.text
        if failure.get("type") == "SimFailure":
            if ended:
                message = "not run, the simulation had already ended"
            else:
                text = first_match(log, r"^(%Error|%Fatal|ERROR:)|\] %(Error|Fatal)")
                message = f"the simulation ended early{': ' + text if text else ''}"
            ended = True
        outcomes.append(Outcome(name, simulator, "failed", first_line(message), log))

    if not outcomes:
        return run_failure("the run executed no test")
    if rc != "0" and all(outcome.status != "failed" for outcome in outcomes):
        run_failure(f"the simulator exited with status {rc} although every test passed", outcomes)
    return outcomes


def known_reason(known, name):
    short = name.split("/", 1)[-1]
    return name if name in known else short if short in known else None


def write_seconds(path, runs):
    """The start order of make test: TEST/FOLDER of each run with its seconds, longest first."""
    timed = []
    missing = []
    for spec in runs:
        test, _, folder = spec.split(":", 2)
        seconds = pathlib.Path(folder) / "seconds"
        text = seconds.read_text().strip() if seconds.exists() else ""
        if not text.isdigit():
            missing.append(spec)
            continue
        timed.append((int(text), f"{test}/{pathlib.Path(folder).name}"))
    if missing:
        for spec in missing:
            print(f"error: {spec} has no wall time, run make test first")
        return 1
    timed.sort(key=lambda item: (-item[0], item[1]))
    lines = ["# Wall seconds of each run of make test, longest first, written by make run-seconds",
             "# from the seconds files that make test left. make test starts its runs in this order."]
    path.write_text("\n".join(lines + [f"{seconds} {run}" for seconds, run in timed]) + "\n")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--write-seconds", type=pathlib.Path,
                        help="write the wall time of every run to this file, longest first, and stop")
    parser.add_argument("runs", nargs="*")
    arguments = parser.parse_args()
    if arguments.write_seconds:
        return write_seconds(arguments.write_seconds, arguments.runs)

    problems = []
    known = read_known_issues(arguments.known, problems)
    problems += [] if arguments.runs else ["no test run was given"]
    outcomes = []
    for spec in arguments.runs:
        run = read_run(spec)
        outcomes += run
        test, simulator, folder = spec.split(":", 2)
        cases = [outcome for outcome in run if outcome.name != test]
        seconds = pathlib.Path(folder) / "seconds"
        took = f" in {seconds.read_text().strip()} s" if seconds.exists() else ""
        part = pathlib.Path(folder).name.partition("-")[2]
        label = f"{test} on {simulator}{f' (part {part})' if part else ''}"
        print(f"{label}: {sum(case.status == 'passed' for case in cases)} of {len(cases)} tests passed{took}")

    # the parts of a test must not run a case twice
    seen = collections.Counter((outcome.name, outcome.simulator) for outcome in outcomes
                               if "/" in outcome.name)
    problems += [f"{name} ran {count} times on {simulator}" for (name, simulator), count in sorted(seen.items())
                 if count > 1]

    listed_failures = collections.defaultdict(list)
    listed_passes = set()
    failed = 0
    for outcome in outcomes:
        entry = known_reason(known, outcome.name)
        if outcome.status == "failed" and entry:
            listed_failures[entry].append(outcome)
        elif outcome.status == "failed":
            failed += 1
            print(f"FAILED  {outcome.name}  [{outcome.simulator}]  {outcome.message}")
            print(f"        log: {outcome.log}")
        elif outcome.status == "passed" and entry:
            listed_passes.add(entry)

    for entry, items in sorted(listed_failures.items()):
        for outcome in items:
            print(f"KNOWN   {outcome.name}  [{outcome.simulator}]  {known[entry]}")
    tests = {spec.split(":", 1)[0] for spec in arguments.runs}
    matched = {known_reason(known, outcome.name) for outcome in outcomes}
    for entry in sorted(set(known) - set(listed_failures)):
        if entry in listed_passes or entry in tests:
            print(f"LISTED  {entry} is a known issue but passed")
        elif entry not in matched and (entry.split("/", 1)[0] in tests or "/" not in entry):
            print(f"LISTED  {entry} is a known issue that did not run")

    for problem in problems:
        print(f"error: {problem}")
    failed += len(problems)
    passed = sum(outcome.status == "passed" for outcome in outcomes)
    skipped = sum(outcome.status == "skipped" for outcome in outcomes)
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
