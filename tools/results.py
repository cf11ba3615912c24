"""Collect cocotb results.xml files into one verdict.

Each run is given as TEST:SIMULATOR:FOLDER, where FOLDER holds the run's
results.xml, its simulator log (sim.log) and its exit status (rc).
"""

import argparse
import pathlib
import re
import sys
import xml.etree.ElementTree as ElementTree


class Outcome:
    def __init__(self, name, simulator, status, message="", log=None):
        self.name = name
        self.simulator = simulator
        self.status = status
        self.message = message
        self.log = log


def read_known_issues(path, problems):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            problems.append(f"{path}:{number}: a known issue needs a name and a reason")
            continue
        if words[0] in known:
            problems.append(f"{path}:{number}: {words[0]} is listed twice")
        known[words[0]] = words[1].strip()
    return known


def first_line(text):
    lines = (text or "").strip().splitlines()
    return lines[0] if lines else ""


def ended_early(log, ended):
    if ended:
        return "not run, the simulation had already ended"
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            text = line.strip()
            if text.startswith(("%Error", "ERROR:")) or "] %Error" in text:
                return f"the simulation ended early: {text}"
    return "the simulation ended early"


def first_error(path):
    if path.exists():
        for line in path.read_text(errors="replace").splitlines():
            if re.search(r"\berror\b", line, re.IGNORECASE):
                return line.strip()
    return ""


def read_run(spec):
    try:
        test, simulator, folder = spec.split(":", 2)
    except ValueError:
        raise SystemExit(f"error: cannot parse run {spec!r}, expected TEST:SIMULATOR:FOLDER")
    folder = pathlib.Path(folder)
    log = folder / "sim.log"
    outcomes = []

    def run_failure(message):
        outcomes.append(Outcome(test, simulator, "failed", message, log))
        return outcomes

    rc_file = folder / "rc"
    if not rc_file.exists():
        return run_failure("the run recorded no exit status")
    rc = rc_file.read_text().strip()
    if rc == "build":
        model_log = pathlib.Path(first_line(log.read_text()).rsplit(" ", 1)[-1]) if log.exists() else None
        detail = first_error(model_log) if model_log else ""
        return run_failure(f"the model did not build: {detail or f'see {model_log}'}")
    if rc == "124":
        return run_failure("the run timed out")

    results = folder / "results.xml"
    if not results.exists():
        detail = first_error(log)
        return run_failure(f"no results.xml (exit status {rc}){': ' + detail if detail else ''}")
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as error:
        return run_failure(f"results.xml cannot be parsed: {error}")

    ended = False
    for case in root.iter("testcase"):
        name = f"{test}/{case.get('classname')}.{case.get('name')}"
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            message = failure.get("message") or failure.text
            if failure.get("type") == "SimFailure":
                message = ended_early(log, ended)
                ended = True
            outcomes.append(Outcome(name, simulator, "failed", first_line(message), log))
        elif case.find("skipped") is not None:
            outcomes.append(Outcome(name, simulator, "skipped"))
        else:
            outcomes.append(Outcome(name, simulator, "passed"))

    if not outcomes:
        return run_failure("the run executed no test")
    if rc != "0" and not any(outcome.status == "failed" for outcome in outcomes):
        run_failure(f"the simulator exited with status {rc} although every test passed")
    return outcomes


def known_reason(known, name):
    if name in known:
        return name
    short = name.split("/", 1)[-1]
    if short != name and short in known:
        return short
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("runs", nargs="*")
    arguments = parser.parse_args()

    problems = []
    known = read_known_issues(arguments.known, problems)
    if not arguments.runs:
        problems.append("no test run was given")

    outcomes = []
    for spec in arguments.runs:
        run = read_run(spec)
        outcomes.extend(run)
        test, simulator = spec.split(":", 2)[:2]
        cases = [outcome for outcome in run if outcome.name != test]
        passed = sum(outcome.status == "passed" for outcome in cases)
        seconds = pathlib.Path(spec.split(":", 2)[2]) / "seconds"
        took = f" in {seconds.read_text().strip()} s" if seconds.exists() else ""
        print(f"{test} on {simulator}: {passed} of {len(cases)} tests passed{took}")

    listed_failures = {}
    listed_passes = {}
    failed = 0
    for outcome in outcomes:
        entry = known_reason(known, outcome.name)
        if outcome.status == "failed":
            if entry:
                listed_failures.setdefault(entry, []).append(outcome)
            else:
                failed += 1
                print(f"FAILED  {outcome.name}  [{outcome.simulator}]  {outcome.message}")
                print(f"        log: {outcome.log}")
        elif outcome.status == "passed" and entry:
            listed_passes.setdefault(entry, []).append(outcome)

    for entry, items in sorted(listed_failures.items()):
        for outcome in items:
            print(f"KNOWN   {outcome.name}  [{outcome.simulator}]  {known[entry]}")
    tests = {spec.split(":", 1)[0] for spec in arguments.runs}
    matched = {known_reason(known, outcome.name) for outcome in outcomes}
    for entry in sorted(known):
        if entry in listed_failures:
            continue
        if entry in listed_passes or entry in tests:
            print(f"LISTED  {entry} is a known issue but passed")
        elif entry not in matched and (entry.split("/", 1)[0] in tests or "/" not in entry):
            print(f"LISTED  {entry} is a known issue that did not run")

    for problem in problems:
        print(f"error: {problem}")
        failed += 1

    passed = sum(outcome.status == "passed" for outcome in outcomes)
    skipped = sum(outcome.status == "skipped" for outcome in outcomes)
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
