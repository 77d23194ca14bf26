#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TARGET = 90.0
POINT_KINDS = ("lines", "branches", "both")


def say(line):
    print(line, flush=True)


# EXCLUSIONS

def read_exclusions(path):
    """Returns {file: [(first, last, kinds, reason)]} and a list of problems.

    An exclusion names its line by the line's text, compared with white space
    folded, so that it follows the line when others are added above it. The
    text must match exactly one line of the file.
    """
    exclusions = {}
    problems = []
    if not os.path.exists(path):
        return exclusions, [f"{os.path.relpath(path, ROOT)} is missing"]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("\t")]
            where = f"{os.path.relpath(path, ROOT)}:{number}"
            if len(fields) != 4:
                problems.append(f"{where} has {len(fields)} tab-separated fields, not 4")
                continue
            file_name, line_text, kinds, reason = fields
            if not line_text or kinds not in POINT_KINDS or not reason:
                problems.append(f"{where} unparsed (line text {line_text!r},"
                                f" points {kinds!r}, or no reason)")
                continue
            source = os.path.join(ROOT, file_name)
            if not os.path.exists(source):
                problems.append(f"{where} names {file_name}, which does not exist")
                continue
            wanted = " ".join(line_text.split())
            with open(source) as rtl:
                matches = [index for index, rtl_line in enumerate(rtl, 1)
                           if " ".join(rtl_line.split()) == wanted]
            if len(matches) != 1:
                problems.append(f"{where} text {line_text!r} matches {len(matches)} lines"
                                f" of {file_name}, not 1")
                continue
            exclusions.setdefault(file_name, []).append(
                (matches[0], matches[0], kinds, reason))
    return exclusions, problems


def excluded(exclusions, path, line, kind):
    for first, last, kinds, _ in exclusions.get(path, ()):
        if first <= line <= last and kinds in (kind, "both"):
            return True
    return False


# KNOWN SHORTFALLS

def read_known(path):
    """Returns {check: reason} and a list of problems. A missing file lists nothing."""
    known = {}
    problems = []
    if not os.path.exists(path):
        return known, problems
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("\t")]
            if len(fields) != 2 or not fields[1] or not re.fullmatch(r"(coverage|cover) \S+", fields[0]):
                problems.append(f"{os.path.relpath(path, ROOT)}:{number} unparsed (check, reason)")
                continue
            known[fields[0]] = fields[1]
    return known, problems


# MERGE

def run(command, log_path):
    with open(log_path, "a") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, cwd=ROOT, timeout=1800).returncode
        except (OSError, subprocess.TimeoutExpired) as error:
            log.write(f"{error}\n")
            return None


def read_points(merged):
    """Yields (fields, count) for every point of a merged coverage file."""
    with open(merged, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            text, _, count = line.rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in text[3:].split("\x01")
                          if "\x02" in item)
            yield fields, int(count)


def unit_of(path):
    parts = path.split(os.sep)
    if len(parts) > 2:
        return parts[1]
    return os.path.splitext(parts[-1])[0]


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser(description="Merges the coverage of every Verilator run.")
    parser.add_argument("--data", default="build/test/verilator",
                        help="folder whose test folders hold seed*.dat")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.tsv")
    parser.add_argument("--known", default="dv/coverage_known.tsv")
    args = parser.parse_args()
    data_dir = os.path.abspath(args.data)
    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)

    exclusions, problems = read_exclusions(os.path.join(ROOT, args.exclusions))
    known, known_problems = read_known(os.path.join(ROOT, args.known))
    problems += known_problems
    for problem in problems:
        say(f"FAIL coverage exclusions {problem}")
    data = sorted(glob.glob(os.path.join(data_dir, "*", "seed*.dat")))
    if not data:
        say(f"FAIL coverage (no coverage data under {os.path.relpath(data_dir, ROOT)};"
            " make test writes it)")
        return 1
    say(f"coverage: {len(data)} runs merged from {os.path.relpath(data_dir, ROOT)}")

    # Lines are the DA records of the merged data. Branches are the if, else,
    # case and condition arms, each counted once over every instance of its module.
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "merged.info")
    log_path = os.path.join(out_dir, "merge.log")
    open(log_path, "w").close()
    code = run(["verilator_coverage", "--write", merged] + data, log_path)
    if code == 0:
        code = run(["verilator_coverage", "--write-info", info, merged], log_path)
    if code == 0:
        code = run(["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"),
                    merged], log_path)
    if code != 0:
        say(f"FAIL coverage merge ({os.path.relpath(log_path, ROOT)})")
        return 1

    files = {}
    current = None
    with open(info) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                path = os.path.relpath(os.path.join(ROOT, line[3:]), ROOT)
                current = files.setdefault(path, {"lines": {}, "branches": {}})
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                current["lines"][int(number)] = max(current["lines"].get(int(number), 0),
                                                    int(count))
    covers = {}
    for fields, count in read_points(merged):
        kind = fields.get("t")
        path = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        if kind in ("line", "branch") and fields.get("o", "block") != "block":
            branches = files.setdefault(path, {"lines": {}, "branches": {}})["branches"]
            key = (int(fields.get("l", 0)), fields.get("n"), fields["o"])
            branches[key] = max(branches.get(key, 0), count)
        elif kind not in ("line", "branch", "toggle"):
            key = (path, int(fields.get("l", 0)), fields.get("o", ""))
            name = fields.get("h", "").rpartition(".")[0]
            covers.setdefault(key, [0, set()])
            covers[key][0] += count
            covers[key][1].add(name)

    # Per file, then per unit
    units = {}
    excluded_count = [0, 0]
    rows = []
    for path in sorted(files):
        if not path.startswith("rtl" + os.sep):
            continue
        lines = {number: count for number, count in files[path]["lines"].items()
                 if not excluded(exclusions, path, number, "lines")}
        branches = {key: count for key, count in files[path]["branches"].items()
                    if not excluded(exclusions, path, key[0], "branches")}
        excluded_count[0] += len(files[path]["lines"]) - len(lines)
        excluded_count[1] += len(files[path]["branches"]) - len(branches)
        counts = [sum(1 for count in lines.values() if count), len(lines),
                  sum(1 for count in branches.values() if count), len(branches)]
        rows.append((path, counts))
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0])
        for index in range(4):
            unit[index] += counts[index]
    if not rows:
        say("FAIL coverage (no RTL file under rtl/ was covered)")
        return 1
    for file_name in exclusions:
        if file_name not in files:
            say(f"FAIL coverage exclusions name {file_name}, which no run covered")
            problems.append(file_name)

    def table_line(name, counts):
        return (f"{name:48} {percent(counts[0], counts[1])} {counts[0]:5}/{counts[1]:<5}"
                f" {percent(counts[2], counts[3])} {counts[2]:5}/{counts[3]:<5}")

    total = [sum(unit[index] for unit in units.values()) for index in range(4)]
    text = [f"{'file':48} {'lines':>17} {'branches':>17}"]
    text += [table_line(path, counts) for path, counts in rows]
    text += ["", f"{'unit':48} {'lines':>17} {'branches':>17}"]
    text += [table_line(unit, counts) for unit, counts in sorted(units.items())]
    text.append(table_line("all RTL", total))
    text.append(f"excluded by {args.exclusions}: {excluded_count[0]} lines,"
                f" {excluded_count[1]} branches")

    # Cover statements of the checkers, summed over instances and runs
    hit = sum(1 for count, _ in covers.values() if count)
    text += ["", f"cover statements: {hit} of {len(covers)} reached"]
    for (path, line, _), (count, names) in sorted(covers.items()):
        text.append(f"  {count:10} {path}:{line} {', '.join(sorted(names))[:60]}")
    with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
        handle.write("\n".join(text) + "\n")
    say("\n".join(text))

    # Checks: every unit and the whole RTL, then every cover statement. A
    # check listed in the known file reports XFAIL or XPASS and fails nothing.
    failed = len(problems)

    def status_of(check, ok):
        if check in known:
            return "XPASS" if ok else "XFAIL"
        return "PASS" if ok else "FAIL"

    for name, counts in sorted(units.items()) + [("all RTL", total)]:
        line_ok = counts[1] and 100.0 * counts[0] / counts[1] >= TARGET
        branch_ok = not counts[3] or 100.0 * counts[2] / counts[3] >= TARGET
        check = f"coverage {name.replace(' ', '_')}"
        status = status_of(check, line_ok and branch_ok)
        failed += status == "FAIL"
        say(f"{status} {check} (lines {percent(counts[0], counts[1])},"
            f" branches {percent(counts[2], counts[3])}; target {TARGET:.0f}%)")
    for (path, line, _), (count, _) in sorted(covers.items()):
        check = f"cover {path}:{line}"
        status = status_of(check, count)
        failed += status == "FAIL"
        say(f"{status} {check} ({count} hits)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
