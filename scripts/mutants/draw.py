#!/usr/bin/env python3
"""Draw the mutant rows of one unit"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import table  # noqa: E402

# Units, their RTL folders, the name their unit tests start with, and how many of
# their rows are control lines. Six units take two control rows and six take
# one, so half of the rows are control lines. The first ten units were drawn
# together, the estimator and the rebuild engine later, each when its tests
# first passed.
ROWS_PER_UNIT = 3
UNITS = {
    "ingress": ("rtl/ingress", ["ingress"], 1),
    "mapper": ("rtl/mapper", ["mapper", "llr_mapper"], 1),
    "scheduler": ("rtl/sched", ["sched", "dec_sched"], 2),
    "core": ("rtl/core", ["dec_core"], 1),
    "sequencer": ("rtl/seq", ["seq", "sequencer", "job_tracker"], 2),
    "checker": ("rtl/checker", ["checker"], 1),
    "writer": ("rtl/writer", ["out_writer", "writer"], 2),
    "registers": ("rtl/regs", ["regs"], 2),
    "escalation": ("rtl/esc", ["escalation"], 2),
    "common": ("rtl/common", ["common"], 1),
    "estimator": ("rtl/est", ["est"], 1),
    "rebuild": ("rtl/rebuild", ["rebuild"], 2),
}

SEED = "nouadhibou-ldpc mutants"

# Files that hold assertions or bind them, never design logic
ASSERTION_FILE = re.compile(r"_(checker|sva|bind)\.sv$")

CONTROL_WORDS = {
    "state", "valid", "ready", "vld", "rdy", "fire", "busy", "idle", "done", "start", "last",
    "first", "count", "counter", "cnt", "ptr", "pointer", "head", "tail", "full", "empty",
    "grant", "gnt", "req", "request", "ack", "credit", "credits", "enable", "en", "stall",
    "pending", "outstanding", "issued", "step", "phase", "beat", "finishing", "used", "wrap",
    "hold", "flush", "sel", "select", "next", "accept", "take", "push", "pop", "free", "owner",
    "active", "running", "commit",
}
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|var|automatic|static|"
    r"localparam|parameter|typedef|genvar|input|output|inout|const)\b")
SKIPPED_START = re.compile(
    r"^(for|foreach|while|repeat|begin|end\w*|else\s*$|else\s+begin|"
    r"(unique\s+|priority\s+)?case[zx]?\b|default\s*:\s*(begin)?\s*$|"
    r"assert|assume|cover|\$|`|initial|final|generate|module|import|return\s*;)")
PROCEDURE_START = re.compile(r"^(always(_ff|_comb|_latch)?|function|task)\b")
OPERATOR_NAMES = ["negate condition", "swap == and !=", "swap < and <=", "swap + and -",
                  "swap & and |", "constant +1 or -1", "drop a term", "swap 1'b0 and 1'b1",
                  "swap ternary operands", "invert right-hand side"]


def strip_comments(text):
    """Blank out comments and string contents, keeping line lengths and breaks."""
    out = []
    index, length = 0, len(text)
    while index < length:
        char = text[index]
        if text.startswith("//", index):
            end = text.find("\n", index)
            end = length if end < 0 else end
            out.append(" " * (end - index))
            index = end
        elif text.startswith("/*", index):
            end = text.find("*/", index + 2)
            end = length if end < 0 else end + 2
            out.append("".join("\n" if c == "\n" else " " for c in text[index:end]))
            index = end
        elif char == '"':
            end = index + 1
            while end < length and text[end] != '"' and text[end] != "\n":
                end += 2 if text[end] == "\\" else 1
            end = min(end + 1, length)
            out.append('"' + " " * (end - index - 2) + '"')
            index = end
        else:
            out.append(char)
            index += 1
    return "".join(out).split("\n")


def words(code):
    return re.findall(r"\b(begin|end|case|casez|casex|endcase|fork|join\w*)\b", code)


def logic_lines(path):
    """Yield (line number, code without comments) for lines of procedural logic and assigns."""
    with open(path, encoding="utf-8") as handle:
        raw = handle.read()
    lines = strip_comments(raw)
    region = None
    depth = 0
    opened = False
    for number, code in enumerate(lines, start=1):
        stripped = code.strip()
        if not stripped:
            continue
        if region is None:
            if stripped.startswith("assign "):
                region = "assign"
                yield number, code
                if stripped.endswith(";"):
                    region = None
                continue
            match = PROCEDURE_START.match(stripped)
            if match:
                region = "function" if match.group(1) in ("function", "task") else "always"
                # An integer function only sizes the design at elaboration
                if re.match(r"^function\s+(automatic\s+)?(int|integer|longint)\b", stripped):
                    region = "constant"
                depth, opened = 0, False
                for word in words(stripped):
                    depth += 1 if word in ("begin", "case", "casez", "casex", "fork") else -1
                    opened = True
                if region == "always" and not opened and stripped.endswith(";"):
                    region = None
            continue
        if region == "assign":
            yield number, code
            if stripped.endswith(";"):
                region = None
            continue
        if region in ("function", "constant") and re.match(r"^end(function|task)\b", stripped):
            region = None
            continue
        if region == "constant":
            continue
        before = depth
        for word in words(stripped):
            depth += 1 if word in ("begin", "case", "casez", "casex", "fork") else -1
            opened = True
        if not DECLARATION.match(stripped) and not SKIPPED_START.match(stripped):
            if not re.match(r"^[\w'()]+\s*(,\s*[\w'()]+\s*)*:\s*(begin)?\s*$", stripped):
                yield number, code
        if region == "always":
            if opened and depth <= 0:
                region = None
            elif not opened and before == 0 and stripped.endswith(";"):
                region = None


def assignment_ops(code):
    """Positions (start, end) of assignment operators at bracket depth zero."""
    found = []
    depth = 0
    index = 0
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            two = code[index:index + 2]
            if two == "<=" and code[index - 1:index] not in "<>=!" and code[index + 2:index + 3] != "=":
                found.append((index, index + 2))
                index += 2
                continue
            if char == "=" and code[index - 1:index] not in "=!<>+-*&|^" and \
                    code[index + 1:index + 2] != "=":
                found.append((index, index + 1))
        index += 1
    return found


def protected(code):
    """Mask of positions that no operator touches: assignment operators and their targets."""
    mask = [False] * len(code)
    for start, end in assignment_ops(code):
        for position in range(start, end):
            mask[position] = True
        position = start - 1
        while position >= 0 and code[position] == " ":
            position -= 1
        bracket = 0
        while position >= 0:
            char = code[position]
            if char == "]":
                bracket += 1
            elif char == "[":
                bracket -= 1
            elif bracket == 0 and not (char.isalnum() or char in "_.$"):
                break
            mask[position] = True
            position -= 1
    match = re.match(r"^\s*assign\b", code)
    if match:
        for position in range(match.end()):
            mask[position] = True

    # Case labels and cast widths are not logic
    match = re.match(r"^\s*[\w'()]+(\s*,\s*[\w'()]+)*\s*:(?!:)", code)
    if match:
        for position in range(match.end()):
            mask[position] = True
    for index, char in enumerate(code):
        if char == "(":
            close = matching_paren(code, index)
            if close is not None and code[close + 1:close + 2] == "'":
                for position in range(index, close + 1):
                    mask[position] = True
    return mask


def bracket_depths(code):
    """Depth inside [...] at each position."""
    depths, depth = [], 0
    for char in code:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def free_matches(pattern, code, mask, outside_brackets=False):
    depths = bracket_depths(code)
    for match in re.finditer(pattern, code):
        span = range(match.start(), match.end())
        if any(mask[i] for i in span):
            continue
        if outside_brackets and depths[match.start()] > 0:
            continue
        yield match


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def matching_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def op_negate(code, mask):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    close = matching_paren(code, match.end() - 1)
    if close is None:
        return None
    inner = code[match.end():close]
    return replace(code, match.end() - 1, close + 1, f"(!({inner}))")


def op_equality(code, mask):
    for match in free_matches(r"(?<![=!<>])(==|!=)(?!=)", code, mask):
        other = "!=" if match.group(1) == "==" else "=="
        return replace(code, match.start(), match.end(), other)
    return None


def op_relation(code, mask):
    for match in free_matches(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code, mask):
        text = match.group(1)
        if text == ">" and code[match.start() - 1:match.start()] in ("-", "="):
            continue
        other = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text]
        return replace(code, match.start(), match.end(), other)
    return None


def op_add(code, mask):
    for match in free_matches(r"(?<![+\-])([+\-])(?![+\-:=])", code, mask, outside_brackets=True):
        before = code[:match.start()].rstrip()
        if not before or not (before[-1].isalnum() or before[-1] in "_)]'"):
            continue
        other = "-" if match.group(1) == "+" else "+"
        return replace(code, match.start(), match.end(), other)
    return None


def op_and_or(code, mask):
    for match in free_matches(r"(&&|\|\|)", code, mask):
        other = "||" if match.group(1) == "&&" else "&&"
        return replace(code, match.start(), match.end(), other)
    for match in free_matches(r"(?<![&|^~(])([&|])(?![&|=])", code, mask, outside_brackets=True):
        before = code[:match.start()].rstrip()
        if not before or not (before[-1].isalnum() or before[-1] in "_)]'"):
            continue
        other = "|" if match.group(1) == "&" else "&"
        return replace(code, match.start(), match.end(), other)
    return None


def op_constant(code, mask):
    sized = r"(?<![\w'])(\d+)'([sS]?)([dDhHbBoO])([0-9a-fA-F_]+)(?![\w'])"
    for match in free_matches(sized, code, mask, outside_brackets=True):
        width = int(match.group(1))
        if width < 2:
            continue
        base = {"d": 10, "h": 16, "b": 2, "o": 8}[match.group(3).lower()]
        value = int(match.group(4).replace("_", ""), base)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b"),
                  8: format(value, "o")}[base]
        text = f"{match.group(1)}'{match.group(2)}{match.group(3)}{digits}"
        return replace(code, match.start(), match.end(), text)
    for match in free_matches(r"(?<![\w'.$])(\d+)(?![\w'.])", code, mask, outside_brackets=True):
        return replace(code, match.start(), match.end(), str(int(match.group(1)) + 1))
    return None


def operand_end(code, start):
    """End of the operand that starts at start, or None."""
    index = start
    while index < len(code) and code[index] == " ":
        index += 1
    while index < len(code) and code[index] in "!~":
        index += 1
    if index >= len(code):
        return None
    if code[index] == "(":
        close = matching_paren(code, index)
        return None if close is None else close + 1
    match = re.match(r"[\w.$']+", code[index:])
    if not match:
        return None
    index += match.end()
    while index < len(code) and code[index] in "[(":
        if code[index] == "(":
            close = matching_paren(code, index)
        else:
            depth, close = 0, None
            for position in range(index, len(code)):
                depth += {"[": 1, "]": -1}.get(code[position], 0)
                if depth == 0:
                    close = position
                    break
        if close is None:
            return None
        index = close + 1
        match = re.match(r"[\w.$']*", code[index:])
        index += match.end()
    return index


def op_drop(code, mask):
    for match in free_matches(r"(&&|\|\|)", code, mask):
        end = operand_end(code, match.end())
        if end is None:
            continue
        start = match.start()
        while start > 0 and code[start - 1] == " ":
            start -= 1
        return code[:start] + code[end:]
    return None


def op_bit(code, mask):
    for match in free_matches(r"1'b[01]|(?<![\w'])'[01](?!\w)", code, mask):
        text = match.group(0)
        other = text[:-1] + ("0" if text.endswith("1") else "1")
        return replace(code, match.start(), match.end(), other)
    return None


def op_ternary(code, mask):
    for match in free_matches(r"\?", code, mask):
        depth, colon = 0, None
        for index in range(match.end(), len(code)):
            char = code[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
                if depth < 0:
                    break
            elif char == "?" and depth == 0:
                break
            elif char == ":" and depth == 0:
                colon = index
                break
        if colon is None:
            continue
        depth, end = 0, None
        for index in range(colon + 1, len(code)):
            char = code[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
                if depth < 0:
                    end = index
                    break
            elif char in ";," and depth == 0:
                end = index
                break
            elif char in "?:" and depth == 0:
                break
        if end is None:
            continue
        first = code[match.end():colon].strip()
        second = code[colon + 1:end].strip()
        if not first or not second or first == second:
            continue
        return code[:match.end()] + f" {second} : {first}" + code[end:]
    return None


def op_invert(code, mask):
    ops = assignment_ops(code)
    stripped = code.rstrip()
    if not ops or not stripped.endswith(";"):
        return None
    end_of_op = ops[0][1]
    rhs = code[end_of_op:len(stripped) - 1].strip()
    # A named constant may be an enumeration value, which cannot be inverted
    if not rhs or re.fullmatch(r"[A-Z][A-Za-z0-9_]*", rhs):
        return None
    return code[:end_of_op] + f" ~({rhs});" + code[len(stripped):]


OPERATORS = [op_negate, op_equality, op_relation, op_add, op_and_or, op_constant, op_drop,
             op_bit, op_ternary, op_invert]


def mutate(code, row_id):
    """First operator that applies, in the fixed order started at the row id."""
    mask = protected(code)
    for step in range(len(OPERATORS)):
        index = (row_id + step) % len(OPERATORS)
        new = OPERATORS[index](code, mask)
        if new is not None and new != code:
            return OPERATOR_NAMES[index], new
    return None


def classify(code):
    stripped = code.strip()
    if re.match(r"^(end\s+)?(else\s+)?if\b", stripped):
        return "control"
    mask = protected(code)
    if any(True for _ in free_matches(r"==|!=|(?<![<>=])(>=|<|>)(?![<>=])", code, mask)):
        return "control"
    for name in re.findall(r"[A-Za-z_]\w*", stripped):
        if set(name.lower().split("_")) & CONTROL_WORDS:
            return "control"
    return "datapath"


def expand_list(path, seen=None):
    """Files of a file list, with -F and -f lists followed, as absolute paths."""
    seen = set() if seen is None else seen
    path = os.path.abspath(path)
    if path in seen or not os.path.isfile(path):
        return []
    seen.add(path)
    folder = os.path.dirname(path)
    files = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//", 1)[0].split("#", 1)[0].strip()
            if not line:
                continue
            parts = line.split()
            if parts[0] == "-F" and len(parts) > 1:
                files += expand_list(os.path.join(folder, parts[1]), seen)
            elif parts[0] == "-f" and len(parts) > 1:
                files += expand_list(parts[1], seen)
            elif not line.startswith(("-", "+")):
                files.append(os.path.abspath(os.path.join(folder, line)))
    return files


def read_tests(root):
    tests = []
    with open(os.path.join(root, "dv/tests.list"), encoding="utf-8") as handle:
        for raw in handle:
            words_ = raw.split("#", 1)[0].split()
            if len(words_) < 4:
                continue
            if "only=sim" in words_[4:] or "known_issue" in words_[4:]:
                continue
            tests.append((words_[0], words_[1]))
    return tests


def unit_test(root, tests, prefixes, path):
    """First unit test of the unit whose file list holds path."""
    target = os.path.abspath(path)
    for name, flist in tests:
        if not any(name == p or name.startswith(p + "_") for p in prefixes):
            continue
        if not flist.startswith("dv/unit/"):
            continue
        if target in expand_list(os.path.join(root, flist)):
            return name
    return None


def candidates(root, unit):
    folder, prefixes, _ = UNITS[unit]
    tests = read_tests(root)
    found = {"control": [], "datapath": []}
    uncovered = []
    absolute = os.path.join(root, folder)
    if not os.path.isdir(absolute):
        raise SystemExit(f"ERROR: {folder} does not exist")
    for name in sorted(os.listdir(absolute)):
        if not name.endswith(".sv") or ASSERTION_FILE.search(name):
            continue
        path = os.path.join(absolute, name)
        relative = os.path.relpath(path, root)
        test = unit_test(root, tests, prefixes, path)
        if test is None:
            uncovered.append(relative)
            continue
        with open(path, encoding="utf-8") as handle:
            text_lines = handle.read().split("\n")
        for number, code in logic_lines(path):
            old = text_lines[number - 1]
            if mutate(code, 0) is None:
                continue
            found[classify(code)].append((relative, number, old, code, test))
    return found, uncovered


def random_source(label):
    """Fixed bytes for shuf, made from the seed and the label."""
    data = hashlib.shake_256(f"{SEED}:{label}".encode()).digest(1 << 16)
    handle = tempfile.NamedTemporaryFile(prefix="mutants-", suffix=".bin", delete=False)
    handle.write(data)
    handle.close()
    return handle.name


def shuffled(items, label):
    keys = [f"{item[0]}:{item[1]}" for item in items]
    source = random_source(label)
    try:
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    by_key = dict(zip(keys, items))
    return [by_key[key] for key in result.stdout.split()]


def with_code(old, code, new_code):
    """The mutated line, with the comment of the old line kept."""
    return new_code.rstrip() + old[len(code.rstrip()):]


def main():
    parser = argparse.ArgumentParser(description="Draw the mutant rows of one unit and append "
                                     "them to the mutant table.")
    parser.add_argument("--unit", required=True, choices=sorted(UNITS))
    parser.add_argument("--refill", action="store_true",
                        help="draw only enough new rows to replace rows that left the table")
    parser.add_argument("--hold", action="store_true",
                        help="mark the new rows as not yet in continuous integration")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    parser.add_argument("--list", action="store_true", help="print the candidate lines")
    args = parser.parse_args()

    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    rows = table.read_rows(root)
    own = [row for row in rows if row["unit"] == args.unit]
    live = [row for row in own if not table.is_removed(row)]
    if own and not args.refill:
        print(f"ERROR: {args.unit} was drawn already (rows "
              f"{', '.join(str(row['id']) for row in own)}); a unit is drawn once")
        return 1
    if args.refill and not own:
        print(f"ERROR: {args.unit} has not been drawn, so there is nothing to refill")
        return 1

    print(f"draw: listing the logic lines of {args.unit}")
    found, uncovered = candidates(root, args.unit)
    for path in uncovered:
        print(f"draw: {path} is in no unit test of {args.unit}, so none of its lines is drawn")
    print(f"draw: {len(found['control'])} control and {len(found['datapath'])} datapath lines")
    if args.list:
        for group in ("control", "datapath"):
            for relative, number, old, _, test in found[group]:
                print(f"{group:<8} {relative}:{number} [{test}] {old.strip()}")

    control_share = UNITS[args.unit][2]
    wanted = {"control": control_share, "datapath": ROWS_PER_UNIT - control_share}
    for row in live:
        wanted[row["class"]] -= 1
    used = {(row["file"], row["line"]) for row in own}
    next_id = max((row["id"] for row in rows), default=0) + 1

    drawn = []
    for group in ("control", "datapath"):
        order = [item for item in shuffled(found[group], f"{args.unit}:{group}")
                 if (item[0], item[1]) not in used]
        if len(order) < wanted[group]:
            print(f"ERROR: {args.unit} has only {len(order)} unused {group} lines, "
                  f"{wanted[group]} wanted")
            return 1
        for relative, number, old, code, test in order[:max(0, wanted[group])]:
            drawn.append((group, relative, number, old, code, test))

    new_rows = []
    for group, relative, number, old, code, test in drawn:
        operator, new_code = mutate(code, next_id)
        new_rows.append({
            "id": next_id, "unit": args.unit, "file": relative, "line": number, "class": group,
            "operator": operator, "old": old, "new": with_code(old, code, new_code), "test": test,
            "ci": "no" if args.hold else "yes", "result": "", "disposition": ""})
        next_id += 1

    for row in new_rows:
        print(f"draw: row {row['id']} {row['class']:<8} {row['file']}:{row['line']} "
              f"({row['operator']}, test {row['test']})")
        print(f"      old: {row['old'].strip()}")
        print(f"      new: {row['new'].strip()}")
    if args.dry_run:
        print("draw: dry run, table not written")
        return 0
    table.write_rows(root, rows + new_rows)
    print(f"draw: {len(new_rows)} rows appended to {table.TABLE_CSV}, {table.TABLE_RST} rewritten")
    return 0


if __name__ == "__main__":
    sys.exit(main())
