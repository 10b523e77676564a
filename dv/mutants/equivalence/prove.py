#!/usr/bin/env python3
import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

from draw import read_table  # noqa: E402
from run import RowError, same_text  # noqa: E402

# A checker proof binds a checker into the unchanged unit, so the row's old
# text has to sit at the row's own line or the checker may state a stale line.
# An eqy proof compares the unchanged unit under rtl/ with a copy under gate/
# that carries the row's new text at that line.
PROOF_PASS = "successful proof by k-induction"
EQY_PASS = "Successfully proved designs equivalent"


def check_row(row):
    path = ROOT / row["file"]
    if not path.exists():
        raise RowError(f"{row['file']} is gone")
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if not 0 < number <= len(lines) or not same_text(lines[number - 1], row["old"]):
        raise RowError(f"old text is not at {row['file']}:{number}")


def prepare(row, work):
    """Copy the unchanged RTL, the proof macro model, the proof files and a patched copy."""
    name = row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "formal").mkdir()
    shutil.copy(ROOT / "dv" / "formal" / "fakeregfile_128x64.sv", work / "formal")
    for path in HERE.glob(f"{name}*"):
        if path.suffix in (".sby", ".eqy", ".sv"):
            shutil.copy(path, work / path.name)
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    patched = work / "gate" / row["file"]
    lines = patched.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    patched.write_text("".join(lines))


def run_sby(name, work):
    """Run a checker proof. Returns (passed, summary line)."""
    with open(work / "sby.log", "w") as log:
        result = subprocess.run(["sby", "-f", f"{name}.sby"], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT, check=False)
    text = (work / "sby.log").read_text()
    # A bounded pass is not a proof, so only a finished k-induction counts.
    passed = (result.returncode == 0 and "DONE (PASS" in text and PROOF_PASS in text)
    # A proof with tasks, such as one run at two builds, ends with a line for each task.
    done = [line[line.index("["):].strip() for line in text.splitlines() if "] DONE (" in line]
    summary = ", ".join(done) if done else "no summary"
    seconds = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    elapsed = f"{seconds.group(1)} s" if seconds else "time not reported"
    return passed, f"{summary.strip()}  {elapsed}"


def run_eqy(name, work):
    """Run an eqy proof of the unchanged unit against the patched copy."""
    start = time.monotonic()
    with open(work / "eqy.log", "w") as log:
        result = subprocess.run(["eqy", "-j", "2", "-f", f"{name}.eqy"], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT, check=False)
    text = (work / "eqy.log").read_text()
    passed = result.returncode == 0 and EQY_PASS in text
    last = text.strip().splitlines()[-1] if text.strip() else "no output"
    return passed, f"{last.strip()}  {time.monotonic() - start:.0f} s"


def main():
    parser = argparse.ArgumentParser(description="Prove surviving mutants equivalent with SymbiYosys.")
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build/mutants/equivalence")
    parser.add_argument("--only", nargs="*", help="row ids to prove")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(ROOT / "dv/mutants/mutants.tsv")}
    ids = sorted({path.stem for path in HERE.glob("*.sby")} |
                 {path.stem for path in HERE.glob("*.eqy")})
    if args.only:
        ids = [name for name in ids if name in args.only]
    if not ids:
        print("equivalence: FAIL: no proofs to run")
        return 1

    failed = 0
    for name in ids:
        work = args.work / name
        try:
            if name not in rows:
                raise RowError(f"{name} is not in the table")
            check_row(rows[name])
            prepare(rows[name], work)
        except RowError as error:
            print(f"FAIL  {name}  {error}")
            failed += 1
            continue
        if (HERE / f"{name}.eqy").exists():
            passed, summary = run_eqy(name, work)
        else:
            passed, summary = run_sby(name, work)
        print(f"{'PASS' if passed else 'FAIL':5} {name}  {summary}")
        if not passed:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
