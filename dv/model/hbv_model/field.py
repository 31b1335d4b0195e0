P = 0x1A0111EA397FE69A4B1BA7B6434BACD764774B84F38512BF6730D2A0F6B0F6241EABFFFEB153FFFFB9FEFFFFFFFFAAAB
R_ORDER = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001
X_PARAM = -0xD201000000010000
MONT_R = 1 << 384
HALF_P = (P - 1) // 2

# FP

def fp_inv(a):
    if a % P == 0:
        raise ZeroDivisionError("inverse of zero in Fp")
    return pow(a, -1, P)


def fp_is_square(a):
    a %= P
    return a == 0 or pow(a, (P - 1) // 2, P) == 1


def fp_sqrt(a):
    """Square root of a, or None when a is not a square."""
    a %= P
    root = pow(a, (P + 1) // 4, P)
    return root if root * root % P == a else None


def fp_sgn0(a):
    return a & 1


def to_mont(a):
    return a * MONT_R % P


def from_mont(a):
    return a * pow(MONT_R, -1, P) % P

# FP2
# An element is a tuple (c0, c1) for c0 + c1 i, with i^2 = -1.

F2_ZERO = (0, 0)
F2_ONE = (1, 0)
XI = (1, 1)


def f2(c0, c1=0):
    return (c0 % P, c1 % P)


def f2_add(a, b):
    return ((a[0] + b[0]) % P, (a[1] + b[1]) % P)


def f2_sub(a, b):
    return ((a[0] - b[0]) % P, (a[1] - b[1]) % P)


def f2_neg(a):
    return (-a[0] % P, -a[1] % P)


def f2_mul(a, b):
    a0, a1 = a
    b0, b1 = b
    t0 = a0 * b0
    t1 = a1 * b1
    return ((t0 - t1) % P, ((a0 + a1) * (b0 + b1) - t0 - t1) % P)


def f2_sqr(a):
    a0, a1 = a
    return ((a0 + a1) * (a0 - a1) % P, 2 * a0 * a1 % P)


def f2_mul_fp(a, k):
    return (a[0] * k % P, a[1] * k % P)


def f2_mul_xi(a):
    return ((a[0] - a[1]) % P, (a[0] + a[1]) % P)


def f2_conj(a):
    return (a[0], -a[1] % P)


def f2_norm(a):
    return (a[0] * a[0] + a[1] * a[1]) % P


def f2_inv(a):
    n = f2_norm(a)
    if n == 0:
        raise ZeroDivisionError("inverse of zero in Fp2")
    t = pow(n, -1, P)
    return (a[0] * t % P, -a[1] * t % P)


def f2_div(a, b):
    return f2_mul(a, f2_inv(b))


def f2_pow(a, e):
    if e < 0:
        a = f2_inv(a)
        e = -e
    result = F2_ONE
    for bit in bin(e)[2:]:
        result = f2_sqr(result)
        if bit == "1":
            result = f2_mul(result, a)
    return result


def f2_is_zero(a):
    return a[0] == 0 and a[1] == 0


def f2_is_square(a):
    """An Fp2 element is a square exactly when its norm is a square in Fp."""
    return fp_is_square(f2_norm(a))


def f2_sqrt(a):
    """Square root of a, or None when a is not a square."""
    a0, a1 = a
    if a1 == 0:
        root = fp_sqrt(a0)
        if root is not None:
            return (root, 0)
        root = fp_sqrt(-a0 % P)
        return (0, root) if root is not None else None
    s = fp_sqrt(f2_norm(a))
    if s is None:
        return None
    half = pow(2, P - 2, P)
    x0 = fp_sqrt((a0 + s) * half % P)
    if x0 is None:
        x0 = fp_sqrt((a0 - s) * half % P)
    if x0 is None or x0 == 0:
        return None
    x1 = a1 * fp_inv(2 * x0) % P
    root = (x0, x1)
    return root if f2_sqr(root) == (a0 % P, a1 % P) else None


def f2_sgn0(a):
    sign_0 = a[0] & 1
    zero_0 = a[0] == 0
    sign_1 = a[1] & 1
    return sign_0 | (zero_0 & sign_1)


def f2_lex_largest(a):
    """Sign rule of the compressed encoding: y.c1 above (p-1)/2, or y.c1 zero and y.c0 above."""
    if a[1] != 0:
        return a[1] > HALF_P
    return a[0] > HALF_P


def f2_to_mont(a):
    return (to_mont(a[0]), to_mont(a[1]))

# FP6 (over v, v^3 = xi), used for Fp12 inversion

def f6_mul(a, b):
    a0, a1, a2 = a
    b0, b1, b2 = b
    t0 = f2_mul(a0, b0)
    t1 = f2_mul(a1, b1)
    t2 = f2_mul(a2, b2)
    c0 = f2_add(t0, f2_mul_xi(f2_add(f2_mul(a1, b2), f2_mul(a2, b1))))
    c1 = f2_add(f2_add(f2_mul(a0, b1), f2_mul(a1, b0)), f2_mul_xi(t2))
    c2 = f2_add(f2_add(f2_mul(a0, b2), f2_mul(a2, b0)), t1)
    return (c0, c1, c2)


def f6_inv(a):
    a0, a1, a2 = a
    t0 = f2_sub(f2_sqr(a0), f2_mul_xi(f2_mul(a1, a2)))
    t1 = f2_sub(f2_mul_xi(f2_sqr(a2)), f2_mul(a0, a1))
    t2 = f2_sub(f2_sqr(a1), f2_mul(a0, a2))
    denom = f2_add(f2_mul(a0, t0), f2_mul_xi(f2_add(f2_mul(a2, t1), f2_mul(a1, t2))))
    inv = f2_inv(denom)
    return (f2_mul(t0, inv), f2_mul(t1, inv), f2_mul(t2, inv))


def f6_mul_v(a):
    return (f2_mul_xi(a[2]), a[0], a[1])

# FP12 (over w, w^6 = xi)
# An element is a list of six Fp2 coefficients of 1, w, ..., w^5.

def f12_one():
    return [F2_ONE, F2_ZERO, F2_ZERO, F2_ZERO, F2_ZERO, F2_ZERO]


def f12_from_fp2(a):
    return [a, F2_ZERO, F2_ZERO, F2_ZERO, F2_ZERO, F2_ZERO]


def f12_mul(a, b):
    acc0 = [0] * 11
    acc1 = [0] * 11
    for j, (a0, a1) in enumerate(a):
        if a0 == 0 and a1 == 0:
            continue
        for k, (b0, b1) in enumerate(b):
            if b0 == 0 and b1 == 0:
                continue
            t0 = a0 * b0
            t1 = a1 * b1
            acc0[j + k] += t0 - t1
            acc1[j + k] += (a0 + a1) * (b0 + b1) - t0 - t1
    # w^(6+k) = xi w^k
    out = []
    for k in range(6):
        c0 = acc0[k]
        c1 = acc1[k]
        if k + 6 < 11:
            h0 = acc0[k + 6]
            h1 = acc1[k + 6]
            c0 += h0 - h1
            c1 += h0 + h1
        out.append((c0 % P, c1 % P))
    return out


def f12_sqr(a):
    return f12_mul(a, a)


def f12_conj(a):
    """The p^6 power, which negates the odd powers of w."""
    return [c if k % 2 == 0 else f2_neg(c) for k, c in enumerate(a)]


def f12_inv(a):
    even = (a[0], a[2], a[4])
    odd = (a[1], a[3], a[5])
    denom = f6_sub(f6_mul(even, even), f6_mul_v(f6_mul(odd, odd)))
    inv = f6_inv(denom)
    e = f6_mul(even, inv)
    o = f6_mul(odd, inv)
    return [e[0], f2_neg(o[0]), e[1], f2_neg(o[1]), e[2], f2_neg(o[2])]


def f6_sub(a, b):
    return tuple(f2_sub(x, y) for x, y in zip(a, b))


def f12_eq(a, b):
    return all(x == y for x, y in zip(a, b))


def f12_is_one(a):
    return f12_eq(a, f12_one())


_FROB_GAMMA = {}


def f12_frobenius(a, power=1):
    gamma = _FROB_GAMMA.get(power)
    if gamma is None:
        gamma = [f2_pow(XI, k * (P**power - 1) // 6) for k in range(6)]
        _FROB_GAMMA[power] = gamma
    out = []
    for k, c in enumerate(a):
        if power % 2:
            c = f2_conj(c)
        out.append(f2_mul(c, gamma[k]))
    return out


def f12_pow(a, e):
    if e < 0:
        a = f12_inv(a)
        e = -e
    result = f12_one()
    for bit in bin(e)[2:]:
        result = f12_sqr(result)
        if bit == "1":
            result = f12_mul(result, a)
    return result
