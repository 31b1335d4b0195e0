import pathlib
import re

from hbv_model import consts as cs
from hbv_model import corners as cn
from hbv_model import field as fd
from hbv_model import hash_to_curve as h2c
from hbv_model.curve import E2
from hbv_model.field import P

TABLE = cs.derive()


def _random_e2prime_point(rng):
    while True:
        x = (rng.randrange(P), rng.randrange(P))
        y = fd.f2_sqrt(TABLE.curve.rhs(x))
        if y is not None:
            return (x, y)


def test_isogenous_curve(rng):
    a, b = TABLE.a, TABLE.b
    assert not fd.f2_is_zero(a) and not fd.f2_is_zero(b)
    # j-invariant away from 0 and 1728, and a nonsingular curve
    discriminant = fd.f2_add(fd.f2_mul_fp(fd.f2_pow(a, 3), 4), fd.f2_mul_fp(fd.f2_sqr(b), 27))
    assert not fd.f2_is_zero(discriminant)


def test_isogeny_maps_onto_e2(rng):
    for _ in range(8):
        point = _random_e2prime_point(rng)
        image = TABLE.iso_map(point)
        assert E2.on_curve(image)
        assert TABLE.iso_map(TABLE.curve.neg(point)) == E2.neg(image)


def test_isogeny_is_homomorphism(rng):
    for _ in range(4):
        p1 = _random_e2prime_point(rng)
        p2 = _random_e2prime_point(rng)
        assert TABLE.iso_map(TABLE.curve.add(p1, p2)) == E2.add(TABLE.iso_map(p1), TABLE.iso_map(p2))
        assert TABLE.iso_map(TABLE.curve.double(p1)) == E2.double(TABLE.iso_map(p1))
        k = rng.randrange(1, 1 << 64)
        assert TABLE.iso_map(TABLE.curve.mul(p1, k)) == E2.mul(TABLE.iso_map(p1), k)


def test_isogeny_kernel_has_degree_three(rng):
    xk = TABLE.kernel_x
    a, b = TABLE.a, TABLE.b
    # Denominators are (x - xk)^2 and (x - xk)^3.
    assert TABLE.xden == [fd.f2_sqr(xk), fd.f2_mul_fp(xk, -2)]
    assert TABLE.yden == [fd.f2_neg(fd.f2_pow(xk, 3)), fd.f2_mul_fp(fd.f2_sqr(xk), 3), fd.f2_mul_fp(xk, -3)]
    # xk is a root of the 3-division polynomial 3x^4 + 6a x^2 + 12b x - a^2 of E2'.
    x2 = fd.f2_sqr(xk)
    psi3 = fd.f2_add(fd.f2_mul_fp(fd.f2_sqr(x2), 3), fd.f2_mul_fp(fd.f2_mul(a, x2), 6))
    psi3 = fd.f2_sub(fd.f2_add(psi3, fd.f2_mul_fp(fd.f2_mul(b, xk), 12)), fd.f2_sqr(a))
    assert fd.f2_is_zero(psi3)
    # The numerator does not share the root, so the kernel is exactly {O, (xk, +-yk)}.
    assert not fd.f2_is_zero(cs.poly_eval(TABLE.xnum, xk))
    # The kernel points are not Fp2-rational, so no output of the map is sent to infinity.
    assert not fd.f2_is_square(TABLE.curve.rhs(xk))


def test_isogeny_against_forward_map(rng):
    kernel_x, forward = cs.derive_isogenous_curve()
    assert forward.a == TABLE.a and forward.b == TABLE.b
    forward_table = cs.LoadedConstants(
        a=E2.a, b=E2.b, z=TABLE.z, xnum=forward.xnum, xden=forward.xden, ynum=forward.ynum, yden=forward.yden)
    for _ in range(4):
        point = cn.random_e2_point(rng)
        there = forward_table.iso_map(point)
        assert TABLE.curve.on_curve(there)
        assert TABLE.iso_map(there) == E2.mul(point, -3)


def test_z_conditions(rng):
    conditions = cs.z_conditions(TABLE.a, TABLE.b, TABLE.z)
    assert all(conditions.values()), conditions
    # An irreducible cubic has no root, so g(x) = Z has no solution x in Fp2.
    for _ in range(4):
        x = (rng.randrange(P), rng.randrange(P))
        assert TABLE.curve.rhs(x) != TABLE.z
    # The root test itself catches a cubic with a root.
    root = (rng.randrange(P), rng.randrange(P))
    shifted = fd.f2_neg(fd.f2_add(fd.f2_pow(root, 3), fd.f2_mul(TABLE.a, root)))
    assert cs.cubic_has_root([shifted, TABLE.a, fd.F2_ZERO])


def test_z_is_first_candidate(rng):
    for candidate in cs.z_candidates():
        z = fd.f2(*candidate)
        if z == TABLE.z:
            break
        assert not all(cs.z_conditions(TABLE.a, TABLE.b, z).values())


def test_sqrt_ratio_constants(rng):
    q = P * P
    assert (q - 1) % (1 << cs.SQRT_C1) == 0 and ((q - 1) >> cs.SQRT_C1) % 2 == 1
    assert cs.SQRT_C2 * (1 << cs.SQRT_C1) == q - 1
    assert cs.SQRT_C3 == (cs.SQRT_C2 - 1) // 2
    assert cs.SQRT_C4 == (1 << cs.SQRT_C1) - 1 and cs.SQRT_C5 == 1 << (cs.SQRT_C1 - 1)
    assert TABLE.c6 == fd.f2_pow(TABLE.z, cs.SQRT_C2)
    assert TABLE.c7 == fd.f2_pow(TABLE.z, (cs.SQRT_C2 + 1) // 2)
    for _ in range(16):
        u = (rng.randrange(P), rng.randrange(P))
        v = (rng.randrange(1, P), rng.randrange(P))
        is_square, root = h2c.sqrt_ratio(u, v, TABLE)
        ratio = fd.f2_div(u, v)
        assert is_square == fd.f2_is_square(ratio)
        target = ratio if is_square else fd.f2_mul(TABLE.z, ratio)
        assert fd.f2_sqr(root) == target
    # The generic algorithm reports zero as a non-square. The map never passes it zero,
    # because E2' has odd order and so g has no root in Fp2.
    assert h2c.sqrt_ratio(fd.F2_ZERO, fd.F2_ONE, TABLE) == (False, fd.F2_ZERO)
    assert cn.G2_ORDER % 2 == 1
    assert TABLE.curve.mul(_random_e2prime_point(rng), cn.G2_ORDER) is None


def test_table_layout_and_montgomery_form(rng):
    entries = TABLE.entries()
    assert sorted(entries) == list(range(64, 128))
    assert all(value < P for value in entries.values())
    raw = TABLE.entries(montgomery=False)
    for index in entries:
        assert fd.from_mont(entries[index]) == raw[index]
    assert raw[cs.C_SWU_A] == TABLE.a[0] and raw[cs.C_SWU_A + 1] == TABLE.a[1]
    assert raw[cs.C_SQRT_C7 + 1] == TABLE.c7[1]
    assert all(raw[index] == 0 for index in range(100, 128))
    again = cs.LoadedConstants.from_entries(entries)
    assert again.fp2_entries() == TABLE.fp2_entries()


def test_package_indices(rng):
    text = _package_text()
    for name in ("C_SWU_A", "C_SWU_B", "C_SWU_Z", "C_ISO_XNUM", "C_ISO_XDEN", "C_ISO_YNUM", "C_ISO_YDEN", "C_SQRT_C"):
        assert _package_value(text, name) == getattr(cs, name), name
    assert _package_value(text, "CONST_LOADED_BASE") == cs.CONST_LOADED_BASE


def _package_text():
    return (pathlib.Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "hbv_pkg.sv").read_text()


def _package_value(text, name):
    match = re.search(rf"\b{name}\s*=\s*(?:\d+'d)?(\d+)", text)
    return int(match.group(1))


def _table_faults(table, rng):
    """Names of the table properties that a (possibly corrupted) table breaks."""
    faults = []
    if fd.f2_is_zero(table.a) or fd.f2_is_zero(table.b):
        faults.append("zero coefficient")
    if not all(cs.z_conditions(table.a, table.b, table.z).values()):
        faults.append("Z")
    if table.c6 != fd.f2_pow(table.z, cs.SQRT_C2) or table.c7 != fd.f2_pow(table.z, (cs.SQRT_C2 + 1) // 2):
        faults.append("sqrt_ratio")
    point = _random_e2prime_point(rng) if table is TABLE else _random_point_on(table.curve, rng)
    if point is None:
        faults.append("curve")
    else:
        image = table.iso_map(point)
        if image is None or not E2.on_curve(image):
            faults.append("isogeny")
    return faults


def _random_point_on(curve, rng):
    for _ in range(64):
        x = (rng.randrange(P), rng.randrange(P))
        y = fd.f2_sqrt(curve.rhs(x))
        if y is not None:
            return (x, y)
    return None


def test_checks_catch_corrupted_entries(rng):
    assert _table_faults(TABLE, rng) == []
    entries = TABLE.entries()
    for index in range(cs.C_SWU_A, cs.C_SQRT_C7 + 2):
        corrupted = dict(entries)
        corrupted[index] = fd.to_mont((fd.from_mont(entries[index]) + rng.randrange(1, P)) % P)
        table = cs.LoadedConstants.from_entries(corrupted)
        assert _table_faults(table, rng), f"entry {index} corrupted without notice"


def test_package_field_constants(rng):
    text = _package_text()
    values = {name: int(value, 16) for name, value in re.findall(r"localparam fp_t (\w+) = 384'h([0-9a-fA-F]+);", text)}
    assert values["P"] == P
    assert values["MONT_ONE"] == fd.to_mont(1)
    assert values["MONT_R2"] == fd.MONT_R * fd.MONT_R % P
    assert values["P_NEG_INV"] == -pow(P, -1, fd.MONT_R) % fd.MONT_R
    assert values["HALF_P"] == fd.HALF_P
    fixed = {name.split()[0]: index for index, name, _ in cs.fixed_entries()}
    for name, index in re.findall(r"localparam logic \[CONST_W-1:0\] (C_\w+) = \d+'d(\d+);", text):
        if name in fixed:
            assert fixed[name] == int(index), name
        elif name + ".c0" in fixed:
            assert fixed[name + ".c0"] == int(index), name


def test_no_swu_output_in_isogeny_kernel(rng):
    # The x denominator is (x - xk)^2 with xk in Fp2, but g'(xk) is not a square, so no
    # point of E2'(Fp2) has x = xk. The map only outputs points of E2'(Fp2), so no u in Fp2
    # reaches the kernel. E2'(Fp2) has the order of E2(Fp2), which is 1 modulo 3, so it has
    # no point of order 3 at all.
    assert h2c.isogeny_kernel_x(TABLE) == [TABLE.kernel_x]
    assert fd.f2_is_zero(cs.poly_eval(TABLE.xden + [fd.F2_ONE], TABLE.kernel_x))
    assert fd.f2_is_zero(cs.poly_eval(TABLE.yden + [fd.F2_ONE], TABLE.kernel_x))
    assert not fd.f2_is_square(TABLE.curve.rhs(TABLE.kernel_x))
    assert cn.G2_ORDER % 3 == 1
    assert TABLE.curve.mul(_random_e2prime_point(rng), cn.G2_ORDER) is None
    # The u values whose x1 or x2 candidate is xk: the map takes the other candidate.
    rows = h2c.kernel_candidate_u_values(TABLE)
    assert {candidate for _, candidate in rows} == {"x1", "x2"}
    for u, _ in rows:
        trace = {}
        point = h2c.map_to_curve_sswu(u, TABLE, trace)
        assert point == h2c.map_to_curve_reference(u, TABLE)
        assert point[0] != TABLE.kernel_x and TABLE.iso_map(point) is not None
        assert trace["gx1_square"] == (dict(rows)[u] == "x2")
