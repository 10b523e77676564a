#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys

UNITS = ["mrc_regs", "mrc_arb", "mrc_blk", "mrc_ledger", "mrc_ctx", "mrc_fit", "mrc_alloc"]
CODE_TYPES = ("line", "branch")
POINT_PATTERN = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY_PATTERN = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
EXCLUSION_PATTERN = re.compile(r"^(\S+)\s+(line|branch)/(\S+)\s+(.*?)\s+#\s+(\S.*)$")
COVER_EXCLUSION_PATTERN = re.compile(r"^cover\s+(\S+)\s+#\s+(\S.*)$")
MODULE_PATTERN = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
INSTANCE_PATTERN = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)
COVERGROUP_PATTERN = re.compile(r"^\s*covergroup\s+(\w+)", re.MULTILINE)


class CheckError(Exception):
    pass


# COVERAGE DATA
# Every line of the test list must leave its data file. The simulation writes it only when
# the test reaches its end, so a missing file is a test that crashed, stopped or timed out.
def data_files(list_path, data_dir):
    paths = []
    for number, raw in enumerate(list_path.read_text().splitlines(), start=1):
        words = raw.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 2 or not words[1].isdigit():
            raise CheckError(f"{list_path}:{number}: expected 'TEST_NAME SEED [plusargs...]':"
                             f" {raw}")
        paths.append((words[0], data_dir / f"{words[0]}.{words[1]}.dat"))
    if not paths:
        raise CheckError(f"{list_path}: no tests listed")
    return paths


def parse_point(line):
    match = POINT_PATTERN.match(line)
    if not match:
        raise CheckError(f"unparsed coverage line: {line[:120]}")
    fields = {}
    for item in match.group(1).split("\x01"):
        if not item:
            continue
        key, separator, value = item.partition("\x02")
        if not separator:
            raise CheckError(f"unparsed coverage field '{item}' in: {line[:120]}")
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise CheckError(f"coverage point without '{key}': {line[:120]}")
    return fields, int(match.group(2))


def read_points(path):
    header = []
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if line.startswith("#") or not line.strip():
            header.append(line)
            continue
        fields, count = parse_point(line)
        points.append((line, fields, count))
    if not points:
        raise CheckError(f"{path} holds no coverage points")
    return header, points


# RTL FILES
# --rtl names a folder, whose .sv files are all counted, or a file list of plain paths.
def rtl_files(rtl):
    if rtl.is_dir():
        paths = sorted(rtl.glob("*.sv"))
    else:
        paths = []
        for number, raw in enumerate(rtl.read_text().splitlines(), start=1):
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith(("+", "-")) or not line.endswith((".sv", ".v")):
                raise CheckError(f"{rtl}:{number}: expected the path of a source file: {raw}")
            path = pathlib.Path(line)
            if not path.exists():
                raise CheckError(f"{rtl}:{number}: {path} does not exist")
            paths.append(path)
    if not paths:
        raise CheckError(f"no RTL file in {rtl}")
    return [path.as_posix() for path in paths]


# UNITS
# A module belongs to the unit whose instance tree reaches it, to "shared" when several
# units reach it, and to "top" when none does.
def unit_of_files(paths, units):
    children = {}
    files = {}
    for file_name in paths:
        text = re.sub(r"//.*", "", pathlib.Path(file_name).read_text())
        names = MODULE_PATTERN.findall(text)
        for name in names:
            files[name] = file_name
            children[name] = set()
        for name in names:
            children[name] |= set(INSTANCE_PATTERN.findall(text)) - {name}
    for name in children:
        children[name] &= set(files)
    reach = {}
    for unit in units:
        if unit not in files:
            raise CheckError(f"unit {unit} is declared in none of the RTL files")
        stack = [unit]
        seen = set()
        while stack:
            name = stack.pop()
            if name in seen:
                continue
            seen.add(name)
            stack.extend(children[name])
        for name in seen:
            reach.setdefault(name, set()).add(unit)
    result = {}
    for name, file_name in files.items():
        owners = reach.get(name, set())
        if len(owners) == 1:
            result[file_name] = owners.pop()
        elif owners:
            result[file_name] = "shared"
        else:
            result[file_name] = "top"
    return result


# EXCLUSIONS
def read_exclusions(path):
    code = []
    cover = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = COVER_EXCLUSION_PATTERN.match(line)
        if match:
            cover[match.group(1)] = match.group(2)
            continue
        match = EXCLUSION_PATTERN.match(line)
        if not match:
            raise CheckError(f"{path}:{number}: expected 'FILE TYPE/KIND TEXT # reason'"
                             f" or 'cover BIN # reason': {raw}")
        file_name, _, scope = match.group(1).partition(":")
        code.append({"file": file_name, "scope": scope, "type": match.group(2),
                     "kind": match.group(3), "text": match.group(4), "reason": match.group(5),
                     "where": f"{path}:{number}", "matched": 0})
    return code, cover


# The text must name exactly one line of its file, so an exclusion follows its line when the
# file changes and never lands on another. FILE:SCOPE looks only inside the function, task or
# module SCOPE of the file, for a line whose text recurs elsewhere in it.
def scope_range(exclusion, lines):
    if not exclusion["scope"]:
        return 0, len(lines)
    pattern = re.compile(r"^\s*(?:\w+\s+)*(function|task|module)\b.*\b"
                         + re.escape(exclusion["scope"]) + r"\b")
    starts = [(index, match.group(1)) for index, line in enumerate(lines)
              for match in [pattern.match(line)] if match]
    if len(starts) != 1:
        raise CheckError(f"{exclusion['where']}: {exclusion['scope']} is declared {len(starts)}"
                         f" times in {exclusion['file']}, not exactly once")
    start, keyword = starts[0]
    for index in range(start + 1, len(lines)):
        if lines[index].strip().startswith("end" + keyword):
            return start, index + 1
    raise CheckError(f"{exclusion['where']}: no end{keyword} after {exclusion['scope']}")


def locate_exclusion(exclusion, sources):
    lines = sources.get(exclusion["file"])
    if lines is None:
        path = pathlib.Path(exclusion["file"])
        if not path.exists():
            raise CheckError(f"{exclusion['where']}: {path} does not exist")
        lines = sources[exclusion["file"]] = path.read_text().splitlines()
    first, end = scope_range(exclusion, lines)
    numbers = [str(index + 1) for index in range(first, end)
               if lines[index].strip() == exclusion["text"]]
    if len(numbers) != 1:
        place = f"{exclusion['scope']} in " if exclusion["scope"] else ""
        raise CheckError(f"{exclusion['where']}: '{exclusion['text']}' is on {len(numbers)} lines"
                         f" of {place}{exclusion['file']}, not on exactly one")
    exclusion["line"] = numbers[0]


def excluded_by(fields, exclusions):
    for exclusion in exclusions:
        if (fields["f"] == exclusion["file"] and fields["l"] == exclusion["line"] and
                fields["t"] == exclusion["type"] and fields.get("o") == exclusion["kind"]):
            return exclusion
    return None


# SUMMARY
def summarize(tool, path):
    result = subprocess.run([tool, "--report", "summary", str(path)], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, check=False)
    output = result.stdout.decode(errors="replace")
    if result.returncode != 0:
        raise CheckError(f"{tool} --report summary {path} exited {result.returncode}: {output}")
    figures = {}
    for line in output.splitlines():
        match = SUMMARY_PATTERN.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in CODE_TYPES:
        if kind not in figures:
            raise CheckError(f"no {kind} figure in the summary of {path}: {output}")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(
        description="Merge coverage data, apply the exclusions and check the targets.")
    parser.add_argument("--list", required=True, type=pathlib.Path, help="test list")
    parser.add_argument("--data-dir", required=True, type=pathlib.Path,
                        help="folder of the TEST.SEED.dat files")
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--covergroups", required=True, type=pathlib.Path,
                        help="source file of the test plan's covergroups")
    parser.add_argument("--rtl", required=True, type=pathlib.Path,
                        help="folder of the RTL, or a file list of its sources")
    parser.add_argument("--units", nargs="+", default=UNITS,
                        help="modules whose instance trees are reported apart")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--target", required=True, type=float)
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    try:
        return check(args)
    except (CheckError, OSError) as error:
        print(f"coverage: FAIL: {error}")
        return 1


def check(args):
    args.out.mkdir(parents=True, exist_ok=True)
    data = data_files(args.list, args.data_dir)
    present = [path for _, path in data if path.exists()]
    missing = [name for name, path in data if not path.exists()]
    if not present:
        raise CheckError(f"no coverage data in {args.data_dir}")
    merged = args.out / "merged.dat"
    result = subprocess.run([args.tool, "--write", str(merged)] + [str(p) for p in present],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0:
        raise CheckError(f"merge exited {result.returncode}: {result.stdout.decode()}")

    header, points = read_points(merged)
    code_exclusions, cover_exclusions = read_exclusions(args.exclusions)
    sources = {}
    for exclusion in code_exclusions:
        locate_exclusion(exclusion, sources)
    rtl_set = rtl_files(args.rtl)
    units = unit_of_files(rtl_set, args.units)
    rtl_folders = {str(pathlib.PurePosixPath(name).parent) + "/" for name in rtl_set}

    # SPLIT BY UNIT
    unit_points = {}
    holes = []
    excluded_hit = []
    bins = {}
    for line, fields, count in points:
        if fields["t"] == "covergroup" and fields["f"] == args.covergroups.as_posix():
            bins[fields["h"]] = bins.get(fields["h"], 0) + count
            continue
        if fields["t"] not in CODE_TYPES or not fields["f"].startswith(tuple(rtl_folders)):
            continue
        exclusion = excluded_by(fields, code_exclusions)
        if exclusion:
            exclusion["matched"] += 1
            if count:
                excluded_hit.append(f"{fields['f']}:{fields['l']} {fields['t']}/{fields.get('o')}"
                                    f" hit {count} times ({exclusion['where']})")
            continue
        if fields["f"] not in rtl_set:
            raise CheckError(f"coverage point in {fields['f']}, which {args.rtl} does not hold")
        if fields["f"] not in units:
            raise CheckError(f"coverage point in {fields['f']}, which declares no module")
        unit_points.setdefault(units[fields["f"]], []).append(line)
        unit_points.setdefault("total", []).append(line)
        if count == 0:
            lines = sources.setdefault(fields["f"], pathlib.Path(fields["f"]).read_text().splitlines())
            number = int(fields["l"])
            text = lines[number - 1].strip() if 0 < number <= len(lines) else ""
            holes.append((fields["f"], number, f"{fields['t']}/{fields.get('o')}",
                          fields.get("page", "").split("/")[-1], text))

    failures = [f"no coverage data from {name}, which did not reach its end" for name in missing]
    for exclusion in code_exclusions:
        if not exclusion["matched"]:
            failures.append(f"{exclusion['where']}: the exclusion matches no coverage point")
    failures.extend(f"excluded point was hit: {text}" for text in excluded_hit)
    if "total" not in unit_points:
        raise CheckError(f"no line or branch point in the files of {args.rtl}")

    # FIGURES
    rows = []
    for unit in args.units + ["shared", "top", "total"]:
        if unit not in unit_points:
            continue
        path = args.out / f"{unit}.dat"
        path.write_text("\n".join(header + unit_points[unit]) + "\n")
        figures = summarize(args.tool, path)
        rows.append((unit, figures["line"], figures["branch"]))

    report = ["Line and branch coverage of the RTL, after exclusions", "",
              f"{'unit':12} {'line':>20} {'branch':>20}"]
    for unit, line_figure, branch_figure in rows:
        report.append(f"{unit:12} {percent(*line_figure):6.1f}% ({line_figure[0]:4}/{line_figure[1]:4})"
                      f" {percent(*branch_figure):6.1f}% ({branch_figure[0]:4}/{branch_figure[1]:4})")
    _, total_line, total_branch = rows[-1]
    for name, figure in (("line", total_line), ("branch", total_branch)):
        if percent(*figure) < args.target:
            failures.append(f"total {name} coverage {percent(*figure):.1f}% is below {args.target:g}%")

    # COVER POINTS
    report += ["", "Cover points of the test plan"]
    if not bins:
        raise CheckError(f"no covergroup bin from {args.covergroups} in the data")
    for name in sorted(bins):
        if name in cover_exclusions:
            verdict = f"excluded: {cover_exclusions[name]}"
            if bins[name]:
                failures.append(f"excluded cover bin {name} was hit {bins[name]} times")
        elif bins[name]:
            verdict = "hit"
        else:
            verdict = "UNHIT"
            failures.append(f"cover bin {name} is not hit")
        report.append(f"  {name:48} {bins[name]:10}  {verdict}")
    for name in sorted(set(cover_exclusions) - set(bins)):
        failures.append(f"cover exclusion {name} names no bin")
    groups = {name.split(".")[0] for name in bins}
    for group in COVERGROUP_PATTERN.findall(args.covergroups.read_text()):
        if group not in groups:
            failures.append(f"covergroup {group} of {args.covergroups} has no bin in the data")

    # HOLES
    report += ["", f"Holes ({len(holes)} points)"]
    for file_name, number, kind, page, text in sorted(holes):
        report.append(f"  {file_name}:{number} {kind} [{page}] {text[:80]}")

    report += [""] + [f"FAIL: {text}" for text in failures]
    report.append("coverage: " + ("FAIL" if failures else "PASS"))
    text = "\n".join(report) + "\n"
    (args.out / "report.txt").write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
