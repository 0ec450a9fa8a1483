#!/usr/bin/env python3
"""Scan a gatesyn lint log for messages that the project refuses.

The check fails when the log is missing or empty, when it lacks gatesyn's
header line, when a line is neither a message nor its continuation, and when
a refused message code appears.
"""

import argparse
import re
import sys

HEADER = re.compile(r"^generated-by: gatesyn ")
MESSAGE = re.compile(r"^(Warning|Note|Error|Info): \[([A-Z]+-\d+)\] ")
CONTINUATION = re.compile(r"^\s+\S")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="lint log of one build")
    parser.add_argument("--refuse", action="append", default=[], metavar="CODE",
                        help="message code that fails the check, such as SV-276")
    args = parser.parse_args()

    try:
        with open(args.log, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"ERROR: cannot read {args.log}: {error.strerror}")
        return 1
    if not lines:
        print(f"ERROR: {args.log} is empty")
        return 1
    if not HEADER.match(lines[0]):
        print(f"ERROR: {args.log} does not begin with the gatesyn header")
        return 1

    refused = []
    unparsed = []
    counts = {}
    for number, line in enumerate(lines[1:], start=2):
        match = MESSAGE.match(line)
        if match:
            code = match.group(2)
            counts[code] = counts.get(code, 0) + 1
            if code in args.refuse:
                refused.append(line)
        elif not line or CONTINUATION.match(line):
            continue
        else:
            unparsed.append(f"{number}: {line}")

    print(f"{args.log}: {len(lines)} lines, messages "
          + (", ".join(f"{code} x{count}" for code, count in sorted(counts.items())) or "none"))
    status = 0
    if unparsed:
        print(f"ERROR: {len(unparsed)} lines of {args.log} not understood:")
        for line in unparsed[:20]:
            print(f"  {line}")
        status = 1
    if refused:
        print(f"ERROR: {len(refused)} refused messages in {args.log}:")
        for line in refused:
            print(f"  {line}")
        status = 1
    if status == 0:
        print(f"{args.log}: none of {', '.join(args.refuse) or 'no codes'} found")
    return status


if __name__ == "__main__":
    sys.exit(main())
