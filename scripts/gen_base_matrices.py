#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

import numpy as np

Z = 256
KB = 130
GROUPS = 4
ROW_WEIGHT_MAX = 64
DEFAULT_MB = (12, 16, 20)
SEED = 20251
PASSES = 3

ROOT = pathlib.Path(__file__).resolve().parent.parent
SV_PATH = ROOT / "dv" / "model" / "dgn_code_rom_pkg.sv"
C_PATH = ROOT / "dv" / "model" / "dgn_base_matrices.h"
SW_PATH = ROOT / "sw" / "dgn_default_codes.h"


def parity_columns(mb, m, x):
    """Return the parity columns as lists of (row, shift)."""
    cols = [[(0, x), (m, 0), (mb - 1, x)]]
    for j in range(1, mb):
        cols.append([(j - 1, 0), (j, 0)])
    return cols


def pick_m(mb):
    """Middle row of the weight-3 column, m mod 4 in {1, 2}."""
    for m in range(mb // 2, mb - 1):
        if m % 4 in (1, 2):
            return m
    raise ValueError(mb)


class Graph:
    """Base graph with difference histograms for cycle bookkeeping.

    diff[a, b, v] counts columns with circulants in rows a and b whose
    shifts satisfy s(a) - s(b) = v. path[a, b, v] counts two-column paths
    a - c1 - t - c2 - b with c1 != c2 and shift sum v, so a new column
    closes path[a, b, s(a) - s(b)] 6-cycles through the pair (a, b).
    """

    def __init__(self, mb):
        self.mb = mb
        self.diff = np.zeros((mb, mb, Z), dtype=np.int32)
        self.path = np.zeros((mb, mb, Z), dtype=np.int64)

    def _update(self, col, sign):
        rows = [r for r, _ in col]
        shift = dict(col)
        if sign < 0:
            self._diff(rows, shift, sign)
        for a in rows:
            for t in rows:
                if a == t:
                    continue
                d = (shift[a] - shift[t]) % Z
                # column as the first hop: a - col - t - other - b
                self.path[a, :, :] += sign * np.roll(self.diff[t, :, :], d, axis=1)
                # column as the second hop: b - other - a - col - t
                self.path[:, t, :] += sign * np.roll(self.diff[:, a, :], d, axis=1)
        if sign > 0:
            self._diff(rows, shift, sign)

    def _diff(self, rows, shift, sign):
        for a in rows:
            for b in rows:
                if a != b:
                    self.diff[a, b, (shift[a] - shift[b]) % Z] += sign

    def add(self, col):
        self._update(col, 1)

    def remove(self, col):
        self._update(col, -1)


_V = np.arange(Z)
_TOTAL = np.empty((Z, Z, Z), dtype=np.int16)
_BIG = 4000  # marks a 4-cycle, six of them still fit in int16


def best_shifts(graph, rows, rng):
    """Shifts for rows (one per group) with no 4-cycle and fewest 6-cycles."""
    cost = {}
    for i in range(GROUPS):
        for j in range(i + 1, GROUPS):
            a, b = rows[i], rows[j]
            c = np.minimum(graph.path[a, b, :], _BIG - 1).astype(np.int16)
            c[graph.diff[a, b, :] > 0] = _BIG
            cost[i, j] = c
    # differences d_i = s(i) - s(0); pair (i, j) sees s(i) - s(j) = d_i - d_j
    d_row = _V[:, None]
    d_col = _V[None, :]
    pair12 = cost[0, 1][(-d_row) % Z] + cost[0, 2][(-d_col) % Z] + cost[1, 2][(d_row - d_col) % Z]
    pair13 = cost[0, 3][(-d_col) % Z] + cost[1, 3][(d_row - d_col) % Z]
    pair23 = cost[2, 3][(d_row - d_col) % Z]
    np.add(pair12[:, :, None], pair13[:, None, :], out=_TOTAL)
    np.add(_TOTAL, pair23[None, :, :], out=_TOTAL)
    low = int(_TOTAL.min())
    if low >= _BIG:
        raise RuntimeError("no shift set avoids a 4-cycle")
    ties = np.flatnonzero(_TOTAL.ravel() == low)
    pick = int(ties[rng.integers(len(ties))])
    base = int(rng.integers(Z))
    offs = (0, pick // (Z * Z), (pick // Z) % Z, pick % Z)
    return [(base + o) % Z for o in offs], low


def row_plan(mb, parity, rng):
    """Balanced row index per column and group, lighter parity rows first."""
    per_group = mb // GROUPS
    parity_weight = [0] * mb
    for col in parity:
        for r, _ in col:
            parity_weight[r] += 1
    plan = np.zeros((KB, GROUPS), dtype=np.int64)
    for g in range(GROUPS):
        rows = sorted(range(per_group), key=lambda i: (parity_weight[4 * i + g], i))
        counts = [KB // per_group] * per_group
        for k in range(KB % per_group):
            counts[rows[k]] += 1
        seq = np.repeat(np.arange(per_group), counts)
        plan[:, g] = rng.permutation(seq)
    return plan


def search(mb, seed):
    # Greedy placement column by column, then passes that take each column out and put it
    # back with its best shifts. The step count is fixed, so a seed gives one table.
    rng = np.random.default_rng(seed)
    m = pick_m(mb)
    x = int(rng.integers(1, Z))
    parity = parity_columns(mb, m, x)
    graph = Graph(mb)
    for col in parity:
        graph.add(col)
    plan = row_plan(mb, parity, rng)
    info = []
    for c in range(KB):
        rows = [4 * int(plan[c, g]) + g for g in range(GROUPS)]
        shifts, _ = best_shifts(graph, rows, rng)
        col = list(zip(rows, shifts))
        graph.add(col)
        info.append(col)
    for _ in range(PASSES):
        for c in rng.permutation(KB):
            graph.remove(info[c])
            rows = [r for r, _ in info[c]]
            shifts, _ = best_shifts(graph, rows, rng)
            info[c] = list(zip(rows, shifts))
            graph.add(info[c])
    return {"mb": mb, "m": m, "x": x, "info": info}


# CHECKS


def all_columns(code):
    return code["info"] + parity_columns(code["mb"], code["m"], code["x"])


def count_cycles(code):
    """Closed 4- and 6-cycles of the base graph (each stands for Z lifted cycles)."""
    mb = code["mb"]
    cols = all_columns(code)
    by_row = [[] for _ in range(mb)]
    for c, col in enumerate(cols):
        for r, s in col:
            by_row[r].append((c, s))
    shift = [dict(col) for col in cols]
    four = 0
    six = 0
    # walks c0 -r0- c1 -r1- c2 -r2- c0 with c0 the smallest column index
    for c0, col in enumerate(cols):
        for r0, s00 in col:
            for c1, s10 in by_row[r0]:
                if c1 <= c0:
                    continue
                for r1, s11 in cols[c1]:
                    if r1 == r0:
                        continue
                    acc = s00 - s10 + s11
                    if r1 in shift[c0]:
                        if (acc - shift[c0][r1]) % Z == 0:
                            four += 1
                    for c2, s21 in by_row[r1]:
                        if c2 <= c0 or c2 == c1:
                            continue
                        for r2, s22 in cols[c2]:
                            if r2 in (r1, r0) or r2 not in shift[c0]:
                                continue
                            if (acc - s21 + s22 - shift[c0][r2]) % Z == 0:
                                six += 1
    # every 4-cycle is walked twice (both directions), every 6-cycle twice
    return four // 2, six // 2


def rule_errors(code):
    mb, m, x = code["mb"], code["m"], code["x"]
    errors = []
    if mb not in DEFAULT_MB:
        errors.append(f"MB {mb} not allowed")
    if not (1 <= m <= mb - 2 and m % 4 in (1, 2)):
        errors.append(f"m {m} out of range")
    if not 0 <= x < Z:
        errors.append(f"x {x} out of range")
    if len(code["info"]) != KB:
        errors.append("wrong column count")
    for c, col in enumerate(code["info"]):
        groups = sorted(r % GROUPS for r, _ in col)
        if groups != list(range(GROUPS)):
            errors.append(f"column {c} is not one circulant per group")
        for r, s in col:
            if not (0 <= r < mb and 0 <= s < Z):
                errors.append(f"column {c} circulant ({r}, {s}) out of range")
    weight = [0] * mb
    for col in all_columns(code):
        for r, _ in col:
            if 0 <= r < mb:
                weight[r] += 1
    for r, w in enumerate(weight):
        if w > ROW_WEIGHT_MAX:
            errors.append(f"row {r} has {w} circulants")
    return errors, weight


def report(code):
    four, six = count_cycles(code)
    errors, weight = rule_errors(code)
    girth = 4 if four else (6 if six else 8)
    girth_text = f"{girth}" if girth < 8 else ">= 8"
    print(
        f"MB {code['mb']:2d} m {code['m']:2d} x {code['x']:3d}: girth {girth_text}, "
        f"4-cycles {four}, 6-cycles {six} in the base graph "
        f"({six * Z} lifted), row weight {min(weight)}..{max(weight)}"
    )
    for e in errors:
        print(f"  error: {e}")
    return four == 0 and not errors


# OUTPUT


def entry(code, c):
    by_group = {r % GROUPS: (r // GROUPS, s) for r, s in code["info"][c]}
    return [by_group[g] for g in range(GROUPS)]


def write_sv(codes):
    lines = [
        "// Generated by scripts/gen_base_matrices.py, do not edit.",
        "package dgn_code_rom_pkg;",
        "",
        "  import dgn_pkg::*;",
        "",
        f"  localparam int unsigned DEFAULT_SLOTS = {len(codes)};",
        "",
        "  // slot s at index s: MB " + ", ".join(str(c["mb"]) for c in codes),
        "  localparam dgn_slot_cfg_t [DEFAULT_SLOTS-1:0] DEFAULT_CFG = '{",
    ]
    for s in reversed(range(len(codes))):
        c = codes[s]
        sep = "," if s else ""
        lines.append(
            f"      '{{mb: 5'd{c['mb']}, m: 5'd{c['m']}, x: 8'd{c['x']}}}{sep}  // slot {s}"
        )
    lines += [
        "  };",
        "",
        "  // [slot][column][group] = {row index within group (3 bits), shift (8 bits)}",
        "  localparam logic [DEFAULT_SLOTS-1:0][KB-1:0][GROUPS-1:0][ROW_IDX_W+SHIFT_W-1:0] "
        "DEFAULT_TABLE = '{",
    ]
    for s in reversed(range(len(codes))):
        lines.append(f"      // slot {s}")
        lines.append("      '{")
        for c in reversed(range(KB)):
            e = entry(codes[s], c)
            fields = ", ".join(f"{{3'd{i}, 8'd{sh}}}" for i, sh in reversed(e))
            sep = "," if c else ""
            lines.append(f"          '{{{fields}}}{sep}  // column {c}")
        lines.append("      }," if s else "      }")
    lines += ["  };", "", "endpackage", ""]
    SV_PATH.write_text("\n".join(lines))


def write_c(codes):
    lines = [
        "/* Generated by scripts/gen_base_matrices.py, do not edit. */",
        "#ifndef DGN_BASE_MATRICES_H",
        "#define DGN_BASE_MATRICES_H",
        "",
        f"#define DGN_DEFAULT_SLOTS {len(codes)}",
        "",
        "static const struct {",
        "  int mb, m, x;",
        "  unsigned char row_idx[130][4];",
        "  unsigned char shift[130][4];",
        "} dgn_default_codes[DGN_DEFAULT_SLOTS] = {",
    ]
    for s, code in enumerate(codes):
        lines.append(f"  {{ /* slot {s} */")
        lines.append(f"    {code['mb']}, {code['m']}, {code['x']},")
        for name, k in (("row_idx", 0), ("shift", 1)):
            lines.append(f"    {{ /* {name} */")
            for c in range(KB):
                vals = ", ".join(str(e[k]) for e in entry(code, c))
                lines.append(f"      {{{vals}}},")
            lines.append("    },")
        lines.append("  },")
    lines += ["};", "", "#endif", ""]
    C_PATH.write_text("\n".join(lines))


def sw_text(codes):
    """Window words and SLOT_CFG values in the order software writes them."""
    lines = [
        "/* Generated by scripts/gen_base_matrices.py, do not edit. */",
        "#ifndef DGN_DEFAULT_CODES_H",
        "#define DGN_DEFAULT_CODES_H",
        "",
        "#include <stdint.h>",
        "",
        f"#define DGN_DEFAULT_CODES {len(codes)}",
        f"#define DGN_WINDOW_WORDS {KB * GROUPS}",
        "",
        "/* SLOT_CFG value of default code s (MB, m and x). */",
        "static const uint32_t dgn_default_slot_cfg[DGN_DEFAULT_CODES] = {",
    ]
    for s, code in enumerate(codes):
        value = code["mb"] | code["m"] << 8 | code["x"] << 16
        lines.append(f"  0x{value:08x}u, /* MB {code['mb']} */")
    lines += [
        "};",
        "",
        "/* Word 4c + g goes to the window of the slot at byte offset 4 * (4c + g). */",
        "static const uint16_t dgn_default_window[DGN_DEFAULT_CODES][DGN_WINDOW_WORDS] = {",
    ]
    for s, code in enumerate(codes):
        lines.append(f"  {{ /* MB {code['mb']} */")
        for c in range(KB):
            words = ", ".join(f"0x{i << 8 | sh:03x}" for i, sh in entry(code, c))
            lines.append(f"    {words}, /* column {c} */")
        lines.append("  },")
    lines += ["};", "", "#endif", ""]
    return "\n".join(lines)


def parse_sv(path):
    text = path.read_text()
    cfg_body = re.search(r"DEFAULT_CFG\s*=\s*'?\{(.*?)\};", text, re.S).group(1)
    cfgs = re.findall(r"mb:\s*5'd(\d+),\s*m:\s*5'd(\d+),\s*x:\s*8'd(\d+)", cfg_body)
    table_body = re.search(r"DEFAULT_TABLE\s*=\s*'?\{(.*?)\};", text, re.S).group(1)
    cells = [
        (int(i), int(s)) for i, s in re.findall(r"\{3'd(\d+),\s*8'd(\d+)\}", table_body)
    ]
    nslots = len(cfgs)
    if len(cells) != nslots * KB * GROUPS:
        raise ValueError(f"{path}: {len(cells)} table entries, expected {nslots * KB * GROUPS}")
    codes = []
    for s in range(nslots):
        mb, m, x = (int(v) for v in cfgs[nslots - 1 - s])
        info = []
        for c in range(KB):
            base = ((nslots - 1 - s) * KB + (KB - 1 - c)) * GROUPS
            col = []
            for g in range(GROUPS):
                i, sh = cells[base + GROUPS - 1 - g]
                col.append((4 * i + g, sh))
            info.append(col)
        codes.append({"mb": mb, "m": m, "x": x, "info": info})
    return codes


def parse_c(path):
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    body = text[text.index("dgn_default_codes") :]
    nums = [int(v) for v in re.findall(r"\b\d+\b", body[body.index("=") :])]
    per_slot = 3 + 2 * KB * GROUPS
    codes = []
    for s in range(len(nums) // per_slot):
        v = nums[s * per_slot : (s + 1) * per_slot]
        mb, m, x = v[:3]
        idx = v[3 : 3 + KB * GROUPS]
        sh = v[3 + KB * GROUPS :]
        info = [
            [(4 * idx[c * GROUPS + g] + g, sh[c * GROUPS + g]) for g in range(GROUPS)]
            for c in range(KB)
        ]
        codes.append({"mb": mb, "m": m, "x": x, "info": info})
    return codes


def normalized(codes):
    return [(c["mb"], c["m"], c["x"], [sorted(col) for col in c["info"]]) for c in codes]


def main():
    parser = argparse.ArgumentParser(description="Generate or check the default base matrices.")
    parser.add_argument("--check", action="store_true", help="verify the committed tables")
    parser.add_argument(
        "--sw", action="store_true", help="write the software header from the committed tables"
    )
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    if args.check:
        sv = parse_sv(SV_PATH)
        c = parse_c(C_PATH)
        ok = len(sv) == len(DEFAULT_MB) and [x["mb"] for x in sv] == list(DEFAULT_MB)
        if normalized(sv) != normalized(c):
            print("error: the SystemVerilog and C tables differ")
            ok = False
        if not SW_PATH.exists() or SW_PATH.read_text() != sw_text(sv):
            print(f"error: {SW_PATH.relative_to(ROOT)} does not match the generator")
            ok = False
        for code in sv:
            ok = report(code) and ok
        print("check passed" if ok else "check FAILED")
        return 0 if ok else 1

    if args.sw:
        SW_PATH.write_text(sw_text(parse_sv(SV_PATH)))
        print(f"wrote {SW_PATH.relative_to(ROOT)}")
        return 0

    codes = [search(mb, args.seed + mb) for mb in DEFAULT_MB]
    ok = True
    for code in codes:
        ok = report(code) and ok
    if not ok:
        print("search FAILED, tables not written")
        return 1
    write_sv(codes)
    write_c(codes)
    SW_PATH.write_text(sw_text(codes))
    for path in (SV_PATH, C_PATH, SW_PATH):
        print(f"wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
