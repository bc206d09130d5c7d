#!/usr/bin/env python3
import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "scripts"))

import mutants  # noqa: E402

def main():
    parser = argparse.ArgumentParser(
        description="Write a copy of one RTL module with one line changed, as the module "
        "<name>_mutant, for an equivalence check against the unchanged module.")
    parser.add_argument("--out", required=True, help="file to write")
    parser.add_argument("--id", help="row of dv/mutants/table.csv to apply")
    parser.add_argument("--file", help="RTL file to change, without --id")
    parser.add_argument("--line", type=int, help="line to change, without --id")
    parser.add_argument("--old", help="text of that line, without --id")
    parser.add_argument("--new", help="its replacement, without --id")
    args = parser.parse_args()

    if args.id:
        rows = [row for row in mutants.read_table() if row["id"] == args.id]
        if len(rows) != 1:
            sys.exit(f"{args.id}: not found once in the mutant table")
        row = rows[0]
    elif args.file and args.line and args.old is not None and args.new is not None:
        row = {"file": args.file, "line": str(args.line), "old": args.old, "new": args.new}
    else:
        sys.exit("give --id, or --file, --line, --old and --new")
    module = pathlib.Path(row["file"]).stem

    # Same rule as the mutant runs, on a one-file tree in the output folder
    out = pathlib.Path(args.out).resolve()
    tree = out.parent / "tree"
    (tree / "rtl").mkdir(parents=True, exist_ok=True)
    copy = tree / row["file"]
    copy.write_text((ROOT / row["file"]).read_text())
    line = mutants.apply(tree, row)
    if line is None:
        sys.exit(f"{row['file']}: line '{row['old']}' not found")

    text = copy.read_text()
    if text == (ROOT / row["file"]).read_text():
        sys.exit(f"{row['file']}: the change leaves the file as it was")
    header = f"module {module}\n"
    if text.count(header) != 1:
        sys.exit(f"{row['file']}: module header not found once")
    out.write_text(text.replace(header, f"module {module}_mutant\n"))
    print(f"{out}: line {line} is now '{row['new'].strip()}'")


if __name__ == "__main__":
    main()
