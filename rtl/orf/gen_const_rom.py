#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

# CURVE
Z = -0xD201000000010000
P = (Z - 1) ** 2 * (Z**4 - Z**2 + 1) // 3 + Z
R_ORDER = Z**4 - Z**2 + 1
R = 1 << 384
FP_W = 384
FIXED_ENTRIES = 64

G1_X = 0x17F1D3A73197D7942695638C4FA9AC0FC3688C4F9774B905A14E3A3F171BAC586C55E83FF97A1AEFFB3AF00ADB22C6BB
G1_Y = 0x08B3F481E3AAA0F1A09E30ED741D8AE4FCF5E095D5D00AF600DB18CB2C04B3EDD03CC744A2888AE40CAA232946C5E7E1

REPO = pathlib.Path(__file__).resolve().parents[2]
PKG_FILE = REPO / "rtl" / "pkg" / "hbv_pkg.sv"
ROM_FILE = REPO / "rtl" / "orf" / "hbv_const_rom.sv"


# FP2 ARITHMETIC, elements as (c0, c1) = c0 + c1 i with i^2 = -1
def f2_add(a, b):
    return ((a[0] + b[0]) % P, (a[1] + b[1]) % P)


def f2_sub(a, b):
    return ((a[0] - b[0]) % P, (a[1] - b[1]) % P)


def f2_mul(a, b):
    return ((a[0] * b[0] - a[1] * b[1]) % P, (a[0] * b[1] + a[1] * b[0]) % P)


def f2_conj(a):
    return (a[0], (-a[1]) % P)


def f2_inv(a):
    norm_inv = pow(a[0] * a[0] + a[1] * a[1], -1, P)
    return (a[0] * norm_inv % P, -a[1] * norm_inv % P)


def f2_pow(a, e):
    result = (1, 0)
    while e:
        if e & 1:
            result = f2_mul(result, a)
        a = f2_mul(a, a)
        e >>= 1
    return result


def f2_sqrt(a):
    """Square root in Fp2 for p = 3 mod 4, or None."""
    if a == (0, 0):
        return (0, 0)
    norm = (a[0] * a[0] + a[1] * a[1]) % P
    root = pow(norm, (P + 1) // 4, P)
    if root * root % P != norm:
        return None
    half = pow(2, -1, P)
    for candidate in ((a[0] + root) * half % P, (a[0] - root) * half % P):
        x0 = pow(candidate, (P + 1) // 4, P)
        if x0 * x0 % P == candidate and x0 != 0:
            x = (x0, a[1] * pow(2 * x0, -1, P) % P)
            if f2_mul(x, x) == a:
                return x
    return None


def require(condition, what):
    if not condition:
        sys.exit(f"check failed: {what}")


XI = (1, 1)
ONE2 = (1, 0)
ZERO2 = (0, 0)


# CURVE ARITHMETIC, affine points or None for infinity
def ec_add(field, p1, p2):
    add, sub, mul, inv, zero = field
    if p1 is None:
        return p2
    if p2 is None:
        return p1
    x1, y1 = p1
    x2, y2 = p2
    if x1 == x2:
        if add(y1, y2) == zero:
            return None
        three_x2 = mul(mul(x1, x1), field_const(field, 3))
        slope = mul(three_x2, inv(add(y1, y1)))
    else:
        slope = mul(sub(y2, y1), inv(sub(x2, x1)))
    x3 = sub(sub(mul(slope, slope), x1), x2)
    y3 = sub(mul(slope, sub(x1, x3)), y1)
    return (x3, y3)


def field_const(field, value):
    return (value % P, 0) if field is FP2 else value % P


def ec_mul(field, point, k):
    negative = k < 0
    k = abs(k)
    result = None
    while k:
        if k & 1:
            result = ec_add(field, result, point)
        point = ec_add(field, point, point)
        k >>= 1
    if negative and result is not None:
        result = (result[0], field[1](field[4], result[1]))
    return result


FP = (
    lambda a, b: (a + b) % P,
    lambda a, b: (a - b) % P,
    lambda a, b: a * b % P,
    lambda a: pow(a, -1, P),
    0,
)
FP2 = (f2_add, f2_sub, f2_mul, f2_inv, ZERO2)

B_G1 = 4
B_G2 = f2_mul((4, 0), XI)


def on_g1_curve(point):
    x, y = point
    return (y * y - x * x * x - B_G1) % P == 0


def on_g2_curve(point):
    x, y = point
    return f2_sub(f2_mul(y, y), f2_add(f2_mul(f2_mul(x, x), x), B_G2)) == ZERO2


# FP12 = Fp2[w] / (w^6 - xi), coefficient list of six Fp2 elements
def f12_mul(a, b):
    wide = [ZERO2] * 11
    for i in range(6):
        for j in range(6):
            wide[i + j] = f2_add(wide[i + j], f2_mul(a[i], b[j]))
    return [f2_add(wide[i], f2_mul(wide[i + 6], XI)) if i < 5 else wide[i] for i in range(6)]


def f12_pow(a, e):
    result = [ONE2] + [ZERO2] * 5
    while e:
        if e & 1:
            result = f12_mul(result, a)
        a = f12_mul(a, a)
        e >>= 1
    return result


# DERIVED CONSTANTS
def derive():
    values = {}
    require(
        P.bit_length() == 381 and P % 4 == 3 and P % 6 == 1,
        "p is a 381-bit prime, 3 mod 4 and 1 mod 6",
    )
    require(
        pow(2, P - 1, P) == 1 and pow(3, R_ORDER - 1, R_ORDER) == 1,
        "p and r pass a Fermat test",
    )

    # Montgomery conversions
    values["mont_one"] = R % P
    values["r2"] = R * R % P
    values["r2_2p256"] = (1 << 256) * R * R % P

    # psi on the twist y^2 = x^3 + 4 (1 + i)
    psi_x = f2_inv(f2_pow(XI, (P - 1) // 3))
    psi_y = f2_inv(f2_pow(XI, (P - 1) // 2))
    psi2_x = f2_mul(psi_x, f2_conj(psi_x))
    psi2_y = f2_mul(psi_y, f2_conj(psi_y))
    require(psi2_x[1] == 0 and psi2_y[1] == 0, "the psi^2 constants lie in Fp")
    values["psi_x"] = psi_x
    values["psi_y"] = psi_y
    values["psi2_x"] = psi2_x[0]
    values["psi2_y"] = psi2_y[0]

    # beta with (beta x, y) = -[z^2] P on G1
    require(on_g1_curve((G1_X, G1_Y)), "the G1 generator is on the curve")
    require(ec_mul(FP, (G1_X, G1_Y), R_ORDER) is None, "the G1 generator has order r")
    target = ec_mul(FP, (G1_X, G1_Y), -(Z * Z))
    root = pow(-3 % P, (P + 1) // 4, P)
    require(root * root % P == P - 3, "-3 is a square")
    half = pow(2, -1, P)
    betas = [(-1 + root) * half % P, (-1 - root) * half % P]
    chosen = [b for b in betas if (b * G1_X % P, G1_Y) == target]
    require(len(chosen) == 1, "exactly one beta gives -[z^2] on G1")
    values["beta"] = chosen[0]
    require(
        pow(values["beta"], 3, P) == 1 and values["beta"] != 1,
        "beta is a primitive cube root of one",
    )

    # Frobenius coefficients gamma(k, j)
    frob = []
    for k in (1, 2, 3):
        for j in range(1, 6):
            frob.append(f2_pow(XI, j * (P**k - 1) // 6))
    values["frob"] = frob

    check_psi(values)
    check_frobenius(frob)
    return values


def psi(values, point):
    x, y = point
    return (f2_mul(f2_conj(x), values["psi_x"]), f2_mul(f2_conj(y), values["psi_y"]))


def psi2(values, point):
    x, y = point
    return (f2_mul(x, (values["psi2_x"], 0)), f2_mul(y, (values["psi2_y"], 0)))


def g2_cofactor():
    h2 = Z**8 - 4 * Z**7 + 5 * Z**6 - 4 * Z**4 + 6 * Z**3 - 4 * Z**2 - 4 * Z + 13
    require(h2 % 9 == 0, "the G2 cofactor is an integer")
    return h2 // 9


def check_psi(values):
    # A point of the twist, then one of G2 by the cofactor.
    x = (1, 0)
    while True:
        rhs = f2_add(f2_mul(f2_mul(x, x), x), B_G2)
        y = f2_sqrt(rhs)
        if y is not None:
            break
        x = f2_add(x, ONE2)
    point = (x, y)
    require(on_g2_curve(point), "the test point is on the twist")
    require(on_g2_curve(psi(values, point)), "psi keeps a point on the twist")
    require(psi(values, psi(values, point)) == psi2(values, point), "psi twice equals psi^2")

    q = ec_mul(FP2, point, g2_cofactor())
    require(q is not None and on_g2_curve(q), "the cleared point is on the twist")
    require(ec_mul(FP2, q, R_ORDER) is None, "the cleared point has order r")
    require(psi(values, q) == ec_mul(FP2, q, Z), "psi acts as [z] on G2")
    require(psi2(values, q) == ec_mul(FP2, q, Z * Z), "psi^2 acts as [z^2] on G2")


def check_frobenius(frob):
    element = [((7 * n + 3) % P, (11 * n * n + 5) % P) for n in range(6)]
    power = element
    for k in (1, 2, 3):
        power = f12_pow(power, P)
        conjugated = [a if k % 2 == 0 else f2_conj(a) for a in element]
        expected = [conjugated[0]]
        for j in range(1, 6):
            expected.append(f2_mul(conjugated[j], frob[(k - 1) * 5 + j - 1]))
        require(power == expected, f"Frobenius power {k}")
    require(all(g[1] == 0 for g in frob[5:10]), "the p^2 coefficients lie in Fp")


# TABLE
def mont(value):
    return value * R % P


# One line per entry: package name, offset from that index, form, value from the derived set.
# Entries missing here read as zero. The Frobenius block holds gamma(k, j) =
# xi^(j (p^k - 1) / 6) for Fp12 = Fp2[w] / (w^6 - xi), k = 1..3, j = 1..5, with c0 at
# C_FROB + 10 (k - 1) + 2 (j - 1) and c1 in the next entry. The p^k power of a w^j
# coefficient a is conj^k(a) gamma(k, j). Entries 62 and 63 are zero.
ENTRIES = [
    ("C_ZERO", 0, "mont", lambda v: 0),
    ("C_MONT_ONE", 0, "mont", lambda v: 1),
    ("C_R2", 0, "raw", lambda v: v["r2"]),
    ("C_R2_2P256", 0, "raw", lambda v: v["r2_2p256"]),
    ("C_RAW_ONE", 0, "raw", lambda v: 1),
    ("C_B_G1", 0, "mont", lambda v: B_G1),
    ("C_B3_G1", 0, "mont", lambda v: 3 * B_G1),
    ("C_B_G2", 0, "mont", lambda v: B_G2[0]),
    ("C_B_G2", 1, "mont", lambda v: B_G2[1]),
    ("C_B3_G2", 0, "mont", lambda v: 3 * B_G2[0]),
    ("C_B3_G2", 1, "mont", lambda v: 3 * B_G2[1]),
    ("C_PSI_X", 0, "mont", lambda v: v["psi_x"][0]),
    ("C_PSI_X", 1, "mont", lambda v: v["psi_x"][1]),
    ("C_PSI_Y", 0, "mont", lambda v: v["psi_y"][0]),
    ("C_PSI_Y", 1, "mont", lambda v: v["psi_y"][1]),
    ("C_PSI2_X", 0, "mont", lambda v: v["psi2_x"]),
    ("C_PSI2_Y", 0, "mont", lambda v: v["psi2_y"]),
    ("C_BETA", 0, "mont", lambda v: v["beta"]),
    ("C_G1_X", 0, "mont", lambda v: G1_X),
    ("C_G1_Y", 0, "mont", lambda v: G1_Y),
] + [
    ("C_FROB", 2 * n + half, "mont", lambda v, n=n, half=half: v["frob"][n][half])
    for n in range(15)
    for half in (0, 1)
]


def package_param(name):
    found = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+);", PKG_FILE.read_text())
    if not found:
        sys.exit(f"{name} is not a parameter of the package")
    return int(found.group(1))


def package_indices():
    pattern = re.compile(r"localparam\s+logic\s+\[CONST_W-1:0\]\s+(C_\w+)\s*=\s*\d+'d(\d+);")
    return {m.group(1): int(m.group(2)) for m in pattern.finditer(PKG_FILE.read_text())}


def build_table():
    values = derive()
    indices = package_indices()
    if package_param("CONST_LOADED_BASE") != FIXED_ENTRIES:
        sys.exit(f"the package's fixed part is not {FIXED_ENTRIES} entries")
    table = {}
    for name, offset, form, value_of in ENTRIES:
        if name not in indices:
            sys.exit(f"{name} is not an index of the package")
        index = indices[name] + offset
        if index >= FIXED_ENTRIES or index in table:
            sys.exit(f"{name}+{offset}: index {index} is out of range or taken twice")
        value = value_of(values) % P
        stored = mont(value) if form == "mont" else value
        require(stored < P, "entry below p")
        table[index] = (name, offset, form, stored)

    package_text = PKG_FILE.read_text()
    for name, value in (("P", P), ("MONT_ONE", R % P), ("MONT_R2", R * R % P)):
        found = re.search(rf"localparam fp_t {name} = 384'h([0-9a-f]+);", package_text)
        if not found or int(found.group(1), 16) != value:
            sys.exit(f"package {name} differs from the derived value")
    return table


# OUTPUT
def render_sv(table):
    index_w = package_param("CONST_W")
    lines = [
        "// Fixed constant ROM, generated by rtl/orf/gen_const_rom.py (do not edit).",
        "module hbv_const_rom",
        "  import hbv_pkg::*;",
        "(",
        "    input  logic [CONST_W-1:0] index_i,",
        "    output fp_t                data_o",
        ");",
        "",
        "  always_comb begin",
        "    case (index_i)",
    ]
    for index in sorted(table):
        name, offset, form, stored = table[index]
        if stored == 0:
            continue
        label = name if offset == 0 else f"{name} + {index_w}'d{offset}"
        lines.append(f"      {label}:")
        lines.append(f"      data_o = {FP_W}'h{stored:096x};  // {form}")
    lines += [
        "      default: data_o = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_memh(table):
    return "".join(f"{table[i][3] if i in table else 0:096x}\n" for i in range(FIXED_ENTRIES))


def render_list(table):
    rows = []
    for index in range(FIXED_ENTRIES):
        if index in table:
            name, offset, form, stored = table[index]
            label = name if offset == 0 else f"{name}+{offset}"
        else:
            label, form, stored = "-", "unused", 0
        rows.append(f"{index:3d} {label:<12} {form:<6} {stored:096x}")
    return "\n".join(rows) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write the operand store's fixed constant ROM.")
    parser.add_argument("--out", type=pathlib.Path, default=ROM_FILE, help="SystemVerilog ROM file")
    parser.add_argument("--list", action="store_true", help="print index, name, form and value")
    parser.add_argument("--memh", type=pathlib.Path, help="also write the 64 entries for $readmemh")
    parser.add_argument("--check", action="store_true", help="derive and check only")
    args = parser.parse_args()

    table = build_table()
    if args.list:
        sys.stdout.write(render_list(table))
        return
    if args.memh:
        args.memh.write_text(render_memh(table))
    if not args.check:
        args.out.write_text(render_sv(table))


if __name__ == "__main__":
    main()
