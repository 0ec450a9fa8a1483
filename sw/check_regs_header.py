#!/usr/bin/env python3
"""Register header against the interface specification"""

import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
HEADER = os.path.join(ROOT, "sw", "ndb_regs.h")
INTERFACE = os.path.join(ROOT, "doc", "interface.rst")
MODEL = os.path.join(ROOT, "dv", "models", "ndb_ref_model_pkg.sv")
KINDS = 7
ENTRIES = 16

PROBE = r"""
#include <stdio.h>
#include "ndb_regs.h"

int main(void)
{
  for (unsigned kind = 0u; kind < NDB_PAGE_KINDS; kind++) {
    for (unsigned entry = 0u; entry < NDB_RETRY_ENTRIES; entry++) {
      printf("reset %u %u 0x%08X 0x%03X\n", kind, entry, (unsigned)NDB_RETRY_RESET(kind, entry),
             (unsigned)NDB_RETRY_REG(kind, entry));
    }
  }
  printf("end 0x%03X\n", (unsigned)NDB_RETRY_TABLE_END);
  for (unsigned qlc = 0u; qlc < 2u; qlc++) {
    for (unsigned page = 0u; page < 4u; page++) {
      printf("kind %u %u %u\n", qlc, page, (unsigned)NDB_PAGE_KIND(qlc, page));
    }
  }
  printf("short %u 0x%04X\n", (unsigned)NDB_QLC_LLR_TABLE(5u, 3u, 2u),
         (unsigned)NDB_QLC_LLR_REG(NDB_QLC_LLR_TABLE(5u, 3u, 2u), 7u));
  printf("wide %u 0x%04X\n", (unsigned)NDB_QLC_LLR_TABLE4(5u, 3u),
         (unsigned)NDB_QLC_LLR4_REG(NDB_QLC_LLR_TABLE4(5u, 3u), 13u));
  printf("commit 0x%03X 0x%03X\n", (unsigned)NDB_QLC_LLR_COMMIT(7u),
         (unsigned)NDB_QLC_LLR4_COMMIT(7u));
  printf("features 0x%03X 0x%08X 0x%08X 0x%08X 0x%08X\n", (unsigned)NDB_FEATURES,
         (unsigned)NDB_FEATURES_VALUE, (unsigned)NDB_FEATURES_SOFT4, (unsigned)NDB_FEATURES_QLC,
         (unsigned)NDB_FEATURES_NEIGHBOR);
  printf("register CTRL 0x%03X 0x%08X\n", (unsigned)NDB_CTRL, (unsigned)NDB_CTRL_RESET);
  printf("register BLOCK_ROWS 0x%03X 0x%08X\n", (unsigned)NDB_BLOCK_ROWS,
         (unsigned)NDB_BLOCK_ROWS_RESET);
  printf("register NBR_LLR_TABLE 0x%04X\n", (unsigned)NDB_NBR_LLR_TABLE_BASE);
  printf("register NBR_LLR_TABLE4 0x%04X\n", (unsigned)NDB_NBR_LLR_TABLE4_BASE);
  printf("ctrl-nbr 0x%08X\n", (unsigned)NDB_CTRL_NBR_EN_MASK);
  printf("block-rows 0x%08X %u\n", (unsigned)NDB_BLOCK_ROWS_MASK, (unsigned)NDB_BLOCK_ROWS_MAX);
  for (unsigned rows = 0u; rows <= NDB_BLOCK_ROWS_MAX; rows += 8u) {
    printf("last-row %u %u %u %u\n", rows, (unsigned)NDB_LAST_BLOCK_ROW(0u, rows),
           (unsigned)NDB_LAST_BLOCK_ROW(0xFFu, rows), (unsigned)NDB_LAST_BLOCK_ROW(0xFFFFFFu, rows));
  }
  printf("nbr %u 0x%04X 0x%04X %u %u\n", (unsigned)NDB_NBR_LLR_TABLE(5u, 6u),
         (unsigned)NDB_NBR_LLR_REG(NDB_NBR_LLR_TABLE(5u, 6u), NDB_NBR_LLR_INDEX(5u, 1u)),
         (unsigned)NDB_NBR_LLR4_REG(NDB_NBR_LLR_TABLE(5u, 6u), NDB_NBR_LLR4_INDEX(13u, 1u)),
         (unsigned)NDB_NBR_LLR_ENTRIES, (unsigned)NDB_NBR_LLR4_ENTRIES);
  printf("nbr-commit 0x%03X 0x%03X\n", (unsigned)NDB_NBR_LLR_COMMIT(7u),
         (unsigned)NDB_NBR_LLR4_COMMIT(7u));
  return 0;
}
"""


def reset_table():
    """Reset values of the interface specification's retry table, by kind and entry."""
    text = open(INTERFACE, encoding="utf-8").read()
    section = text[text.index("\nRetry table\n"):text.index("\nLLR tables\n")]
    table = {}
    for line in section.splitlines():
        words = line.split()
        if len(words) == KINDS + 1 and words[0].isdigit():
            for kind, value in enumerate(words[1:]):
                table[(kind, int(words[0]))] = int(value.replace("_", ""), 16)
    if len(table) != KINDS * ENTRIES:
        sys.exit(f"ERROR: {len(table)} reset values found in the interface specification")
    return table


def register_row(name):
    """Address, access and reset value of a register in the register map."""
    text = open(INTERFACE, encoding="utf-8").read()
    match = re.search(r"^(0x[0-9A-F]+)\s+``" + name + r"``\s+(\w+)\s+(0x[0-9A-F_]+|\d+|see below)\s",
                      text, re.MULTILINE)
    if not match:
        sys.exit(f"ERROR: no {name} row in the interface specification's register map")
    reset = match.group(3)
    return (int(match.group(1), 16), match.group(2),
            None if reset == "see below" else int(reset.replace("_", ""), 0))


def check_register(words, errors):
    """Header offset and reset value of a register against its register map row."""
    name = words[0]
    address, access, reset = register_row(name)
    header = [int(word, 16) for word in words[1:]]
    print(f"check: {name} at 0x{address:03X}, {access}")
    if header[0] != address:
        errors.append(f"{name} at 0x{header[0]:03X}, specification 0x{address:03X}")
    if len(header) > 1 and header[1] != reset:
        errors.append(f"{name} reset 0x{header[1]:08X}, specification 0x{reset:08X}")


def features_row():
    """Address, access, value and named bits of FEATURES in the register map."""
    text = open(INTERFACE, encoding="utf-8").read()
    match = re.search(r"^(0x[0-9A-F]+)\s+``FEATURES``\s+(\w+)\s+(0x[0-9A-F_]+)\s+(.*\n(?:\s{40,}.*\n)*)",
                      text, re.MULTILINE)
    if not match:
        sys.exit("ERROR: no FEATURES row in the interface specification's register map")
    description = " ".join(match.group(4).split())
    bits = {}
    for bit, name in re.findall(r"\[(\d+)\]\s+([^,\[]+)", description):
        bits[name.strip()] = int(bit)
    return (int(match.group(1), 16), match.group(2), int(match.group(3).replace("_", ""), 16),
            bits)


def model_features():
    """Address and value of FEATURES in the reference model's register map."""
    text = open(MODEL, encoding="utf-8").read()
    address = re.search(r"R_FEATURES\s*=\s*16'h([0-9A-Fa-f_]+)\s*;", text)
    value = re.search(r"R_FEATURES:\s*return\s+32'h([0-9A-Fa-f_]+)\s*;", text)
    if not address or not value:
        sys.exit("ERROR: FEATURES not found in the reference model's register map")
    return int(address.group(1).replace("_", ""), 16), int(value.group(1).replace("_", ""), 16)


def check_features(words, errors):
    """Header and model FEATURES against the interface specification."""
    address, access, value, bits = features_row()
    print(f"check: FEATURES at 0x{address:03X}, {access}, 0x{value:08X}, bits {bits}")
    soft4 = bits.get("four-level soft input")
    qlc = bits.get("QLC dies with an offset per read threshold")
    neighbor = bits.get("neighbor read")
    if access != "RO" or soft4 is None or qlc is None:
        errors.append(f"FEATURES row of the specification not understood: {access} {bits}")
        return
    if len(bits) != (2 if neighbor is None else 3):
        errors.append(f"FEATURES row names bits that this check does not know: {bits}")
    header = [int(word, 16) for word in words]
    if header[0] != address:
        errors.append(f"NDB_FEATURES 0x{header[0]:03X}, specification 0x{address:03X}")
    if header[1] != value:
        errors.append(f"NDB_FEATURES_VALUE 0x{header[1]:08X}, specification 0x{value:08X}")
    if header[2] != 1 << soft4:
        errors.append(f"NDB_FEATURES_SOFT4 0x{header[2]:08X}, specification bit {soft4}")
    if header[3] != 1 << qlc:
        errors.append(f"NDB_FEATURES_QLC 0x{header[3]:08X}, specification bit {qlc}")
    named = (1 << soft4) | (1 << qlc)
    if neighbor is None:
        # Until the row names it, the neighbor bit must not be one the row gives
        print("check: FEATURES row does not name the neighbor read")
        if header[4] & named:
            errors.append(f"NDB_FEATURES_NEIGHBOR 0x{header[4]:08X} is a bit the row names")
    else:
        named |= 1 << neighbor
        if header[4] != 1 << neighbor:
            errors.append(f"NDB_FEATURES_NEIGHBOR 0x{header[4]:08X}, specification bit {neighbor}")
    if value != named:
        errors.append(f"FEATURES value 0x{value:08X} is not its named bits")
    model = model_features()
    if model != (address, value):
        errors.append(f"reference model FEATURES at 0x{model[0]:03X} reads 0x{model[1]:08X}")


def probe_output():
    """Compile and run the probe against the header; return its lines."""
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "probe.c")
        program = os.path.join(folder, "probe")
        open(source, "w", encoding="utf-8").write(PROBE)
        compiler = os.environ.get("CC", "cc")
        subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", os.path.dirname(HEADER),
                        source, "-o", program], check=True)
        return subprocess.run([program], check=True, capture_output=True,
                              text=True).stdout.splitlines()


def main():
    expected = reset_table()
    print(f"check: {len(expected)} reset values from the interface specification")
    errors = []
    lines = probe_output()
    print(f"check: probe compiled against the header, {len(lines)} lines")
    seen = 0
    features = 0
    registers = 0
    for line in lines:
        words = line.split()
        if words[0] == "reset":
            kind, entry = int(words[1]), int(words[2])
            value, address = int(words[3], 16), int(words[4], 16)
            seen += 1
            if value != expected[(kind, entry)]:
                errors.append(f"kind {kind} entry {entry}: header 0x{value:08X}, "
                              f"specification 0x{expected[(kind, entry)]:08X}")
            if address != 0x400 + 64 * kind + 4 * entry:
                errors.append(f"kind {kind} entry {entry}: register 0x{address:03X}")
        elif words[0] == "end" and int(words[1], 16) != 0x5C0:
            errors.append(f"retry table end {words[1]}")
        elif words[0] == "kind":
            qlc, page, kind = map(int, words[1:])
            if kind != (3 + page if qlc else page):
                errors.append(f"page kind of cell {qlc} page {page} is {kind}")
        elif words[0] == "short" and (int(words[1]), int(words[2], 16)) != (
                (5 * 4 + 3) * 3 + 1, 0x3000 + 8 * ((5 * 4 + 3) * 3 + 1) + 4):
            errors.append(f"QLC short table of die 5, top, sense 2: {words[1:]}")
        elif words[0] == "wide" and (int(words[1]), int(words[2], 16)) != (
                5 * 4 + 3, 0x3800 + 16 * (5 * 4 + 3) + 12):
            errors.append(f"QLC wide table of die 5, top: {words[1:]}")
        elif words[0] == "commit" and words[1:] != ["0x207", "0x307"]:
            errors.append(f"QLC commits {words[1:]}")
        elif words[0] == "features":
            features += 1
            check_features(words[1:], errors)
        elif words[0] == "register":
            registers += 1
            check_register(words[1:], errors)
        elif words[0] == "ctrl-nbr" and int(words[1], 16) != 1 << 4:
            errors.append(f"CTRL neighbor read mask {words[1]}")
        elif words[0] == "block-rows" and (int(words[1], 16), int(words[2])) != (0x1F, 24):
            errors.append(f"BLOCK_ROWS field {words[1:]}")
        elif words[0] == "last-row":
            rows = int(words[1])
            expected = [int(row & ((1 << rows) - 1) == (1 << rows) - 1)
                        for row in (0, 0xFF, 0xFFFFFF)]
            if list(map(int, words[2:])) != expected:
                errors.append(f"last row of a block of 2^{rows} rows: {words[2:]}, "
                              f"expected {expected}")
        elif words[0] == "nbr" and (int(words[1]), int(words[2], 16), int(words[3], 16),
                                    int(words[4]), int(words[5])) != (
                5 * 7 + 6, 0x4000 + 16 * (5 * 7 + 6) + 4 * ((5 + 8) // 4),
                0x4800 + 32 * (5 * 7 + 6) + 4 * ((13 + 16) // 4), 16, 32):
            errors.append(f"neighbor table of die 5, kind 6: {words[1:]}")
        elif words[0] == "nbr-commit" and words[1:] != ["0x407", "0x507"]:
            errors.append(f"neighbor commits {words[1:]}")
    if seen != KINDS * ENTRIES:
        errors.append(f"{seen} reset values from the header")
    if features != 1:
        errors.append(f"{features} FEATURES lines from the probe")
    if registers != 4:
        errors.append(f"{registers} register lines from the probe")
    for error in errors:
        print(f"ERROR: {error}")
    if errors:
        sys.exit(f"check: FAILED, {len(errors)} mismatches")
    print("check: PASSED")


if __name__ == "__main__":
    main()
