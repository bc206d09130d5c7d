#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent


def main():
    parser = argparse.ArgumentParser(
        description="Write a copy of the package with fewer information columns and block rows, "
        "for proofs at a reduced size.")
    parser.add_argument("--out", required=True, help="file to write")
    parser.add_argument("--kb", type=int, required=True, help="information block columns")
    parser.add_argument("--mb-max", type=int, required=True, help="most parity block rows")
    args = parser.parse_args()

    text = (ROOT / "rtl" / "dgn_pkg.sv").read_text()
    for name, value in (("KB", args.kb), ("MB_MAX", args.mb_max)):
        pattern = rf"(localparam int unsigned {name} = )\d+;"
        text, count = re.subn(pattern, rf"\g<1>{value};", text)
        if count != 1:
            sys.exit(f"dgn_pkg.sv: {name} not found once")
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)
    print(f"{out}: KB = {args.kb}, MB_MAX = {args.mb_max}")


if __name__ == "__main__":
    main()
