from . import field as fd
from .curve import G1, G1_GEN
from .field import P, R_ORDER, X_PARAM

ABS_X = -X_PARAM
FINAL_HARD_EXPONENT = (P**4 - P**2 + 1) // R_ORDER


def _line(slope, t_x, t_y, p_x, p_y):
    """Line through T with the given twist slope, evaluated at P and scaled by w^3.

    T = (x', y') on E2 untwists to (x'/w^2, y'/w^3). The scaling factor lies in Fp4, which
    the final exponentiation removes, and so do the vertical lines left out here.
    """
    c0 = fd.f2_sub(fd.f2_mul(slope, t_x), t_y)
    c2 = fd.f2_neg(fd.f2_mul_fp(slope, p_x))
    c3 = (p_y, 0)
    return [c0, fd.F2_ZERO, c2, c3, fd.F2_ZERO, fd.F2_ZERO]


def _double_step(t, p_point):
    t_x, t_y = t
    slope = fd.f2_div(fd.f2_mul_fp(fd.f2_sqr(t_x), 3), fd.f2_add(t_y, t_y))
    line = _line(slope, t_x, t_y, *p_point)
    x3 = fd.f2_sub(fd.f2_sqr(slope), fd.f2_add(t_x, t_x))
    y3 = fd.f2_sub(fd.f2_mul(slope, fd.f2_sub(t_x, x3)), t_y)
    return (x3, y3), line


def _add_step(t, q, p_point):
    t_x, t_y = t
    q_x, q_y = q
    slope = fd.f2_div(fd.f2_sub(q_y, t_y), fd.f2_sub(q_x, t_x))
    line = _line(slope, t_x, t_y, *p_point)
    x3 = fd.f2_sub(fd.f2_sub(fd.f2_sqr(slope), t_x), q_x)
    y3 = fd.f2_sub(fd.f2_mul(slope, fd.f2_sub(t_x, x3)), t_y)
    return (x3, y3), line


def miller_loop(pairs):
    """Shared Miller loop of f_{|x|,Q}(P) over (P in G1, Q in G2) pairs, conjugated for x < 0.

    Pairs with P or Q at infinity contribute one.
    """
    active = [(p_point, q_point) for p_point, q_point in pairs if p_point is not None and q_point is not None]
    f = fd.f12_one()
    points = [q_point for _, q_point in active]
    for bit in bin(ABS_X)[3:]:
        f = fd.f12_sqr(f)
        for k, (p_point, q_point) in enumerate(active):
            points[k], line = _double_step(points[k], p_point)
            f = fd.f12_mul(f, line)
            if bit == "1":
                points[k], line = _add_step(points[k], q_point, p_point)
                f = fd.f12_mul(f, line)
    return fd.f12_conj(f)


def final_exponentiation(f):
    f = fd.f12_mul(fd.f12_conj(f), fd.f12_inv(f))
    f = fd.f12_mul(fd.f12_frobenius(f, 2), f)
    return fd.f12_pow(f, FINAL_HARD_EXPONENT)


def pairing(p_point, q_point):
    return final_exponentiation(miller_loop([(p_point, q_point)]))


def multi_pairing_is_one(pairs):
    return fd.f12_is_one(final_exponentiation(miller_loop(pairs)))


NEG_G1 = G1.neg(G1_GEN)


def verify_pairs(key_message_points, signature):
    """prod e(pk_i, H_i) * e(-g1, sig) == 1."""
    return multi_pairing_is_one(list(key_message_points) + [(NEG_G1, signature)])
