#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def box_name(netlist_text, instance, module):
    match = re.search(rf"^\s*({re.escape(module)}(?:__\w+)?)\s+{re.escape(instance)}\s*\(",
                      netlist_text, re.MULTILINE)
    if not match:
        raise SystemExit(f"block_views.py: no instance {instance} of {module} in the netlist")
    return match.group(1)


def renamed(path, pattern, name):
    if not path.is_file():
        raise SystemExit(f"block_views.py: {path} is missing")
    text, count = pattern.subn(lambda match: match.group(1) + name + match.group(2),
                               path.read_text())
    if count == 0:
        raise SystemExit(f"block_views.py: {path} does not name its block")
    return text


def main():
    parser = argparse.ArgumentParser(
        description="Copies the abstract views of laid-out units under the names of the "
        "black boxes that stand for them in another unit's netlist.")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--module", required=True)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("views", nargs="+", metavar="INSTANCE=RESULTS_DIR",
                        help="an instance of the box and the flow results of its unit")
    args = parser.parse_args()

    netlist_text = args.netlist.read_text()
    module = re.escape(args.module)
    lef_name = re.compile(rf"^(\s*(?:MACRO|FOREIGN|END)\s+){module}(\b)", re.MULTILINE)
    lib_name = re.compile(rf"^(\s*(?:library|cell)\s*\(\s*\"?){module}(\"?\s*\))", re.MULTILINE)

    args.out.mkdir(parents=True, exist_ok=True)
    for view in args.views:
        instance, _, results = view.partition("=")
        results = Path(results)
        name = box_name(netlist_text, instance, args.module)
        (args.out / f"{name}.lef").write_text(
            renamed(results / f"{args.module}.lef", lef_name, name))
        for corner in CORNERS:
            (args.out / f"{name}_{corner}.lib").write_text(
                renamed(results / f"{args.module}_{corner}.lib", lib_name, name))
        print(f"block_views.py: {instance} is {name}, from {results}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
