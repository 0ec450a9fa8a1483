#!/usr/bin/env python3
"""Draw mutant rows of one unit and append them to the table"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import table  # noqa: E402
from run import flatten, test_entry  # noqa: E402

# Unit, its folder, its own test and how many of its three rows are control
UNITS = {
    "ingress": ("rtl/ingress", "ingress", 1), "mapper": ("rtl/mapper", "llr_mapper", 1),
    "scheduler": ("rtl/sched", "dec_sched", 2), "core": ("rtl/core", "dec_core", 1),
    "sequencer": ("rtl/seq", "seq_random", 2), "checker": ("rtl/checker", "checker", 1),
    "writer": ("rtl/writer", "out_writer", 2), "registers": ("rtl/regs", "regs", 2),
    "escalation": ("rtl/esc", "escalation", 2), "common": ("rtl/common", "common_crc", 1),
    "estimator": ("rtl/est", "est_refit", 1), "rebuild": ("rtl/rebuild", "rebuild", 2),
    "package": ("rtl/pkg", "regs", 1),
}
SEED = "nouadhibou-ldpc mutants"
CONTROL_WORDS = set("""state valid ready vld rdy fire busy idle done start last first count counter
    cnt ptr pointer head tail full empty grant gnt req request ack credit credits enable en stall
    pending outstanding issued step phase beat finishing used wrap hold flush sel select next
    accept take push pop free owner active running commit""".split())
LOGIC = re.compile(r"^\s*((end\s+)?(else\s+)?if\s*\(|assign\s|[\w.\[\]:+*' -]+\s*<?=[^=])")
SKIP = re.compile(r"^\s*(logic|wire|localparam|parameter|input|output|typedef|genvar|for\b|"
                  r"assert|assume|cover|\.|\$)")

# Fixed operator list, started at the row number
OPERATORS = [
    ("negate condition", r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$",
     lambda m: f"{m[1]}(!({m[2]})){m[3] or ''}"),
    ("swap == and !=", r"(?<=[^=!<>])(==|!=)(?!=)", lambda m: {"==": "!=", "!=": "=="}[m[1]]),
    ("swap < and <=", r"(?<=[\w)\]] )(<=|>=|<|>)(?=\s*[\w(])",
     lambda m: {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m[1]]),
    ("swap + and -", r"(?<=[\w)\]] )([+-])(?= [\w(])", lambda m: "-" if m[1] == "+" else "+"),
    ("swap & and |", r"(&&|\|\|)", lambda m: "||" if m[1] == "&&" else "&&"),
    ("constant +1 or -1", r"(?<![\w'])(\d+)(?![\w'])(?![^\[]*\])", lambda m: str(int(m[1]) + 1)),
    ("drop a term", r"\s*(&&|\|\|)\s*!?[\w.]+(\[[^\]]*\])?", lambda m: ""),
    ("swap 1'b0 and 1'b1", r"1'b([01])|(?<![\w'])'([01])(?!\w)",
     lambda m: m[0][:-1] + ("0" if m[0][-1] == "1" else "1")),
    ("swap ternary operands", r"\?\s*((?:\[[^\]]*\]|[^:;?\[])+?)\s*:\s*((?:\[[^\]]*\]|[^:;?\[])+?)\s*;", lambda m: f"? {m[2]} : {m[1]};"),
    ("invert right-hand side", r"(<?=\s*)(.*[^\s;])\s*;", lambda m: f"{m[1]}~({m[2]});"),
]


def mutate(code, row_id):
    """First operator from the row number on that changes the right-hand side."""
    split = re.search(r"(?<![=!<>])<?=(?!=)", code)
    keep = split.start() if split and not re.match(r"^\s*(end\s+)?(else\s+)?if\b", code) else 0
    for step in range(len(OPERATORS)):
        name, pattern, change = OPERATORS[(row_id + step) % len(OPERATORS)]
        new = code[:keep] + re.sub(pattern, change, code[keep:], count=1)
        if new != code:
            return name, new
    return None


def classify(text):
    code = re.sub(r"(?<![=!<>])<?=(?!=)", " ", text.split("//", 1)[0], count=1)
    names = {part for name in re.findall(r"[A-Za-z_]\w*", code) for part in name.lower().split("_")}
    compare = re.search(r"\bif\b|==|!=|(?<![<>=])(>=|<|>)(?![<>=])", code)
    return "control" if compare or names & CONTROL_WORDS else "datapath"


def changed_lines(revision, folder):
    """Line numbers per file of the folder added or changed since the revision."""
    # Ignore white space, so that a line which the formatter only realigned is not drawn
    diff = subprocess.run(["git", "diff", "-U0", "-w", revision, "--", folder], cwd=table.ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed, path = {}, None
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            start, _, count = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", text).groups()
            first, length = int(start), int(count) if count is not None else 1
            changed.setdefault(path, set()).update(range(first, first + length))
    return changed


def lines_of(unit, since=None, test=None, only=None):
    """(file, line number, text) of every logic line in the unit's own test, or in one file."""
    folder, own_test, _ = UNITS[unit]
    test = test or own_test
    changed = changed_lines(since, folder) if since else None
    used = set(flatten(os.path.join(table.ROOT, test_entry(test)[0])))
    found = []
    for name in sorted(os.listdir(os.path.join(table.ROOT, folder))):
        path = os.path.join(table.ROOT, folder, name)
        if not name.endswith(".sv") or re.search(r"_(checker|bind|sva|cover|cover_bind)\.sv$", name) \
                or path not in used or (only and os.path.join(folder, name) != only):
            continue
        for number, text in enumerate(open(path, encoding="utf-8").read().split("\n"), 1):
            code = text.split("//", 1)[0].rstrip()
            if changed is not None and number not in changed.get(os.path.join(folder, name), ()):
                continue
            if LOGIC.match(code) and not SKIP.match(code):
                found.append((os.path.join(folder, name), number, text))
    return found


def shuffled(items, label):
    """Items in the order shuf gives them with a fixed random source."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(hashlib.shake_256(f"{SEED}:{label}".encode()).digest(1 << 16))
        source.flush()
        keys = "\n".join(f"{file}:{number}" for file, number, _ in items) + "\n"
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=keys,
                               capture_output=True, text=True, check=True).stdout.split()
    by_key = {f"{file}:{number}": item for item in items for file, number, _ in [item]}
    return [by_key[key] for key in order]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, choices=sorted(UNITS))
    parser.add_argument("--refill", action="store_true",
                        help="replace the unit's rows that left the table")
    parser.add_argument("--since", metavar="REV",
                        help="draw further rows from the lines added or changed since REV")
    parser.add_argument("--control", type=int, default=1, help="control rows of a --since draw")
    parser.add_argument("--datapath", type=int, default=1, help="datapath rows of a --since draw")
    parser.add_argument("--test", help="test that runs a --since draw's rows (the unit's own)")
    parser.add_argument("--file", metavar="PATH",
                        help="draw a --since draw from this file of the unit alone")
    args = parser.parse_args()
    if args.file and (not args.since or os.path.dirname(args.file) != UNITS[args.unit][0]):
        print(f"ERROR: --file needs --since and a file of {UNITS[args.unit][0]}")
        return 1

    rows = table.read()
    own = [row for row in rows if row["unit"] == args.unit]
    if args.since:
        wanted = {"control": args.control, "datapath": args.datapath}
    elif bool(own) != args.refill:
        print(f"ERROR: {args.unit} {'was' if own else 'was not'} drawn before")
        return 1
    else:
        wanted = {"control": UNITS[args.unit][2], "datapath": 3 - UNITS[args.unit][2]}
        for row in own:
            wanted[row["class"]] -= row["result"] not in table.REMOVED
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max(row["id"] for row in rows) + 1
    print(f"draw: {args.unit}, wanted {wanted}")

    # Draw each class from the shuffled logic lines
    new_rows = []
    for group in ("control", "datapath"):
        pool = [item for item in lines_of(args.unit, args.since, args.test, args.file)
                if (item[0], item[2]) not in taken and classify(item[2]) == group]
        label = f"{args.unit}:{group}" + (f":since:{args.since}" if args.since else "")
        for file, number, text in shuffled(pool, label):
            if wanted[group] <= 0:
                break
            change = mutate(text.split("//", 1)[0].rstrip(), next_id)
            if change:
                new_rows.append(dict(
                    id=next_id, unit=args.unit, file=file, line=number, **{"class": group},
                    operator=change[0], old=text, new=change[1],
                    test=args.test or UNITS[args.unit][1],
                    ci="yes", result="", disposition=""))
                print(f"draw: row {next_id} {file}:{number} {change[0]}")
                next_id += 1
                wanted[group] -= 1
    table.write(rows + new_rows)
    print(f"draw: {len(new_rows)} rows added; commit the table before running them")
    return 0


if __name__ == "__main__":
    sys.exit(main())
