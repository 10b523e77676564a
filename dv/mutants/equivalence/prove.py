#!/usr/bin/env python3
import argparse
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

from draw import read_table  # noqa: E402
from run import RowError, locate  # noqa: E402


def prepare(row, work):
    """Copy the RTL twice, as gold and as gate, and patch the gate's copy."""
    lines, index = locate(row)
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    shutil.copytree(ROOT / "dv" / "macros", work / "macros")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    ending = "\n" if lines[index].endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    (work / "gate" / row["file"]).write_text("".join(lines))
    shutil.copy(HERE / f"{row['id']}.eqy", work / f"{row['id']}.eqy")


def main():
    parser = argparse.ArgumentParser(description="Prove surviving mutants equivalent with eqy.")
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build/mutants/equivalence")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", help="row ids to prove")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(ROOT / "dv/mutants/mutants.tsv")}
    ids = sorted(path.stem for path in HERE.glob("*.eqy"))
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
            prepare(rows[name], work)
        except RowError as error:
            print(f"FAIL  {name}  {error}")
            failed += 1
            continue
        with open(work / "eqy.log", "w") as log:
            result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", "eqy", f"{name}.eqy"],
                                    cwd=work, stdout=log, stderr=subprocess.STDOUT, check=False)
        text = (work / "eqy.log").read_text()
        # Only a finished run that eqy itself calls a pass counts. A failed or
        # undecided partition, an error and a missing summary are failures.
        passed = result.returncode == 0 and "DONE (PASS" in text
        summary = next((line for line in reversed(text.splitlines()) if "DONE" in line), "no summary")
        print(f"{'PASS' if passed else 'FAIL':5} {name}  {summary.strip()}")
        if not passed:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
