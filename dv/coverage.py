#!/usr/bin/env python3
"""Line, branch and cover point coverage of each build"""

import argparse
import os
import re
import subprocess
import sys

LIMIT = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
EXCLUSION = re.compile(r'^(?:only=(\S+)\s+)?(?:module\s+(\w+)|'
                       r'([^\s:"]+)(?::([1-9]\d*)(?:-([1-9]\d*))?)?)'
                       r'((?:\s+"[^"]*")*)\s+([^\s"].*)$')


def list_files(path, files):
    words = iter(open(path, encoding="utf-8").read().split())
    for word in words:
        if word in ("-F", "-f"):
            base = os.path.dirname(path) if word == "-F" else "."
            list_files(os.path.join(base, next(words)), files)
        elif not word.startswith(("-", "+")):
            files.add(os.path.relpath(os.path.join(os.path.dirname(path), word)))
    return files


def parse_exclusions(path):
    entries = []
    for number, raw in enumerate(open(path, encoding="utf-8"), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION.match(text)
        build, module, file, first, last, quoted = match.groups()[:6] if match else (None,) * 6
        texts = re.findall(r'"([^"]*)"', quoted or "")
        first, last = int(first or 0), int(last or first or 0)
        needed = 0 if not first else 1 if last == first else 2
        if not match or file == "module" or last < first or len(texts) != needed or not all(
                fragment.strip() for fragment in texts):
            sys.exit(f"ERROR: {path}:{number}: needs a file, a file:line and the quoted text of "
                     f"the line, a file:first-last and the quoted text of both lines, or "
                     f"'module NAME', then its reason")
        entries.append({"line": number, "text": text, "build": build, "module": module,
                        "file": file and os.path.normpath(file), "first": first,
                        "last": last if first else int(1e9), "texts": texts, "used": 0})
    return entries


def drifted(entry):
    """Why a file entry no longer names the lines that it was written for, if it does not."""
    if entry["module"]:
        return None
    if not os.path.isfile(entry["file"]):
        return f"{entry['file']} is missing"
    lines = open(entry["file"], encoding="utf-8", errors="replace").read().splitlines()
    for number, fragment in zip((entry["first"], entry["last"]), entry["texts"]):
        if number > len(lines):
            return f"{entry['file']} has {len(lines)} lines, so no line {number}"
        held = lines[number - 1].strip()
        if " ".join(fragment.split()) not in " ".join(held.split()):
            return f"line {number} of {entry['file']} holds '{held}', not '{fragment}'"
    return None


def excludes(entry, build, point):
    """Whether an exclusion entry names a point of a build."""
    if entry["build"] not in (None, build):
        return False
    if entry["module"]:
        return point["module"] == entry["module"]
    return point["file"] == entry["file"] and entry["first"] <= point["l"] <= entry["last"]


def unreadable(path):
    lines = open(path, encoding="utf-8", errors="replace").read().splitlines()
    bad = [line for line in lines[1:] if line.strip() and not POINT.match(line)]
    if not lines or lines[0] != HEADER or bad or len(lines) < 2:
        return f"unparsed line: {bad[0][:80]}" if bad else "no header or no points"
    return None


def read_points(path, root):
    """Sum the merged points over instances, keyed by place and kind."""
    points = {}
    for raw in open(path, encoding="utf-8", errors="replace"):
        match = POINT.match(raw)
        if not match:
            if raw.strip() and not raw.startswith("#"):
                sys.exit(f"ERROR: {path}: unparsed line: {raw.strip()[:80]}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        file = os.path.relpath(os.path.join(root, fields.get("f", "")), root)
        key = tuple(fields.get(name) for name in ("l", "n", "t", "o", "bin")) + (file,)
        point = points.setdefault(key, {
            "file": file, "l": int(fields.get("l", 0)), "t": fields.get("t"), "count": 0,
            "module": fields.get("page", "").split("/", 1)[-1].split("__", 1)[0],
            "name": fields.get("o") or fields.get("bin", "")})
        point["count"] += int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser(description="Merge the Verilator coverage of each build and "
                                     "check it against the limits.")
    for option in ("--list", "--runs", "--out", "--exclusions"):
        parser.add_argument(option, required=True)
    parser.add_argument("--build", action="append", required=True, metavar="NAME=FILELIST")
    args = parser.parse_args()
    root = os.getcwd()
    os.makedirs(args.out, exist_ok=True)
    exclusions = parse_exclusions(args.exclusions)
    failures = []
    cover_hits = {}

    # Drop and fail every exclusion whose lines no longer hold its text
    for entry in exclusions:
        if problem := drifted(entry):
            failures.append(f"exclusion line {entry['line']} has moved or lost its file, "
                            f"so it is left out: {problem}")
            print(f"coverage: ERROR: exclusion line {entry['line']}: {problem}", flush=True)
    exclusions = [entry for entry in exclusions if not drifted(entry)]

    # Take each Verilator run of the list
    tests = []
    for raw in open(args.list, encoding="utf-8"):
        words = raw.split("#", 1)[0].split()
        if len(words) >= 4 and "only=sim" not in words:
            build = "small" if words[1].endswith("_small.f") else "large"
            tests.append((words[0], build, "known_issue" in words))

    for pair in args.build:
        build, flist = pair.split("=", 1)
        shipped = list_files(flist, set())

        # Gather the run files of this build
        files = []
        for name, test_build, known in tests:
            if test_build != build:
                continue
            path = os.path.join(args.runs, name, "verilator", "coverage.dat")
            if not os.path.isfile(path) and known:
                print(f"coverage: {build}: no file from known-issue test {name}, left out")
            elif not os.path.isfile(path):
                failures.append(f"{build}: no coverage file from {name} ({path})")
            elif problem := unreadable(path):
                failures.append(f"{build}: coverage file of {name} is unreadable: {problem}")
            else:
                files.append(path)
        if not files:
            failures.append(f"{build}: no coverage file to merge")
            continue

        # Merge them
        merged = os.path.join(args.out, f"{build}.dat")
        print(f"coverage: {build}: merging {len(files)} runs into {merged}", flush=True)
        done = subprocess.run(["verilator_coverage", "--write", merged] + files,
                              capture_output=True, text=True)
        if done.returncode != 0 or not os.path.isfile(merged):
            failures.append(f"{build}: merge failed: {done.stdout}{done.stderr}".strip())
            continue

        # Count the shipped lines and branches, and every cover point
        totals = {"line": [0, 0], "branch": [0, 0]}
        missed = []
        for point in read_points(merged, root).values():
            kind = point["t"]
            if point["file"].startswith("..") or not (
                    kind in ("user", "covergroup") or kind in totals and point["file"] in shipped):
                continue
            place = f"{point['file']}:{point['l']} {point['module']} {point['name']}"
            entry = next((entry for entry in exclusions if excludes(entry, build, point)), None)

            # Keep every cover point, and fail an exclusion that would have taken one
            if entry and kind not in totals:
                failures.append(f"{build}: exclusion line {entry['line']} matches cover point "
                                f"{place}, and cover points cannot be excluded")
                print(f"coverage: ERROR: {build}: exclusion line {entry['line']} matches cover "
                      f"point {place}", flush=True)
            elif entry:
                entry["used"] += 1
                continue
            if kind in totals:
                totals[kind][0] += point["count"] > 0
                totals[kind][1] += 1
                if point["count"] == 0:
                    missed.append(f"{kind} {place}")
            else:
                cover_hits[place] = cover_hits.get(place, 0) + point["count"]
                if point["count"] == 0:
                    print(f"coverage: {build}: cover point not hit in this build: {place}")
        open(os.path.join(args.out, f"{build}_missed.txt"), "w", encoding="utf-8").write(
            "".join(line + "\n" for line in sorted(missed)))
        for kind, (hit, total) in totals.items():
            share = 100.0 * hit / total if total else 0.0
            print(f"coverage: {build}: {kind} points {hit} of {total} hit, {share:.1f}%")
            if share < LIMIT:
                failures.append(f"{build}: {kind} points {share:.1f}% hit, under {LIMIT:.0f}%")
        print(f"coverage: {build}: points never hit listed in {build}_missed.txt")

    # Require every cover point hit in one build or the other
    for place, count in sorted(cover_hits.items()):
        if count == 0:
            failures.append(f"cover point never hit in either build: {place}")
    print(f"coverage: {sum(1 for count in cover_hits.values() if count)} of {len(cover_hits)} "
          "cover points hit")
    if not cover_hits:
        failures.append("no cover point found in the coverage files")

    for entry in exclusions:
        state = f"used by {entry['used']} points" if entry["used"] else "matches nothing"
        print(f"coverage: exclusion line {entry['line']} {state}: {entry['text']}")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print("coverage: " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
