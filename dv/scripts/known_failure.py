#!/usr/bin/env python3
"""Known-failure check of a test target's log."""

import argparse
import re
import sys

# Lines that report a failure, from the testbenches, the simulator, the recompute and the shell.
# The mapping interpreter's refusals are left out, because the fault tests provoke them on purpose
# and count each expected refusal in a check of their own.
FAILURE_FORMS = [
    re.compile(pattern)
    for pattern in (
        r"\bFAIL(ED)?\b",
        r"\bERROR\b",
        r"%(Error|Fatal)\b",
        r"Assertion failed",
        r"(?i)\bwatchdog\b",
        r"^ASSERT:",
        r"^AXI STRAY WRITE",
        r"^ECC: bank \d+ row \d+ stored",
        r"^Traceback \(most recent call last\)",
        r"\b(Segmentation fault|Aborted|core dumped|Killed|Terminated)\b",
        r"^\S+: seed \S+ exited with status [0-9]+$",
    )
]

RUN_START = re.compile(r"^\S+: running seed \S+$")
SUMMARY = re.compile(r"^(?:([A-Za-z0-9_.-]+): )?([0-9]+) passed, ([0-9]+) failed$")
DUMPS = re.compile(r"^\S+: [0-9]+ layer dumps in \S+$")
RECOMPUTE = "check_accumulators"
RECOMPUTE_AGREE = re.compile(r"^check_accumulators: \S+: [0-9]+ accumulators agree$")


def count(number, noun):
    return f"{number} {noun}" + ("" if number == 1 else "s")


def is_failure(line):
    if line.startswith("PASS: "):
        return False
    if line.startswith(RECOMPUTE + ": "):
        return not RECOMPUTE_AGREE.match(line) and not SUMMARY.match(line)
    return any(form.search(line) for form in FAILURE_FORMS)


def split_runs(lines):
    runs = []
    for number, line in enumerate(lines, 1):
        if RUN_START.match(line):
            runs.append([])
        if runs:
            runs[-1].append((number, line))
    return runs


def judge_run(run, failure):
    """Problems of one simulator run and the steps after it, and its count of listed failures."""
    problems = []
    first = run[0][0]
    summaries = []
    recomputes = []
    dumps = False
    listed = 0
    for number, line in run:
        match = SUMMARY.match(line)
        if match and match.group(1) == RECOMPUTE:
            recomputes.append(int(match.group(3)))
        elif match:
            summaries.append(int(match.group(3)))
        if DUMPS.match(line):
            dumps = True
        if line == failure:
            listed += 1
    if not summaries:
        problems.append(f"the run from line {first} ended without the testbench's summary")
    elif summaries[-1] != listed:
        problems.append(f"the run from line {first} counts {count(summaries[-1], 'failure')}, "
                        f"{listed} of them the listed one")
    if dumps and not recomputes:
        problems.append(f"the layers of the run from line {first} were not recomputed")
    elif recomputes and recomputes[-1] != 0:
        problems.append(f"the recompute of the run from line {first} counts {count(recomputes[-1], 'failure')}")
    return problems, listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--failure", required=True, help="the known failure line, matched exactly")
    parser.add_argument("--report", type=int, default=10, help="other failure lines to print")
    args = parser.parse_args()
    failure = args.failure.rstrip()

    # Reject a listed line that no failure form covers
    if not failure or not is_failure(failure):
        print(f"known_failure: the listed line is not a failure line: {failure!r}")
        return 1

    with open(args.log, encoding="utf-8", errors="replace") as handle:
        lines = [text.rstrip() for text in handle]

    # Judge each run's end and counts
    problems = []
    listed = 0
    runs = split_runs(lines)
    if not runs:
        problems.append("no simulator run started")
    for run in runs:
        run_problems, run_listed = judge_run(run, failure)
        problems.extend(run_problems)
        listed += run_listed
    if runs and listed == 0:
        problems.append("the listed failure was not reported")

    # Every failure line must be the listed one
    others = [(number, line) for number, line in enumerate(lines, 1)
              if line != failure and is_failure(line)]
    if others:
        problems.append(f"{count(len(others), 'other failure line')} in the log")

    for problem in problems:
        print(f"known_failure: {problem}")
    for number, line in others[:args.report]:
        print(f"known_failure: line {number}: {line}")
    if problems:
        print(f"known_failure: {args.log} holds more than the listed failure")
        return 1
    print(f"known_failure: {count(listed, 'listed failure')} in {count(len(runs), 'run')} and no other failure")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except OSError as error:
        print(f"known_failure: {error}")
        sys.exit(1)
