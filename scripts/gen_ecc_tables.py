#!/usr/bin/env python3
"""Write rtl/ecc/qs_ecc_tables_pkg.sv, the constant tables of the RS(80,64) code.

The code is over GF(2^8) with field polynomial x^8+x^4+x^3+x^2+1, primitive
element x and generator roots alpha^1 to alpha^16. Codeword element i is the
coefficient of x^(79-i), message symbols first. The tables are computed here
from that definition alone, and the ECC unit testbench checks the encoder and
syndrome built from them against the galois vectors.

Device d holds codeword elements 8d to 8d+7, the powers x^(79-8d-j). Scaling
S_k by alpha^(-k(72-8d)) moves a device-d error pattern onto the powers x^7 to
x^0, so the erasure tables are one per-device scaling row and two matrices
shared by every device: the erased symbols from the scaled S_1..S_8, and the
scaled S_9..S_16 that those symbols imply.

Usage: scripts/gen_ecc_tables.py [output.sv]
"""

import sys

FIELD_POLY = 0x11D
N = 80
K = 64
NROOTS = N - K
POISON_SYMBOL = 0xFF
NUM_DEV = 10
SYMS_PER_DEV = 8

EXP = [0] * 512
LOG = [0] * 256
value = 1
for power in range(255):
    EXP[power] = value
    LOG[value] = power
    value <<= 1
    if value & 0x100:
        value ^= FIELD_POLY
for power in range(255, 512):
    EXP[power] = EXP[power - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gf_inv(a):
    return 0 if a == 0 else EXP[255 - LOG[a]]


def generator_poly():
    # coefficients in ascending degree
    poly = [1]
    for root in range(1, NROOTS + 1):
        factor = EXP[root]
        shifted = [0] + poly
        scaled = [gf_mul(c, factor) for c in poly] + [0]
        poly = [s ^ t for s, t in zip(shifted, scaled)]
    return poly


GEN = generator_poly()


def encode(message):
    """Systematic encoding, returns the 16 check symbols in codeword order."""
    remainder = [0] * NROOTS  # remainder[j] is the coefficient of x^(15-j)
    for symbol in message:
        feedback = symbol ^ remainder[0]
        remainder = remainder[1:] + [0]
        if feedback:
            for j in range(NROOTS):
                remainder[j] ^= gf_mul(feedback, GEN[NROOTS - 1 - j])
    return remainder


def syndromes(codeword):
    result = []
    for root in range(1, NROOTS + 1):
        acc = 0
        for i, symbol in enumerate(codeword):
            acc ^= gf_mul(symbol, EXP[(root * (N - 1 - i)) % 255])
        result.append(acc)
    return result


def symbols_to_int(symbols):
    return sum(s << (8 * i) for i, s in enumerate(symbols))


def encoder_rows():
    rows = [0] * (8 * NROOTS)
    for bit in range(8 * K):
        message = [0] * K
        message[bit // 8] = 1 << (bit % 8)
        check = symbols_to_int(encode(message))
        for out in range(8 * NROOTS):
            if (check >> out) & 1:
                rows[out] |= 1 << bit
    return rows


def syndrome_rows():
    rows = [0] * (8 * NROOTS)
    for bit in range(8 * N):
        codeword = [0] * N
        codeword[bit // 8] = 1 << (bit % 8)
        syn = symbols_to_int(syndromes(codeword))
        for out in range(8 * NROOTS):
            if (syn >> out) & 1:
                rows[out] |= 1 << bit
    return rows


def poison_syndrome():
    return symbols_to_int(syndromes([0] * K + [POISON_SYMBOL] * NROOTS))


def gf_pow(a, e):
    result = 1
    for _ in range(e % 255):
        result = gf_mul(result, a)
    return result


def erase_scale(device):
    """alpha^(-k(72-8d)) for k = 1..16."""
    base = N - SYMS_PER_DEV * (device + 1)
    return [EXP[(-k * base) % 255] for k in range(1, NROOTS + 1)]


def gf2_invert(rows, size):
    """Inverse of a GF(2) matrix given as row bit masks."""
    work = [(rows[i], 1 << i) for i in range(size)]
    for col in range(size):
        pivot = next(r for r in range(col, size) if (work[r][0] >> col) & 1)
        work[col], work[pivot] = work[pivot], work[col]
        for r in range(size):
            if r != col and (work[r][0] >> col) & 1:
                work[r] = (work[r][0] ^ work[col][0], work[r][1] ^ work[col][1])
    return [work[i][1] for i in range(size)]


def gf2_apply(rows, vector):
    return sum(((bin(row & vector).count("1") & 1) << i) for i, row in enumerate(rows))


def erase_matrices():
    """Rows over the scaled S_1..S_8 bits: erased symbol bits, then implied S_9..S_16 bits."""
    width = 8 * SYMS_PER_DEV
    low = [0] * width
    high = [0] * width
    for bit in range(width):
        symbol, offset = divmod(bit, 8)
        value = 1 << offset
        for k in range(1, NROOTS + 1):
            term = gf_mul(value, EXP[(k * (SYMS_PER_DEV - 1 - symbol)) % 255])
            for b in range(8):
                if (term >> b) & 1:
                    if k <= NROOTS // 2:
                        low[8 * (k - 1) + b] |= 1 << bit
                    else:
                        high[8 * (k - 1 - NROOTS // 2) + b] |= 1 << bit
    value_rows = gf2_invert(low, width)
    implied_rows = []
    for out in range(width):
        row = 0
        for col in range(width):
            if (high[out] >> col) & 1:
                row ^= value_rows[col]
        implied_rows.append(row)
    return value_rows, implied_rows


def erase_locator(device):
    """Coefficients of prod(1 + alpha^p x) over the device's powers, ascending."""
    poly = [1]
    for j in range(SYMS_PER_DEV):
        root = EXP[(N - 1 - SYMS_PER_DEV * device - j) % 255]
        shifted = [0] + [gf_mul(c, root) for c in poly]
        poly = [a ^ b for a, b in zip(poly + [0], shifted)]
    return poly


def erase_residual(syndrome, device, value_rows, implied_rows):
    scale = erase_scale(device)
    symbols = [(syndrome >> (8 * k)) & 0xFF for k in range(NROOTS)]
    scaled = symbols_to_int([gf_mul(s, c) for s, c in zip(symbols, scale)])
    low = scaled & ((1 << 64) - 1)
    return (scaled >> 64) ^ gf2_apply(implied_rows, low)


def check_erase_tables(value_rows, implied_rows):
    for device in range(NUM_DEV):
        pattern = [0] * N
        for j in range(SYMS_PER_DEV):
            pattern[SYMS_PER_DEV * device + j] = EXP[(7 * j + 3 * device) % 255]
        syn = symbols_to_int(syndromes(pattern))
        scale = erase_scale(device)
        symbols = [(syn >> (8 * k)) & 0xFF for k in range(NROOTS)]
        scaled = symbols_to_int([gf_mul(s, c) for s, c in zip(symbols, scale)])
        values = gf2_apply(value_rows, scaled & ((1 << 64) - 1))
        expected = symbols_to_int(pattern[SYMS_PER_DEV * device:SYMS_PER_DEV * (device + 1)])
        assert values == expected, f"erasure values wrong for device {device}"
        assert erase_residual(syn, device, value_rows, implied_rows) == 0
        assert erase_residual(poison_syndrome(), device, value_rows, implied_rows) != 0


def packed(name, width, rows, row_width):
    digits = (row_width + 3) // 4
    lines = [f"  localparam logic [{width}-1:0][{row_width}-1:0] {name} = {{"]
    for index in reversed(range(len(rows))):
        sep = "," if index else ""
        lines.append(f"      {row_width}'h{rows[index]:0{digits}x}{sep}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    out_path = sys.argv[1] if len(sys.argv) > 1 else "rtl/ecc/qs_ecc_tables_pkg.sv"
    exp_rows = [EXP[i] for i in range(256)]
    inv_rows = [gf_inv(i) for i in range(256)]
    value_rows, implied_rows = erase_matrices()
    check_erase_tables(value_rows, implied_rows)
    scale_rows = [symbols_to_int(erase_scale(d)) for d in range(NUM_DEV)]
    locator_rows = [symbols_to_int(erase_locator(d)) for d in range(NUM_DEV)]
    poison_rows = [
        erase_residual(poison_syndrome(), d, value_rows, implied_rows) for d in range(NUM_DEV)
    ]
    text = [
        "// generated by scripts/gen_ecc_tables.py, do not edit",
        "package qs_ecc_tables_pkg;",
        "",
        "  // check bit 8k+b is the parity of the message bits set in row 8k+b",
        packed("ECC_ENC_MASK", 8 * NROOTS, encoder_rows(), 8 * K),
        "",
        "  // syndrome bit 8(j-1)+b of S_j over the codeword bits",
        packed("ECC_SYN_MASK", 8 * NROOTS, syndrome_rows(), 8 * N),
        "",
        "  // alpha^i, with entry 255 equal to entry 0",
        packed("ECC_GF_EXP", 256, exp_rows, 8),
        "",
        "  // multiplicative inverse, zero maps to zero",
        packed("ECC_GF_INV", 256, inv_rows, 8),
        "",
        "  // poison inverts every check symbol. the syndrome of that pattern is the same on every",
        "  // codeword and belongs to no error of eight or fewer symbols, so a poisoned line is",
        "  // recognised exactly and never corrected",
        f"  localparam logic [{8 * NROOTS}-1:0] ECC_POISON_CHECK = {{{NROOTS}{{8'h{POISON_SYMBOL:02x}}}}};",
        f"  localparam logic [{8 * NROOTS}-1:0] ECC_POISON_SYN = {8 * NROOTS}'h{poison_syndrome():032x};",
        "",
        "  // per-device factor alpha^(-k(72-8d)) of S_k, for k = 1..16",
        packed("ECC_ERASE_SCALE", NUM_DEV, scale_rows, 8 * NROOTS),
        "",
        "  // erased symbol bit 8j+b from the scaled S_1..S_8",
        packed("ECC_ERASE_VALUE_MASK", 64, value_rows, 64),
        "",
        "  // scaled S_9..S_16 implied by the erased symbols, from the scaled S_1..S_8",
        packed("ECC_ERASE_IMPLIED_MASK", 64, implied_rows, 64),
        "",
        "  // erasure locator of each device, coefficients of x^0 to x^8",
        packed("ECC_ERASE_LOCATOR", NUM_DEV, locator_rows, 8 * (SYMS_PER_DEV + 1)),
        "",
        "  // residual that a poisoned line leaves once the device's symbols are erased",
        packed("ECC_ERASE_POISON_RES", NUM_DEV, poison_rows, 64),
        "",
        "endpackage",
        "",
    ]
    with open(out_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(text))


if __name__ == "__main__":
    main()
