#!/usr/bin/env python3
import json
import sys
import zlib

import galois
import numpy as np

Z = 256
KB = 130
GF2 = galois.GF(2)


def circulant(shift):
    """Block whose check i connects to bit (i + shift) mod Z."""
    block = np.zeros((Z, Z), dtype=np.uint8)
    block[np.arange(Z), (np.arange(Z) + shift) % Z] = 1
    return block


def block_rows(case):
    """Each block row of H as a dense GF(2) matrix over all NB columns."""
    mb = case["mb"]
    nb = KB + mb
    rows = [np.zeros((Z, nb * Z), dtype=np.uint8) for _ in range(mb)]

    def place(row, col, shift):
        rows[row][:, col * Z:(col + 1) * Z] ^= circulant(shift)

    for col in range(KB):
        for group in range(4):
            place(4 * case["row_idx"][col][group] + group, col, case["shift"][col][group])
    place(0, KB, case["x"])
    place(case["m"], KB, 0)
    place(mb - 1, KB, case["x"])
    for j in range(1, mb):
        place(j - 1, KB + j, 0)
        place(j, KB + j, 0)
    return [GF2(r) for r in rows]


def codeword(case):
    """Full codeword bits from the stored image, punctured bits zero for now."""
    s, meta, p, mb = case["s"], case["meta"], case["p"], case["mb"]
    image = bytes.fromhex(case["image"])
    info = np.zeros(KB * Z // 8, dtype=np.uint8)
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
    for case in cases:
        mb, p = case["mb"], case["p"]
        bits, info = codeword(case)
        rows = block_rows(case)

        # Punctured bits are the only unknowns of the last row, so solve them from it.
        if p:
            last = (KB + mb - 1) * Z
            partial = rows[mb - 1] @ GF2(bits)
            bits[last + Z - p:last + Z] = np.asarray(partial)[Z - p:]
        vector = GF2(bits)
        weight = sum(int(np.count_nonzero(row @ vector)) for row in rows)
        crc = zlib.crc32(info) & 0xFFFFFFFF
        ok = weight == 0 and crc == case["crc"]
        if not ok:
            failed += 1
            print("FAIL: MB %d S %d M %d P %d: syndrome weight %d, crc %08x model %08x"
                  % (mb, case["s"], case["meta"], p, weight, crc, case["crc"]))
        checked += 1
    print("galois/zlib check: %d codewords" % checked)
    print("%d passed, %d failed" % (checked - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
