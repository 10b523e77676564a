#!/usr/bin/env python3
import argparse
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

from draw import read_table  # noqa: E402
from run import RowError  # noqa: E402

# Each proof binds a checker into the unchanged unit, so the row's old text
# has to sit at the row's own line or the checker may state a stale line.
PROOF_PASS = "successful proof by k-induction"


def check_row(row):
    path = ROOT / row["file"]
    if not path.exists():
        raise RowError(f"{row['file']} is gone")
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if not 0 < number <= len(lines) or lines[number - 1].strip() != row["old"]:
        raise RowError(f"old text is not at {row['file']}:{number}")


def prepare(name, work):
    """Copy the unchanged RTL, the proof macro model and the proof files."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "formal").mkdir()
    shutil.copy(ROOT / "dv" / "formal" / "fakeregfile_128x64.sv", work / "formal")
    for path in HERE.glob(f"{name}*"):
        if path.suffix in (".sby", ".sv"):
            shutil.copy(path, work / path.name)


def main():
    parser = argparse.ArgumentParser(description="Prove surviving mutants equivalent with SymbiYosys.")
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build/mutants/equivalence")
    parser.add_argument("--only", nargs="*", help="row ids to prove")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(ROOT / "dv/mutants/mutants.tsv")}
    ids = sorted(path.stem for path in HERE.glob("*.sby"))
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
            prepare(name, work)
        except RowError as error:
            print(f"FAIL  {name}  {error}")
            failed += 1
            continue
        with open(work / "sby.log", "w") as log:
            result = subprocess.run(["sby", "-f", f"{name}.sby"], cwd=work, stdout=log,
                                    stderr=subprocess.STDOUT, check=False)
        text = (work / "sby.log").read_text()
        # A bounded pass is not a proof, so only a finished k-induction counts.
        passed = (result.returncode == 0 and "DONE (PASS" in text and PROOF_PASS in text)
        summary = next((line for line in reversed(text.splitlines()) if "DONE" in line),
                       "no summary")
        seconds = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
        elapsed = f"{seconds.group(1)} s" if seconds else "time not reported"
        print(f"{'PASS' if passed else 'FAIL':5} {name}  {summary.strip()}  {elapsed}")
        if not passed:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
