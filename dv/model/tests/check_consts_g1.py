import pathlib
import re

from hbv_model import consts as cs
from hbv_model import consts_g1 as cg
from hbv_model import field as fd
from hbv_model.curve import G1, G1_GEN
from hbv_model.field import P, R_ORDER

TABLE = cg.derive()


def _random_point(curve, rng):
    while True:
        x = rng.randrange(P)
        y = fd.fp_sqrt(curve.rhs(x))
        if y is not None:
            return (x, y)


def _kernel_points():
    points = []
    for x in TABLE.kernel_x:
        y = fd.fp_sqrt(TABLE.curve.rhs(x))
        points += [(x, y), (x, P - y)]
    return points


def test_isogenous_curve(rng):
    a, b = TABLE.a, TABLE.b
    assert a != 0 and b != 0
    assert (4 * a**3 + 27 * b**2) % P != 0
    # E1' has the order of E1, because isogenous curves over Fp have the same order.
    assert TABLE.curve.mul(_random_point(TABLE.curve, rng), cg.ORDER_E1) is None


def test_isogeny_maps_onto_e1(rng):
    for _ in range(8):
        point = _random_point(TABLE.curve, rng)
        image = TABLE.iso_map(point)
        assert image is not None and G1.on_curve(image)
        assert TABLE.iso_map(TABLE.curve.neg(point)) == G1.neg(image)


def test_isogeny_is_homomorphism(rng):
    for _ in range(4):
        p1 = _random_point(TABLE.curve, rng)
        p2 = _random_point(TABLE.curve, rng)
        assert TABLE.iso_map(TABLE.curve.add(p1, p2)) == G1.add(TABLE.iso_map(p1), TABLE.iso_map(p2))
        assert TABLE.iso_map(TABLE.curve.double(p1)) == G1.double(TABLE.iso_map(p1))
        k = rng.randrange(1, 1 << 64)
        assert TABLE.iso_map(TABLE.curve.mul(p1, k)) == G1.mul(TABLE.iso_map(p1), k)
        # A kernel point added to p1 does not move the image.
        for kernel_point in _kernel_points()[:2]:
            assert TABLE.iso_map(TABLE.curve.add(p1, kernel_point)) == TABLE.iso_map(p1)


def test_kernel_has_eleven_points(rng):
    xs = TABLE.kernel_x
    assert len(set(xs)) == 5
    squared = [1]
    for x in xs:
        squared = cg.poly_mul(squared, [-x, 1])
    assert cg.poly_mul(squared, squared) == TABLE.xden + [1]
    assert cg.poly_mul(cg.poly_mul(squared, squared), squared) == TABLE.yden + [1]
    points = _kernel_points()
    assert len(set(points)) == 10 and all(TABLE.curve.on_curve(point) for point in points)
    for point in points:
        assert TABLE.iso_map(point) is None
        assert TABLE.curve.mul(point, cg.ISOGENY_DEGREE) is None
        assert cg.poly_eval(TABLE.xnum, point[0]) != 0
    # The kernel is a group: closed under addition.
    group = set(points) | {None}
    for point in points:
        assert TABLE.curve.add(point, points[0]) in group


def test_polynomial_identities(rng):
    assert len(TABLE.xnum) == 12 and len(TABLE.xden) == 10
    assert len(TABLE.ynum) == 16 and len(TABLE.yden) == 15
    xnum, xden = TABLE.xnum, TABLE.xden + [1]
    ynum, yden = TABLE.ynum, TABLE.yden + [1]
    assert xnum[-1] != 0 and ynum[-1] != 0
    # The x-map has degree 11: numerator of degree 11 prime to the denominator.
    assert cg.poly_gcd(xnum, xden) == [1]
    assert cg.poly_gcd(ynum, yden) == [1]
    # (y ynum / yden)^2 = (xnum / xden)^3 + 4 with y^2 = x^3 + A'x + B', cleared of denominators.
    g = [TABLE.b, TABLE.a, 0, 1]
    xden3 = cg.poly_mul(cg.poly_mul(xden, xden), xden)
    left = cg.poly_mul(g, cg.poly_mul(cg.poly_mul(ynum, ynum), xden3))
    right = cg.poly_mul(cg.poly_add(cg.poly_mul(cg.poly_mul(xnum, xnum), xnum), cg.poly_scale(xden3, 4)),
                        cg.poly_mul(yden, yden))
    assert left == right


def test_composite_with_forward_isogeny(rng):
    forward = cg.forward_isogeny()
    assert (forward.a, forward.b) == (TABLE.a, TABLE.b)
    for _ in range(3):
        point = _random_point(G1, rng)
        there = cg.velu_map(forward, point)
        assert TABLE.curve.on_curve(there)
        assert TABLE.iso_map(there) == G1.mul(point, cg.ISOGENY_DEGREE)


def test_eleven_torsion_is_rational(rng):
    assert P % 11 == 1 and cg.ORDER_E1 % 121 == 0
    assert G1.mul(G1_GEN, cg.ORDER_E1) is None and cg.ORDER_E1 % R_ORDER == 0
    t1, t2 = cg.torsion_basis()
    assert G1.mul(t1, 11) is None and G1.mul(t2, 11) is None
    assert t2 not in cg.multiples(G1, t1, 11)
    # Twelve subgroups of order 11, each with its own kernel polynomial.
    kernels = {tuple(cg.kernel_x_values(G1, generator)) for generator in cg.subgroup_generators([t1, t2])}
    assert len(kernels) == 12


def test_z_conditions(rng):
    conditions = cg.z_conditions(TABLE.a, TABLE.b, TABLE.z)
    assert all(conditions.values()), conditions
    for _ in range(8):
        assert TABLE.curve.rhs(rng.randrange(P)) != TABLE.z
    # The root test catches a cubic with a root.
    root = rng.randrange(P)
    assert cg.has_root_in_fp([(-(root**3) - TABLE.a * root) % P, TABLE.a, 0, 1])
    for z in cg.z_candidates():
        if z == TABLE.z:
            break
        assert not all(cg.z_conditions(TABLE.a, TABLE.b, z).values())


def test_sqrt_constant(rng):
    assert TABLE.c2 * TABLE.c2 % P == -TABLE.z % P and TABLE.c2 % 2 == 0
    assert P % 4 == 3 and cg.SQRT_EXPONENT * 4 + 3 == P


def test_table_layout_and_montgomery_form(rng):
    entries = TABLE.entries()
    assert sorted(entries) == list(range(128, 185))
    raw = TABLE.entries(montgomery=False)
    assert all(fd.from_mont(entries[index]) == raw[index] for index in entries)
    assert raw[128] == TABLE.a and raw[129] == TABLE.b and raw[130] == TABLE.z and raw[131] == TABLE.c2
    assert [raw[index] for index in range(132, 144)] == TABLE.xnum
    assert [raw[index] for index in range(170, 185)] == TABLE.yden
    assert cg.G1Constants.from_entries(entries).key() == TABLE.key()

    combined = cs.loaded_entries()
    assert sorted(combined) == list(range(64, 192))
    assert all(combined[index] == value for index, value in cs.derive().entries().items())
    assert all(combined[index] == value for index, value in entries.items())
    assert all(combined[index] == 0 for index in list(range(100, 128)) + list(range(185, 192)))


def test_committed_table_file(rng):
    path = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "loaded_consts.hex"
    lines = path.read_text().splitlines()
    assert lines[0].startswith("// generated by python3 -m hbv_model.consts --hex")
    values = {int(index): int(value, 16) for index, value in (line.split() for line in lines[1:])}
    assert values == cs.loaded_entries()


def test_package_indices(rng):
    text = (pathlib.Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "hbv_pkg.sv").read_text()

    def value(name):
        return int(re.search(rf"\b{name}\s*=\s*(?:\d+'d)?(\d+)", text).group(1))

    for name in ("C_G1_SWU_A", "C_G1_SWU_B", "C_G1_SWU_Z", "C_G1_SQRT_C2", "C_G1_ISO_XNUM", "C_G1_ISO_XDEN",
                 "C_G1_ISO_YNUM", "C_G1_ISO_YDEN", "CONST_G1_FIRST", "CONST_G1_LAST"):
        assert value(name) == getattr(cg, name), name
    assert value("NUM_CONSTS") == cs.NUM_CONSTS
    assert value("CONST_G2_FIRST") == cs.CONST_G2_FIRST and value("CONST_G2_LAST") == cs.CONST_G2_LAST


def _table_faults(table, rng):
    faults = []
    if table.a == 0 or table.b == 0:
        faults.append("zero coefficient")
    if not all(cg.z_conditions(table.a, table.b, table.z).values()):
        faults.append("Z")
    if table.c2 * table.c2 % P != -table.z % P:
        faults.append("c2")
    for _ in range(2):
        image = table.iso_map(_random_point(table.curve, rng))
        if image is None or not G1.on_curve(image):
            faults.append("isogeny")
            break
    return faults


def test_checks_catch_corrupted_entries(rng):
    assert _table_faults(TABLE, rng) == []
    entries = TABLE.entries()
    for index in range(cg.CONST_G1_FIRST, cg.CONST_G1_LAST + 1):
        corrupted = dict(entries)
        corrupted[index] = fd.to_mont((fd.from_mont(entries[index]) + rng.randrange(1, P)) % P)
        table = cg.G1Constants.from_entries(corrupted)
        assert _table_faults(table, rng), f"entry {index} corrupted without notice"
