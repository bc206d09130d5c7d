#!/usr/bin/env python3

import argparse
import multiprocessing
import pathlib
import re
import sys

import numpy as np

Z = 256
KB = 130
KB_8K = 260
GROUPS = 4
ROW_WEIGHT_MAX = 64
DEFAULT_MB = (12, 16, 20)
DEFAULT_MB_8K = (24, 32, 40)
ALLOWED_MB = {KB: DEFAULT_MB, KB_8K: DEFAULT_MB_8K}
SEED = 20251
SEED_8K = 80251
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


def row_plan(mb, kb, parity, rng):
    """Balanced row index per column and group, lighter parity rows first."""
    per_group = mb // GROUPS
    parity_weight = [0] * mb
    for col in parity:
        for r, _ in col:
            parity_weight[r] += 1
    plan = np.zeros((kb, GROUPS), dtype=np.int64)
    for g in range(GROUPS):
        rows = sorted(range(per_group), key=lambda i: (parity_weight[4 * i + g], i))
        counts = [kb // per_group] * per_group
        for k in range(kb % per_group):
            counts[rows[k]] += 1
        seq = np.repeat(np.arange(per_group), counts)
        plan[:, g] = rng.permutation(seq)
    return plan


def search(mb, seed, kb=KB):
    # Greedy placement column by column, then passes that take each column out and put it
    # back with its best shifts. The step count is fixed, so a seed gives one table.
    rng = np.random.default_rng(seed)
    m = pick_m(mb)
    x = int(rng.integers(1, Z))
    parity = parity_columns(mb, m, x)
    graph = Graph(mb)
    for col in parity:
        graph.add(col)
    plan = row_plan(mb, kb, parity, rng)
    info = []
    for c in range(kb):
        rows = [4 * int(plan[c, g]) + g for g in range(GROUPS)]
        shifts, _ = best_shifts(graph, rows, rng)
        col = list(zip(rows, shifts))
        graph.add(col)
        info.append(col)
    for _ in range(PASSES):
        for c in rng.permutation(kb):
            graph.remove(info[c])
            rows = [r for r, _ in info[c]]
            shifts, _ = best_shifts(graph, rows, rng)
            info[c] = list(zip(rows, shifts))
            graph.add(info[c])
    return {"kb": kb, "mb": mb, "m": m, "x": x, "info": info}


def search_job(args):
    return search(*args)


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
    kb, mb, m, x = code["kb"], code["mb"], code["m"], code["x"]
    errors = []
    if mb not in ALLOWED_MB.get(kb, ()):
        errors.append(f"MB {mb} not allowed with KB {kb}")
    if not (1 <= m <= mb - 2 and m % 4 in (1, 2)):
        errors.append(f"m {m} out of range")
    if not 0 <= x < Z:
        errors.append(f"x {x} out of range")
    if len(code["info"]) != kb:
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
        f"KB {code['kb']} MB {code['mb']:2d} m {code['m']:2d} x {code['x']:3d}: girth {girth_text}, "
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


def sv_table(codes, kb, idx_w, name, slots, idx_param):
    lines = [
        f"  // [slot][column][group] = {{row index within group ({idx_w} bits), shift (8 bits)}}",
        f"  localparam logic [{slots}-1:0][{kb}-1:0][GROUPS-1:0][{idx_param}+SHIFT_W-1:0] "
        f"{name} = '{{",
    ]
    for s in reversed(range(len(codes))):
        lines.append(f"      // slot {s}")
        lines.append("      '{")
        for c in reversed(range(len(codes[s]["info"]))):
            e = entry(codes[s], c)
            fields = ", ".join(f"{{{idx_w}'d{i}, 8'd{sh}}}" for i, sh in reversed(e))
            sep = "," if c else ""
            lines.append(f"          '{{{fields}}}{sep}  // column {c}")
        lines.append("      }," if s else "      }")
    lines.append("  };")
    return lines


def write_sv(codes, codes_8k):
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
    lines += ["  };", ""]
    lines += sv_table(codes, "KB", 3, "DEFAULT_TABLE", "DEFAULT_SLOTS", "ROW_IDX_W")
    # The 8 KiB codes do not fit dgn_slot_cfg_t or ROW_IDX_W, so they have arrays of their own.
    lines += [
        "",
        "  // 8 KIB CODEWORD",
        f"  localparam int unsigned DEFAULT_SLOTS_8K = {len(codes_8k)};",
        f"  localparam int unsigned KB_8K = {KB_8K};",
        "  localparam int unsigned ROW_IDX_8K_W = 4;",
        "",
        "  typedef struct packed {",
        "    logic [7:0] mb;",
        "    logic [7:0] m;",
        "    logic [SHIFT_W-1:0] x;",
        "  } default_cfg_8k_t;",
        "",
        "  // code k at index k: MB " + ", ".join(str(c["mb"]) for c in codes_8k),
        "  localparam default_cfg_8k_t [DEFAULT_SLOTS_8K-1:0] DEFAULT_CFG_8K = '{",
    ]
    for s in reversed(range(len(codes_8k))):
        c = codes_8k[s]
        sep = "," if s else ""
        lines.append(
            f"      '{{mb: 8'd{c['mb']}, m: 8'd{c['m']}, x: 8'd{c['x']}}}{sep}  // code {s}"
        )
    lines += ["  };", ""]
    lines += sv_table(
        codes_8k, "KB_8K", 4, "DEFAULT_TABLE_8K", "DEFAULT_SLOTS_8K", "ROW_IDX_8K_W"
    )
    lines += ["", "endpackage", ""]
    SV_PATH.write_text("\n".join(lines))


def c_array(codes, kb, name, count):
    lines = [
        "static const struct {",
        "  int mb, m, x;",
        f"  unsigned char row_idx[{kb}][4];",
        f"  unsigned char shift[{kb}][4];",
        f"}} {name}[{count}] = {{",
    ]
    for s, code in enumerate(codes):
        lines.append(f"  {{ /* slot {s} */")
        lines.append(f"    {code['mb']}, {code['m']}, {code['x']},")
        for field, k in (("row_idx", 0), ("shift", 1)):
            lines.append(f"    {{ /* {field} */")
            for c in range(kb):
                vals = ", ".join(str(e[k]) for e in entry(code, c))
                lines.append(f"      {{{vals}}},")
            lines.append("    },")
        lines.append("  },")
    lines.append("};")
    return lines


def write_c(codes, codes_8k):
    lines = [
        "/* Generated by scripts/gen_base_matrices.py, do not edit. */",
        "#ifndef DGN_BASE_MATRICES_H",
        "#define DGN_BASE_MATRICES_H",
        "",
        f"#define DGN_DEFAULT_SLOTS {len(codes)}",
        "",
    ]
    lines += c_array(codes, KB, "dgn_default_codes", "DGN_DEFAULT_SLOTS")
    lines += ["", "/* 8 KiB codeword, MB " + ", ".join(str(c["mb"]) for c in codes_8k) + " */"]
    lines += [f"#define DGN_DEFAULT_CODES_8K {len(codes_8k)}", ""]
    lines += c_array(codes_8k, KB_8K, "dgn_default_codes_8k", "DGN_DEFAULT_CODES_8K")
    lines += ["", "#endif", ""]
    C_PATH.write_text("\n".join(lines))


def sw_arrays(codes, kb, suffix, count, words, notes):
    lines = [
        notes[0],
        f"static const uint32_t dgn_default_{'slot_cfg' if not suffix else 'cfg' + suffix}"
        f"[{count}] = {{",
    ]
    for code in codes:
        value = code["mb"] | code["m"] << 8 | code["x"] << 16
        lines.append(f"  0x{value:08x}u, /* MB {code['mb']} */")
    lines += [
        "};",
        "",
        notes[1],
        f"static const uint16_t dgn_default_window{suffix}[{count}][{words}] = {{",
    ]
    for code in codes:
        lines.append(f"  {{ /* MB {code['mb']} */")
        for c in range(kb):
            text = ", ".join(f"0x{i << 8 | sh:03x}" for i, sh in entry(code, c))
            lines.append(f"    {text}, /* column {c} */")
        lines.append("  },")
    lines.append("};")
    return lines


def sw_text(codes, codes_8k):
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
    ]
    notes = (
        "/* SLOT_CFG value of default code s (MB, m and x). */",
        "/* Word 4c + g goes to the window of the slot at byte offset 4 * (4c + g). */",
    )
    lines += sw_arrays(codes, KB, "", "DGN_DEFAULT_CODES", "DGN_WINDOW_WORDS", notes)
    notes_8k = (
        "/* MB, m and x of 8 KiB code s, packed as in SLOT_CFG. The SLOT_CFG.MB field of this\n"
        "   release holds at most 31, so these are not register values yet. */",
        "/* Word 4c + g of 8 KiB code s, shift in bits 7:0 and a 4-bit row index in bits 11:8.\n"
        "   A slot window of this release holds 520 words with a 3-bit index. */",
    )
    lines += [
        "",
        f"#define DGN_DEFAULT_CODES_8K {len(codes_8k)}",
        f"#define DGN_WINDOW_WORDS_8K {KB_8K * GROUPS}",
        "",
    ]
    lines += sw_arrays(
        codes_8k, KB_8K, "_8k", "DGN_DEFAULT_CODES_8K", "DGN_WINDOW_WORDS_8K", notes_8k
    )
    lines += ["", "#endif", ""]
    return "\n".join(lines)


def parse_sv_tables(text, kb, idx_w, cfg_name, table_name):
    cfg_body = re.search(cfg_name + r"\s*=\s*'?\{(.*?)\};", text, re.S).group(1)
    cfgs = re.findall(
        rf"mb:\s*\d+'d(\d+),\s*m:\s*\d+'d(\d+),\s*x:\s*8'd(\d+)", cfg_body
    )
    table_body = re.search(table_name + r"\s*=\s*'?\{(.*?)\};", text, re.S).group(1)
    cells = [
        (int(i), int(s))
        for i, s in re.findall(rf"\{{{idx_w}'d(\d+),\s*8'd(\d+)\}}", table_body)
    ]
    nslots = len(cfgs)
    if len(cells) != nslots * kb * GROUPS:
        raise ValueError(f"{table_name}: {len(cells)} entries, expected {nslots * kb * GROUPS}")
    codes = []
    for s in range(nslots):
        mb, m, x = (int(v) for v in cfgs[nslots - 1 - s])
        info = []
        for c in range(kb):
            base = ((nslots - 1 - s) * kb + (kb - 1 - c)) * GROUPS
            col = []
            for g in range(GROUPS):
                i, sh = cells[base + GROUPS - 1 - g]
                col.append((4 * i + g, sh))
            info.append(col)
        codes.append({"kb": kb, "mb": mb, "m": m, "x": x, "info": info})
    return codes


def parse_sv(path):
    text = path.read_text()
    codes = parse_sv_tables(text, KB, 3, r"DEFAULT_CFG", r"DEFAULT_TABLE")
    codes_8k = parse_sv_tables(text, KB_8K, 4, r"DEFAULT_CFG_8K", r"DEFAULT_TABLE_8K")
    return codes, codes_8k


def parse_c_array(text, kb, name):
    body = text[text.index(name + "[") :]
    body = body[body.index("=") : body.index("};")]
    nums = [int(v) for v in re.findall(r"\b\d+\b", body)]
    per_slot = 3 + 2 * kb * GROUPS
    if len(nums) % per_slot:
        raise ValueError(f"{name}: {len(nums)} numbers, not whole codes")
    codes = []
    for s in range(len(nums) // per_slot):
        v = nums[s * per_slot : (s + 1) * per_slot]
        mb, m, x = v[:3]
        idx = v[3 : 3 + kb * GROUPS]
        sh = v[3 + kb * GROUPS :]
        info = [
            [(4 * idx[c * GROUPS + g] + g, sh[c * GROUPS + g]) for g in range(GROUPS)]
            for c in range(kb)
        ]
        codes.append({"kb": kb, "mb": mb, "m": m, "x": x, "info": info})
    return codes


def parse_c(path):
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    return parse_c_array(text, KB, "dgn_default_codes"), parse_c_array(
        text, KB_8K, "dgn_default_codes_8k"
    )


def normalized(codes):
    return [(c["mb"], c["m"], c["x"], [sorted(col) for col in c["info"]]) for c in codes]


def main():
    parser = argparse.ArgumentParser(description="Generate or check the default base matrices.")
    parser.add_argument("--check", action="store_true", help="verify the committed tables")
    parser.add_argument(
        "--sw", action="store_true", help="write the software header from the committed tables"
    )
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--seed-8k", type=int, default=SEED_8K)
    parser.add_argument("--jobs", type=int, default=2, help="processes of the search")
    args = parser.parse_args()

    if args.check:
        sv, sv_8k = parse_sv(SV_PATH)
        c, c_8k = parse_c(C_PATH)
        ok = [x["mb"] for x in sv] == list(DEFAULT_MB)
        ok = [x["mb"] for x in sv_8k] == list(DEFAULT_MB_8K) and ok
        if normalized(sv) != normalized(c) or normalized(sv_8k) != normalized(c_8k):
            print("error: the SystemVerilog and C tables differ")
            ok = False
        if not SW_PATH.exists() or SW_PATH.read_text() != sw_text(sv, sv_8k):
            print(f"error: {SW_PATH.relative_to(ROOT)} does not match the generator")
            ok = False
        for code in sv + sv_8k:
            ok = report(code) and ok
        print("check passed" if ok else "check FAILED")
        return 0 if ok else 1

    if args.sw:
        SW_PATH.write_text(sw_text(*parse_sv(SV_PATH)))
        print(f"wrote {SW_PATH.relative_to(ROOT)}")
        return 0

    jobs = [(mb, args.seed + mb, KB) for mb in DEFAULT_MB]
    jobs += [(mb, args.seed_8k + mb, KB_8K) for mb in DEFAULT_MB_8K]
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        found = pool.map(search_job, jobs, chunksize=1)
    codes, codes_8k = found[: len(DEFAULT_MB)], found[len(DEFAULT_MB) :]
    ok = True
    for code in found:
        ok = report(code) and ok
    if not ok:
        print("search FAILED, tables not written")
        return 1
    write_sv(codes, codes_8k)
    write_c(codes, codes_8k)
    SW_PATH.write_text(sw_text(codes, codes_8k))
    for path in (SV_PATH, C_PATH, SW_PATH):
        print(f"wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
