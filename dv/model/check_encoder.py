#!/usr/bin/env python3
import json
import sys
import zlib

import galois
import numpy as np

Z = 256
GF2 = galois.GF(2)
_CIRCULANTS = {}


def circulant(shift):
    """Block whose check i connects to bit (i + shift) mod Z."""
    if shift not in _CIRCULANTS:
        block = np.zeros((Z, Z), dtype=np.uint8)
        block[np.arange(Z), (np.arange(Z) + shift) % Z] = 1
        _CIRCULANTS[shift] = GF2(block)
    return _CIRCULANTS[shift]


def placements(case):
    """Circulants of H as (block row, block column, shift)."""
    kb, mb = case["kb"], case["mb"]
    if len(case["row_idx"]) != kb or len(case["shift"]) != kb:
        raise ValueError("case has %d columns, KB %d" % (len(case["row_idx"]), kb))
    out = []
    for col in range(kb):
        for group in range(4):
            out.append((4 * case["row_idx"][col][group] + group, col, case["shift"][col][group]))
    out += [(0, kb, case["x"]), (case["m"], kb, 0), (mb - 1, kb, case["x"])]
    for j in range(1, mb):
        out += [(j - 1, kb + j, 0), (j, kb + j, 0)]
    return out


def syndrome(case, bits):
    """H times the codeword, one GF(2) vector of Z checks per block row."""
    vector = GF2(bits)
    rows = [GF2.Zeros(Z) for _ in range(case["mb"])]
    for row, col, shift in placements(case):
        rows[row] += circulant(shift) @ vector[col * Z:(col + 1) * Z]
    return rows


def codeword(case):
    """Full codeword bits from the stored image, punctured bits zero for now."""
    kb, s, meta, p, mb = case["kb"], case["s"], case["meta"], case["p"], case["mb"]
    image = bytes.fromhex(case["image"])
    info = np.zeros(kb * Z // 8, dtype=np.uint8)
    info[:s + meta] = np.frombuffer(image[:s + meta], dtype=np.uint8)
    parity = np.zeros(mb * Z // 8, dtype=np.uint8)
    stored = mb * Z // 8 - p // 8
    parity[:stored] = np.frombuffer(image[s + meta:s + meta + stored], dtype=np.uint8)
    bits = np.unpackbits(np.concatenate([info, parity]), bitorder="little")
    return bits, image[:s + meta]


def main(path):
    checked = 0
    failed = 0
    with open(path) as f:
        cases = [json.loads(line) for line in f if line.strip()]
    if not cases:
        print("FAIL: no cases in", path)
        return 1
    sizes = {}
    for case in cases:
        kb, mb, p = case["kb"], case["mb"], case["p"]
        bits, info = codeword(case)

        # Punctured bits are the only unknowns of the last row, where the last parity column
        # has shift 0, so they equal that row's checks with them at zero.
        if p:
            last = (kb + mb - 1) * Z
            partial = syndrome(case, bits)[mb - 1]
            bits[last + Z - p:last + Z] = np.asarray(partial)[Z - p:]
        weight = sum(int(np.count_nonzero(row)) for row in syndrome(case, bits))
        crc = zlib.crc32(info) & 0xFFFFFFFF
        ok = weight == 0 and crc == case["crc"]
        if not ok:
            failed += 1
            print("FAIL: KB %d MB %d S %d M %d P %d: syndrome weight %d, crc %08x model %08x"
                  % (kb, mb, case["s"], case["meta"], p, weight, crc, case["crc"]))
        checked += 1
        sizes[kb] = sizes.get(kb, 0) + 1
    print("galois/zlib check: %d codewords (%s)"
          % (checked, ", ".join("KB %d: %d" % (kb, n) for kb, n in sorted(sizes.items()))))
    print("%d passed, %d failed" % (checked - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
