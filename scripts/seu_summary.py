#!/usr/bin/env python3
"""Add up the logs of an upset campaign split into runs, and print its figures."""

import argparse
import collections
import re
import sys

OUTCOMES = ("correct", "flagged", "miss", "hang")
TARGET_PERCENT = 99.0
TARGET_UPSETS = 2000

TALLY = re.compile(r"^seu: (unit|class) (.+) correct (\d+) flagged (\d+) miss (\d+) hang (\d+)$")
TOTAL = re.compile(r"^seu: total (\d+) upsets, (\d+) correct, (\d+) counted, (\d+) flagged, "
                   r"(\d+) missed, (\d+) hung, (\d+) cycles$")
MISSED = re.compile(r"^seu: missed (.+)$")
UNKNOWN = re.compile(r"^seu: unknown (\d+) upsets hit a flop bit that held an unknown value, "
                     r"(\d+) drawn again$")
ENDS = re.compile(r"^seu: ends correct (\d+) retried (\d+) wrong_data (\d+) no_retry (\d+) "
                  r"lasting (\d+) hang (\d+)$")
ENDINGS = ("correct", "retried", "wrong_data", "no_retry", "lasting", "hang")
ENDING_TEXT = {
    "correct": "correct",
    "retried": "flagged and retried, clean follow-up job",
    "wrong_data": "wrong data (delivered as OK, stray writes or nothing flagged)",
    "no_retry": "flagged without a retry (FAULT, DESC_LOST or a lost record)",
    "lasting": "lasting fault (clean follow-up job wrong)",
    "hang": "hang (no record within the bound)",
}
KNOWN_LINES = (
    re.compile(r"^seu: \d+ places, \d+ bits to draw from"),
    re.compile(r"^seu: job kind \d+ takes \d+ cycles without an upset$"),
    re.compile(r"^seu: [\d.]+ % of \d+ upsets correct or flagged and retried, target 99 %$"),
)


def read_log(path, tallies, misses):
    """Return the run's totals, unknown counts and ends, and a list of lines it could not parse."""
    total = None
    unknown = None
    ends = None
    unparsed = []
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.startswith("seu: "):
                continue
            match = TALLY.match(line)
            if match:
                counts = [int(value) for value in match.groups()[2:]]
                for outcome, count in zip(OUTCOMES, counts):
                    tallies[match.group(1)][match.group(2)][outcome] += count
                continue
            match = TOTAL.match(line)
            if match:
                total = [int(value) for value in match.groups()]
                continue
            match = MISSED.match(line)
            if match:
                misses.append(f"{path}: {match.group(1)}")
                continue
            match = UNKNOWN.match(line)
            if match:
                unknown = (int(match.group(1)), int(match.group(2)))
                continue
            match = ENDS.match(line)
            if match:
                ends = dict(zip(ENDINGS, (int(value) for value in match.groups())))
                continue
            if not any(pattern.match(line) for pattern in KNOWN_LINES):
                unparsed.append(line)
    return total, unknown, ends, unparsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--upsets", type=int, required=True,
                        help="upsets requested over all runs")
    parser.add_argument("logs", nargs="+")
    arguments = parser.parse_args()

    tallies = {"unit": collections.defaultdict(collections.Counter),
               "class": collections.defaultdict(collections.Counter)}
    misses = []
    sums = collections.Counter()
    failed = False
    for path in arguments.logs:
        try:
            total, unknown, ends, unparsed = read_log(path, tallies, misses)
        except OSError as error:
            print(f"FAIL seu, cannot read {path}: {error}")
            failed = True
            continue
        for line in unparsed:
            print(f"FAIL seu, {path} has a line that is not understood: {line}")
            failed = True
        if total is None or unknown is None or ends is None:
            print(f"FAIL seu, {path} has no final tally, the run did not finish")
            failed = True
            continue
        for name, value in zip(("upsets", "correct", "counted", "flagged", "missed", "hung",
                                "cycles"), total):
            sums[name] += value
        sums["unknown"] += unknown[0]
        sums["redrawn"] += unknown[1]
        for name in ENDINGS:
            sums["end_" + name] += ends[name]

    for kind in ("unit", "class"):
        print(f"by {kind} (correct, flagged and retried, missed, hung)")
        for name, counts in sorted(tallies[kind].items()):
            print(f"  {name:<36} {counts['correct']:>6} {counts['flagged']:>6} "
                  f"{counts['miss']:>6} {counts['hang']:>6}")
        kind_sum = sum(sum(counts.values()) for counts in tallies[kind].values())
        if kind_sum != sums["upsets"]:
            print(f"FAIL seu, the {kind} lines add up to {kind_sum} upsets, the totals to "
                  f"{sums['upsets']}")
            failed = True

    print(f"{len(misses)} misses and hangs")
    for line in misses:
        print(f"  {line}")
    if len(misses) != sums["missed"] + sums["hung"]:
        print(f"FAIL seu, {len(misses)} miss lines for {sums['missed'] + sums['hung']} misses "
              "and hangs")
        failed = True
    print(f"{sums['unknown']} upsets hit a flop bit that held an unknown value. "
          f"{sums['redrawn']} of them ended correct or flagged and retried, were not counted and were "
          "drawn again, and the rest are counted with their outcome")
    print("by end")
    for name in ENDINGS:
        print(f"  {ENDING_TEXT[name]:<62} {sums['end_' + name]:>6}")
    end_sum = sum(sums["end_" + name] for name in ENDINGS)
    missed_ends = sum(sums["end_" + name] for name in ("wrong_data", "no_retry", "lasting"))
    if (end_sum != sums["upsets"] or sums["end_correct"] != sums["correct"]
            or sums["end_retried"] != sums["flagged"] or missed_ends != sums["missed"]
            or sums["end_hang"] != sums["hung"]):
        print("FAIL seu, the end counts do not add up to the totals")
        failed = True
    if sums["upsets"] != arguments.upsets:
        print(f"FAIL seu, {sums['upsets']} upsets counted, {arguments.upsets} requested")
        failed = True

    good = sums["correct"] + sums["flagged"]
    percent = 100.0 * good / sums["upsets"] if sums["upsets"] else 0.0
    print(f"{sums['upsets']} upsets in {len(arguments.logs)} runs: {sums['correct']} correct "
          f"({sums['counted']} of them counted), {sums['flagged']} flagged and retried, "
          f"{sums['missed']} missed, {sums['hung']} hung, {sums['cycles']} cycles")
    print(f"target: at least {TARGET_PERCENT:.0f} % of {TARGET_UPSETS:,} upsets correct or "
          "flagged and retried")
    print(f"figure: {good} of {sums['upsets']:,} upsets correct or flagged and retried, "
          f"{percent:.2f} %")
    if sums["upsets"] != TARGET_UPSETS:
        print(f"note: this campaign has {sums['upsets']:,} upsets, not the target's "
              f"{TARGET_UPSETS:,}")
    if failed or sums["upsets"] == 0:
        sys.exit(1)
    if percent < TARGET_PERCENT:
        print("target missed")
        sys.exit(2)


if __name__ == "__main__":
    main()
