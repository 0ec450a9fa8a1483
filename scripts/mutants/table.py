"""Mutant table and the document generated from it"""

import csv
import os

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CSV = os.path.join(ROOT, "dv/mutants.csv")
RST = os.path.join(ROOT, "doc/mutants.rst")
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "ci",
          "result", "disposition"]
REMOVED = {"no-build": "does not build", "line-gone": "its line is gone"}
MAX_WAIVED = 2


def read():
    with open(CSV, newline="", encoding="utf-8") as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        row["id"], row["line"] = int(row["id"]), int(row["line"])
    return rows


def write(rows):
    with open(CSV, "w", newline="", encoding="utf-8") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(sorted(rows, key=lambda row: row["id"]))
    write_rst(rows)


def update(changes):
    """Write the given fields of the given rows into the table as it is now."""
    rows = read()
    for row in rows:
        row.update(changes.get(row["id"], {}))
    write(rows)


def cell(text):
    text = text.strip()
    return f"``{text}``" if text and "`" not in text else text.replace("`", "\\`")


def list_table(rows, columns):
    lines = ["", ".. list-table::", "   :header-rows: 1", ""]
    for cells in [[title for title, _ in columns]] + [[str(get(row)) for _, get in columns]
                                                      for row in rows]:
        lines += [f"   * - {cells[0]}"] + [f"     - {text}".rstrip() for text in cells[1:]]
    return lines


def write_rst(rows):
    live = [row for row in rows if row["result"] not in REMOVED]
    gone = [row for row in rows if row["result"] in REMOVED]
    count = lambda key, value: sum(row[key] == value for row in live)  # noqa: E731
    text = open(os.path.join(os.path.dirname(__file__), "mutants_head.rst"),
                encoding="utf-8").read().format(
        rows=len(live), control=count("class", "control"), ci=count("ci", "yes"),
        killed=count("result", "killed"), waived=sum(row["disposition"].startswith("waived")
                                                     for row in live),
        equivalent=sum(row["disposition"].startswith("equivalent") for row in live),
        max_waived=MAX_WAIVED).rstrip("\n").split("\n")
    text += list_table(live, [
        ("Id", lambda r: r["id"]), ("Unit", lambda r: r["unit"]),
        ("File and line", lambda r: f"{r['file']}:{r['line']}"), ("Class", lambda r: r["class"]),
        ("Operator", lambda r: r["operator"]), ("Old text", lambda r: cell(r["old"])),
        ("New text", lambda r: cell(r["new"])), ("Test", lambda r: r["test"]),
        ("In CI", lambda r: r["ci"]), ("Result", lambda r: r["result"] or "not run")])
    noted = [row for row in live if row["disposition"]]
    if noted:
        text += ["", "Dispositions", "------------"]
        text += list_table(noted, [("Id", lambda r: r["id"]),
                                   ("Disposition", lambda r: r["disposition"])])
    if gone:
        text += ["", "Rows that left the table", "------------------------"]
        text += list_table(gone, [("Id", lambda r: r["id"]),
                                  ("File and line", lambda r: f"{r['file']}:{r['line']}"),
                                  ("Old text", lambda r: cell(r["old"])),
                                  ("Reason", lambda r: REMOVED[r["result"]])])
    with open(RST, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
