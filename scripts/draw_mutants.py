#!/usr/bin/env python3
import argparse
import glob
import os
import random
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
COLUMNS = ("id", "unit", "file", "line", "old_text", "new_text", "test", "enabled", "note")
HEADER = [
    "# Deliberate test bugs. Each row is a one-line RTL fault that scripts/run_mutants.py applies to",
    "# a copy of rtl/ and dv/ under build/mutants/, never to the tree. Draws only add rows, and a row",
    "# is removed only when it does not build or its line is gone. The column enabled is yes, no or",
    "# waived. A waived row is an accepted survivor with \"waived: reason\" in note, two at most.",
    "\t".join(COLUMNS),
]

DECLARATION = re.compile(
    r"^\s*((input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|"
    r"function|endfunction|task|endtask|generate|endgenerate|for)\b|`|\)|\(|\.)")
CONTROL_NAMES = re.compile(
    r"\b\w*(valid|ready|_en|enable|state|grant|request|req|full|empty|busy|stall|hold|lock|"
    r"start|done|last|first|fire|hit|miss|error)\w*\b")
COMPARISON = re.compile(r"==|!=|>=|<(?![<=])|(?<![-=>])>(?![>=])")

# FAULT OPERATORS
# Each is (name, pattern, replacement) and changes the first match on the line only.
# Arithmetic ones pass over matches inside brackets, which are widths and selects.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("gt_to_ge", r"(?<![->])>(?![>=])", ">="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_one_to_minus", r"\+\s*(\d+'[bdh])?1\b", None),
    ("minus_one_to_plus", r"-\s*(\d+'[bdh])?1\b", None),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("bitand_to_or", r"(?<![&])&(?![&])", "|"),
    ("bitor_to_and", r"(?<![|])\|(?![|])", "&"),
    ("xor_to_or", r"\^", "|"),
    ("next_to_reg", r"\b(\w+)_next\b", None),
    ("constant_plus_one", r"\b(\d+)'d(\d+)\b", None),
    ("negate_condition", r"\b(if|while)\s*\(", None),
]


ARITHMETIC = ("plus_one_to_minus", "minus_one_to_plus", "constant_plus_one")


def inside_brackets(text, position):
    return text.count("[", 0, position) > text.count("]", 0, position)


def strip_comment(text, in_block):
    """Returns the code of a line without comments, and whether a block comment continues."""
    code = ""
    index = 0
    while index < len(text):
        if in_block:
            end = text.find("*/", index)
            if end < 0:
                return code, True
            index = end + 2
            in_block = False
        elif text.startswith("/*", index):
            in_block = True
            index += 2
        elif text.startswith("//", index):
            break
        elif text[index] == '"':
            end = text.find('"', index + 1)
            end = len(text) if end < 0 else end + 1
            code += text[index:end]
            index = end
        else:
            code += text[index]
            index += 1
    return code, in_block


def split_assignment(code):
    """Returns (left side with the operator, right side) of an assignment, or ("", code)."""
    match = re.match(r"^(\s*(assign\s+)?[\w\[\]\.:+\-{}, ]+?\s*(<=|=)(?!=))", code)
    if match and not re.match(r"\s*(if|else|case|for|while)\b", code):
        return match.group(1), code[match.end():]
    return "", code


def apply_operator(operator, code, file_text):
    """Returns the mutated code, or None where the operator does not apply."""
    name, pattern, replacement = operator
    left, right = split_assignment(code)
    if name == "negate_condition":
        match = re.search(pattern, code)
        if not match:
            return None
        depth = 0
        for index in range(match.end() - 1, len(code)):
            if code[index] == "(":
                depth += 1
            elif code[index] == ")":
                depth -= 1
                if depth == 0:
                    inner = code[match.end():index]
                    return code[:match.end()] + "!(" + inner + ")" + code[index:]
        return None
    match = None
    for candidate in re.finditer(pattern, right):
        if name in ARITHMETIC and inside_brackets(right, candidate.start()):
            continue
        match = candidate
        break
    if not match:
        return None
    if name == "plus_one_to_minus":
        new = "-" + match.group(0)[1:]
    elif name == "minus_one_to_plus":
        new = "+" + match.group(0)[1:]
    elif name == "next_to_reg":
        stem = match.group(1)
        if not re.search(r"\b" + re.escape(stem) + r"_reg\b", file_text):
            return None
        new = stem + "_reg"
    elif name == "constant_plus_one":
        new = f"{match.group(1)}'d{int(match.group(2)) + 1}"
    else:
        new = replacement
    return left + right[:match.start()] + new + right[match.end():]


def candidates(unit, taken):
    """Lists (file, line number, text, kind, applicable operators) for the unit's statements."""
    found = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", unit, "*.v"))):
        relative = os.path.relpath(path, ROOT)
        with open(path) as handle:
            lines = handle.read().split("\n")
        file_text = "\n".join(lines)
        in_block = False
        conditional = 0
        for number, text in enumerate(lines, 1):
            code, in_block = strip_comment(text, in_block)

            # Lines under `ifdef are left out, since most builds never run them.
            directive = re.match(r"\s*`(ifdef|ifndef|endif)\b", code)
            if directive:
                conditional += -1 if directive.group(1) == "endif" else 1
                continue
            if conditional or not code.strip() or "\t" in text or DECLARATION.match(code):
                continue
            if code.strip() not in text:
                continue
            if (relative, number) in taken:
                continue
            operators = []
            for operator in OPERATORS:
                mutated = apply_operator(operator, code, file_text)
                if mutated is not None and mutated != code:
                    operators.append((operator[0], mutated))
            if not operators:
                continue
            left, right = split_assignment(code)
            control = (re.search(r"\b(if|case[zx]?)\s*\(", code) or COMPARISON.search(right)
                       or CONTROL_NAMES.search(left) or CONTROL_NAMES.search(right))
            kind = "control" if control else "datapath"
            found.append((relative, number, text, kind, operators))
    return found


def shuffle(items, seed):
    """Orders items by shuf seeded with a fixed random source."""
    if not items:
        return []
    source = f"<(yes {seed})"
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["bash", "-c", f"shuf --random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                    rows.append(line.rstrip("\n").split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draws one-line RTL faults into the mutant table.")
    parser.add_argument("units", nargs="+", help="UNIT:COUNT, a folder under rtl/ and its share")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    table = os.path.join(ROOT, args.table)
    rows = read_table(table)
    taken = {(row[2], int(row[3])) for row in rows if len(row) > 3 and row[3].isdigit()}
    next_id = 1 + max([int(row[0][1:]) for row in rows if re.fullmatch(r"m\d+", row[0])] or [0])

    new_rows = []
    for request in args.units:
        unit, _, count = request.partition(":")
        if not count.isdigit() or not os.path.isdir(os.path.join(ROOT, "rtl", unit)):
            print(f"draw_mutants: {request} is not UNIT:COUNT with a folder rtl/{unit}")
            return 1
        count = int(count)
        pool = candidates(unit, taken)
        control = shuffle([item for item in pool if item[3] == "control"], args.seed)
        datapath = shuffle([item for item in pool if item[3] == "datapath"], args.seed)
        control_count = min(len(control), count - count // 2)
        datapath_count = min(len(datapath), count - control_count)
        control_count = min(len(control), count - datapath_count)
        if control_count + datapath_count < count:
            print(f"draw_mutants: {unit} has only {len(pool)} candidate lines")
        if control_count != datapath_count and control_count + datapath_count == count > 1:
            print(f"draw_mutants: {unit} gives {control_count} control and {datapath_count}"
                  " datapath lines")
        for relative, number, text, kind, operators in control[:control_count] + \
                datapath[:datapath_count]:
            chooser = random.Random(f"{args.seed}:{relative}:{number}")
            operator, mutated_code = chooser.choice(operators)
            code, _ = strip_comment(text, False)
            old_text = code.strip()
            new_text = mutated_code.strip()
            new_rows.append([f"m{next_id:03d}", unit, relative, str(number), old_text, new_text,
                             "-", "no", f"{kind}, {operator}"])
            next_id += 1

    os.makedirs(os.path.dirname(table), exist_ok=True)
    exists = os.path.exists(table)
    with open(table, "a") as handle:
        if not exists:
            handle.write("\n".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
            print("\t".join(row))
    print(f"draw_mutants: {len(new_rows)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
