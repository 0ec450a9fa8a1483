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
  printf("features 0x%03X 0x%08X 0x%08X 0x%08X\n", (unsigned)NDB_FEATURES,
         (unsigned)NDB_FEATURES_VALUE, (unsigned)NDB_FEATURES_SOFT4, (unsigned)NDB_FEATURES_QLC);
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
    if access != "RO" or soft4 is None or qlc is None:
        errors.append(f"FEATURES row of the specification not understood: {access} {bits}")
        return
    header = [int(word, 16) for word in words]
    if header[0] != address:
        errors.append(f"NDB_FEATURES 0x{header[0]:03X}, specification 0x{address:03X}")
    if header[1] != value:
        errors.append(f"NDB_FEATURES_VALUE 0x{header[1]:08X}, specification 0x{value:08X}")
    if header[2] != 1 << soft4:
        errors.append(f"NDB_FEATURES_SOFT4 0x{header[2]:08X}, specification bit {soft4}")
    if header[3] != 1 << qlc:
        errors.append(f"NDB_FEATURES_QLC 0x{header[3]:08X}, specification bit {qlc}")
    if value != (1 << soft4) | (1 << qlc):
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
    if seen != KINDS * ENTRIES:
        errors.append(f"{seen} reset values from the header")
    if features != 1:
        errors.append(f"{features} FEATURES lines from the probe")
    for error in errors:
        print(f"ERROR: {error}")
    if errors:
        sys.exit(f"check: FAILED, {len(errors)} mismatches")
    print("check: PASSED")


if __name__ == "__main__":
    main()
