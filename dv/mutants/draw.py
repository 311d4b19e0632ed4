#!/usr/bin/env python3
"""Draws one-line RTL faults into dv/mutants/mutants.tsv, adding rows to those already there."""

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
RANDOM_SOURCE = os.path.join(HERE, "random_source")
HEADER = [
    "# Deliberate test bugs. Each row is one fault that run.sh applies to its own copy of rtl/",
    "# in build/mutants/<id>/, never to the design itself. Columns are separated by tabs, and old",
    "# and new are the exact text replaced on that line. The test column names a top-level test",
    "# of dv/top/test.mk, a unit test target as unit:<target>, equivalent for a fault that eqy",
    "# proved equivalent to the design, or waived for a survivor that doc/verification.rst",
    "# explains. Later draws only add rows. A row leaves only when it does not build or its line",
    "# is gone, and a line that moved keeps its row at the new file and line.",
]
COLUMNS = ["id", "class", "file", "line", "operator", "old", "new", "test"]

# Test expected to catch a fault, by file name prefix, longest first.
FILE_TEST = [
    ("mtr_admm", "unit:test-mtr_admm"),
    ("mtr_dlout", "unit:test-mtr_dlout"),
    ("mtr_sched_admit", "desc_errors"),
    ("mtr_sched_cq", "desc_errors"),
    ("mtr_sched_time", "ul_abort"),
    ("mtr_sched", "backpressure"),
    ("mtr_apply", "mmse_layers"),
    ("mtr_cmem", "mmse_bundles"),
    ("mtr_csr", "desc_errors"),
    ("mtr_demap", "mmse_layers"),
    ("mtr_filt", "mmse_masks"),
    ("mtr_gram", "mmse_masks"),
    ("mtr_io_ingress", "lockstep"),
    ("mtr_io_pack", "mmse_layers"),
    ("mtr_io", "backpressure"),
    ("mtr_ldl", "mmse_bundles"),
]


def test_for(path):
    name = os.path.basename(path)
    for prefix, test in FILE_TEST:
        if name.startswith(prefix):
            return test
    return "mmse_layers"


CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|valid|ready|state|_en\b|enable|count|cnt|ptr|full|empty|done|busy|"
    r"flag|last|first|==|!=|&&|\|\||\bstart\b|pending|act\b"
)
DATAPATH_WORDS = re.compile(r"[-+*]|>>>|<<<|>>|<<|\^|[^&]&[^&]|[^|]\|[^|]")
SKIP = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b|"
    r"localparam\b|parameter\b|function\b|endfunction|task\b|endtask|generate|endgenerate|"
    r"assert|cover|assume|initial\b|\)|\(|#\()"
)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


# FAULT OPERATORS
def op_invert(code):
    m = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", code)
    if not m:
        return None
    cond = m.group(1)
    return "if (" + cond + ")", "if (!(" + cond + "))"


def op_eq_swap(code):
    m = re.search(r"[=!]=(?!=)", code)
    if not m or code[m.start() - 1:m.start()] in "<>=!":
        return None
    old = m.group(0)
    new = "!=" if old == "==" else "=="
    left = code[max(0, m.start() - 24):m.start()]
    right = code[m.end():m.end() + 24]
    return left + old + right, left + new + right


def op_constant(code):
    for m in re.finditer(r"(\d+)'d(\d+)|(?<![\w'.])(\d+)(?![\w'.])", code):
        if m.group(1):
            width, value = int(m.group(1)), int(m.group(2))
            new_value = value + 1 if value + 1 < (1 << width) else value - 1
            new = "%d'd%d" % (width, new_value)
        else:
            value = int(m.group(3))
            if value > 4096:
                continue
            new = str(value + 1)
        left = code[max(0, m.start() - 16):m.start()]
        right = code[m.end():m.end() + 16]
        return left + m.group(0) + right, left + new + right
    return None


def op_and_or(code):
    m = re.search(r"&&|\|\||(?<![&|~^])&(?![&=])|(?<![&|~^])\|(?![|=])", code)
    if not m:
        return None
    old = m.group(0)
    new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[old]
    left = code[max(0, m.start() - 24):m.start()]
    right = code[m.end():m.end() + 24]
    return left + old + right, left + new + right


def op_valid_zero(code):
    m = re.search(r"^(\s*(assign\s+)?\w*valid\w*(\[[^\]]*\])?\s*<?=\s*)(.+);\s*$", code)
    if not m or m.group(4).strip() in ("1'b0", "'0", "0"):
        return None
    return m.group(0).strip(), (m.group(1) + "1'b0;").strip()


def op_drop_term(code):
    m = re.search(r"\s([-+&|^])\s+([\w.'\[\]:]+)(?=\s*[;)])", code)
    if not m:
        return None
    return code[max(0, m.start() - 24):m.end()], code[max(0, m.start() - 24):m.start()]


OPERATORS = [
    ("invert", op_invert),
    ("eq_swap", op_eq_swap),
    ("constant", op_constant),
    ("and_or", op_and_or),
    ("valid_zero", op_valid_zero),
    ("drop_term", op_drop_term),
]


def candidates(rtl, units=None):
    control, datapath = [], []
    for unit in sorted(os.listdir(rtl)):
        udir = os.path.join(rtl, unit)
        if unit in ("common", "include", "checkers", "lint") or not os.path.isdir(udir):
            continue
        if units and unit not in units:
            continue
        for name in sorted(os.listdir(udir)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(udir, name)
            with open(path) as fh:
                for number, text in enumerate(fh, 1):
                    code = strip_comment(text)
                    if not code.strip() or SKIP.match(code):
                        continue
                    if not any(op(code) for _, op in OPERATORS):
                        continue
                    entry = "%s:%d" % (os.path.relpath(path, os.path.dirname(rtl)), number)
                    if CONTROL_WORDS.search(code):
                        control.append(entry)
                    elif DATAPATH_WORDS.search(code):
                        datapath.append(entry)
    return control, datapath


def shuf(entries, count):
    proc = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + RANDOM_SOURCE],
        input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as fh:
            for line in fh:
                if line.startswith("#") or line.startswith("id\t") or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"))
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="*", help="directories of rtl/ to draw from, all by default")
    args = parser.parse_args()

    rows = read_table(args.table)
    taken = {(r[2], r[3]) for r in rows}
    control, datapath = candidates(args.rtl, args.units)
    control = [c for c in control if tuple(c.rsplit(":", 1)) not in taken]
    datapath = [d for d in datapath if tuple(d.rsplit(":", 1)) not in taken]
    half = args.count // 2
    drawn = [("control", e) for e in shuf(control, half)]
    drawn += [("datapath", e) for e in shuf(datapath, args.count - half)]

    next_id = 1 + max([int(r[0][1:]) for r in rows] or [0])
    base = os.path.dirname(args.rtl)
    for cls, entry in drawn:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(base, path)) as fh:
            code = strip_comment(fh.readlines()[int(number) - 1])
        faults = []
        for name, op in OPERATORS:
            fault = op(code)
            if fault and fault[0] in code and fault[0] != fault[1]:
                faults.append((name, fault))
        if not faults:
            continue
        name, fault = faults[next_id % len(faults)]
        rows.append(["M%02d" % next_id, cls, path, number, name, fault[0].strip(), fault[1].strip(),
                     test_for(path)])
        next_id += 1

    with open(args.table, "w") as fh:
        fh.write("\n".join(HEADER) + "\n")
        fh.write("\t".join(COLUMNS) + "\n")
        for r in rows:
            fh.write("\t".join(r) + "\n")
    print("%d rows in %s" % (len(rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
