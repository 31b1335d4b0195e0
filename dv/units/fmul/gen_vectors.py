#!/usr/bin/env python3

import argparse
import os
import random

P = 0x1A0111EA397FE69A4B1BA7B6434BACD764774B84F38512BF6730D2A0F6B0F6241EABFFFEB153FFFFB9FEFFFFFFFFAAAB
R = 1 << 384
R_MOD_P = R % P
R_INV = pow(R, -1, P)
HALF_P = (P - 1) // 2

MUL_IN_W = 803
MUL_EXP_W = 400
LIN_IN_W = 825
LIN_EXP_W = 414
MUL_LAT = 24
LIN_LAT = 4
NUM_REGS = 64
DENSE_CYCLES = 1000  # both lanes take a slot every cycle at first

# multiply lane operations
MUL_AB, MUL_SD, MUL_DBL, MUL_FP2_LO, MUL_FP2_HI, MUL_FP2_CROSS = range(6)

# linear lane operations
(LIN_ADD, LIN_SUB, LIN_NEG, LIN_X2, LIN_X3, LIN_X4, LIN_X8, LIN_SEL, LIN_MOV, LIN_LOAD,
 LIN_STORE, LIN_FLAG) = range(12)
LIN_SCALE = {LIN_X2: 2, LIN_X3: 3, LIN_X4: 4, LIN_X8: 8}

COND_NONE, COND_ZERO, COND_ODD, COND_HIGH, COND_EQ, COND_SIGN, COND_INF = range(7)
SPACE_REG, SPACE_PAIR, SPACE_OUT = 0, 3, 4

DIRECTED = [0, 1, 2, 3, P - 1, P - 2, HALF_P, HALF_P + 1, R_MOD_P, R_MOD_P - 1, R_MOD_P + 1,
            (R * R) % P, P - R_MOD_P, (1 << 380) - 1, 1 << 380]


def pack(fields, width):
    """Concatenate (value, width) pairs, first pair in the top bits."""
    word = 0
    total = 0
    for value, bits in fields:
        assert 0 <= value < (1 << bits), (value, bits)
        word = (word << bits) | value
        total += bits
    assert total == width, (total, width)
    return word


def write_hex(path, words, width):
    digits = (width + 3) // 4
    with open(path, "w", encoding="ascii") as handle:
        for word in words:
            handle.write(f"{word:0{digits}x}\n")


def condition_value(cond, result, a=0, b=0, side_sign=0, side_inf=0):
    if cond == COND_ZERO:
        return int(result == 0)
    if cond == COND_ODD:
        return result & 1
    if cond == COND_HIGH:
        return int(result > HALF_P)
    if cond == COND_EQ:
        return int(a == b)
    if cond == COND_SIGN:
        return side_sign
    if cond == COND_INF:
        return side_inf
    return 0


class RegisterFile:
    """Registers as the testbench sees them: a write-back is read from its own cycle on."""

    def __init__(self, rng, latency):
        self.value = [rng.randrange(P) for _ in range(NUM_REGS)]
        self.initial = list(self.value)
        self.latency = latency
        self.pending = []

    def advance(self, cycle):
        due = [w for w in self.pending if w[0] <= cycle]
        self.pending = [w for w in self.pending if w[0] > cycle]
        for _, index, data in sorted(due, key=lambda w: w[0]):
            self.value[index] = data

    def write(self, cycle, index, data):
        self.pending.append((cycle + self.latency, index, data))


class Operand:
    def __init__(self, rng, regs, directed_rate=0.2, index=None, value=None):
        self.from_reg = 0
        self.index = 0
        if value is not None:
            self.value = value
        elif index is not None:
            self.from_reg, self.index = 1, index
            self.value = regs.value[index]
        elif rng.random() < directed_rate:
            self.value = rng.choice(DIRECTED)
        elif rng.random() < 0.5:
            self.from_reg, self.index = 1, rng.randrange(16)
            self.value = regs.value[self.index]
        else:
            self.value = rng.randrange(P)


def garbage(rng):
    return Operand(rng, None, value=rng.randrange(R))


# MULTIPLY LANE
def mul_stream(rng, cycles, samples, seen):
    regs = RegisterFile(rng, MUL_LAT)
    inputs = []
    expected = []
    held = {}
    plan = []

    def slot(op, a, b, wr, dst, cond=COND_NONE):
        plan.append((op, a, b, wr, dst, cond))

    def idle():
        plan.append(None)

    while len(plan) < cycles:
        kind = rng.random()
        pair = 2 * rng.randrange(8)
        cond = rng.choice([COND_NONE, COND_NONE, COND_ZERO, COND_ODD, COND_HIGH])
        if kind < 0.05 and len(plan) > DENSE_CYCLES:
            idle()
        elif kind < 0.40:
            op = rng.choice([MUL_AB, MUL_SD, MUL_DBL])
            slot(op, Operand(rng, regs), Operand(rng, regs), int(rng.random() < 0.9),
                 rng.randrange(16), cond)
        elif kind < 0.65:
            # Fp2 multiply, written in place over its first source
            plan.append(("fp2_mul", pair, 2 * rng.randrange(8), rng.random() < 0.2, cond))
        elif kind < 0.85:
            # Fp2 square in place
            plan.append(("fp2_sqr", pair, cond))
        else:
            # Fp2 times Fp
            plan.append(("fp2_mul_fp", pair, rng.randrange(16), cond))

    cycle = 0
    for item in plan:
        if cycle >= cycles:
            break
        regs.advance(cycle)
        steps = []
        if item is None:
            steps = [None]
        elif item[0] == "fp2_mul":
            _, a_pair, b_pair, gap, cond = item
            a0 = Operand(rng, regs, index=a_pair)
            a1 = Operand(rng, regs, index=a_pair + 1)
            b0 = Operand(rng, regs, index=b_pair)
            b1 = Operand(rng, regs, index=b_pair + 1)
            steps = [(MUL_FP2_LO, a0, b0, 0, 0, COND_NONE)]
            if gap:
                steps.append(None)
            steps.append((MUL_FP2_HI, a1, b1, 1, a_pair, cond))
            steps.append((MUL_FP2_CROSS, garbage(rng), garbage(rng), 1, a_pair + 1, cond))
        elif item[0] == "fp2_sqr":
            _, a_pair, cond = item
            a0 = Operand(rng, regs, index=a_pair)
            a1 = Operand(rng, regs, index=a_pair + 1)
            steps = [(MUL_SD, a0, a1, 1, a_pair, cond), (MUL_DBL, a0, a1, 1, a_pair + 1, cond)]
        elif item[0] == "fp2_mul_fp":
            _, a_pair, b_index, cond = item
            a0 = Operand(rng, regs, index=a_pair)
            a1 = Operand(rng, regs, index=a_pair + 1)
            b = Operand(rng, regs, index=b_index)
            steps = [(MUL_AB, a0, b, 1, a_pair, cond), (MUL_AB, a1, b, 1, a_pair + 1, cond)]
        else:
            steps = [item]
        for step in steps:
            if cycle >= cycles:
                break
            regs.advance(cycle)
            if step is None:
                inputs.append(0)
                cycle += 1
                continue
            op, a, b, wr, dst, cond = step
            # Sources are read in the slot's own cycle, after write-backs of that cycle.
            if a.from_reg:
                a.value = regs.value[a.index]
            if b.from_reg:
                b.value = regs.value[b.index]
            av, bv = a.value, b.value
            if op == MUL_AB:
                t = av * bv
            elif op == MUL_SD:
                t = (av + bv) * (av - bv)
            elif op == MUL_DBL:
                t = 2 * av * bv
            elif op == MUL_FP2_LO:
                held["a0"], held["b0"] = av, bv
                t = av * bv
            elif op == MUL_FP2_HI:
                held["a1"], held["b1"] = av, bv
                t = held["a0"] * held["b0"] - av * bv
            else:
                t = ((held["a0"] + held["a1"]) * (held["b0"] + held["b1"])
                     - held["a0"] * held["b0"] - held["a1"] * held["b1"])
            result = (t * R_INV) % P
            if op in (MUL_AB, MUL_SD, MUL_DBL) and len(samples) < 200:
                samples.append((op, av, bv, result))
            flag_dst = rng.randrange(8)
            ctx = rng.randrange(16)
            inputs.append(pack([(1, 1), (op, 3), (wr, 1), (dst, 6), (cond, 3), (flag_dst, 3),
                                (ctx, 4), (a.from_reg, 1), (a.index, 6), (b.from_reg, 1),
                                (b.index, 6), (a.value if not a.from_reg else 0, 384),
                                (b.value if not b.from_reg else 0, 384)], MUL_IN_W))
            flag_value = condition_value(cond, result)
            seen.add(("op", op))
            seen.add(("cond", cond, flag_value))
            expected.append(pack([(ctx, 4), (wr, 1), (dst, 6), (int(cond != COND_NONE), 1),
                                  (flag_dst, 3), (flag_value, 1), (result, 384)], MUL_EXP_W))
            if wr:
                regs.write(cycle, dst, result)
            cycle += 1
    return regs.initial, inputs, expected


# LINEAR LANE
def lin_stream(rng, cycles, samples, seen):
    regs = RegisterFile(rng, LIN_LAT)
    inputs = []
    expected = []
    previous = 0
    cycle = 0
    while cycle < cycles:
        regs.advance(cycle)
        if rng.random() < 0.05 and cycle > DENSE_CYCLES:
            inputs.append(0)
            cycle += 1
            continue
        pair_second = rng.random() < 0.3
        op = rng.choice(range(12))
        a = Operand(rng, regs, directed_rate=0.3)
        b = Operand(rng, regs, directed_rate=0.3)
        if rng.random() < 0.1:
            b = Operand(rng, regs, value=a.value)
        if op == LIN_LOAD:
            a = Operand(rng, regs, value=rng.choice([rng.randrange(P), 0, P - 1]))
        sel, sel_b = rng.randrange(2), rng.randrange(2)
        truth = rng.randrange(16)
        side_sign, side_inf = rng.randrange(2), rng.randrange(2)
        av, bv = a.value, b.value
        if op == LIN_ADD:
            result = (av + bv) % P
        elif op == LIN_SUB:
            result = (av - bv) % P
        elif op == LIN_NEG:
            result = (-av) % P
        elif op in LIN_SCALE:
            result = (LIN_SCALE[op] * av) % P
        elif op == LIN_SEL:
            result = av if sel else bv
        else:
            result = av
        if op in (LIN_ADD, LIN_SUB, LIN_NEG) or op in LIN_SCALE:
            if len(samples) < 200:
                samples.append((op, av, bv, result))
        if op == LIN_LOAD:
            cond = rng.choice([COND_NONE, COND_SIGN, COND_INF, COND_ZERO])
        elif op == LIN_FLAG:
            cond = COND_NONE
        else:
            cond = rng.choice([COND_NONE, COND_ZERO, COND_ODD, COND_HIGH, COND_EQ])
        flag_and = int(pair_second and cond != COND_NONE)
        if op == LIN_STORE:
            dst_space = rng.choice([SPACE_PAIR, SPACE_OUT])
            dst_index = rng.randrange(1 << 12) if dst_space == SPACE_PAIR else rng.randrange(4)
        else:
            dst_space = SPACE_REG
            dst_index = rng.randrange(16)
        condition = condition_value(cond, result, av, bv, side_sign, side_inf)
        if op == LIN_FLAG:
            flag_value = (truth >> ((sel << 1) | sel_b)) & 1
            seen.add(("truth", (sel << 1) | sel_b, flag_value))
        else:
            flag_value = condition & (previous if flag_and else 1)
        seen.add(("op", op))
        seen.add(("cond", cond, condition))
        if flag_and:
            seen.add(("flag_and", previous, condition))
        previous = condition
        wr = int(op not in (LIN_STORE, LIN_FLAG))
        flag_wr = int(op == LIN_FLAG or cond != COND_NONE)
        store = int(op == LIN_STORE)
        ctx, gen, flag_dst = rng.randrange(16), rng.randrange(16), rng.randrange(8)
        inputs.append(pack([(1, 1), (op, 4), (ctx, 4), (gen, 4), (dst_space, 3),
                            (dst_index, 12), (cond, 3), (flag_dst, 3), (flag_and, 1), (sel, 1),
                            (sel_b, 1), (truth, 4), (side_sign, 1), (side_inf, 1),
                            (a.from_reg, 1), (a.index, 6), (b.from_reg, 1), (b.index, 6),
                            (0 if a.from_reg else av, 384), (0 if b.from_reg else bv, 384)],
                           LIN_IN_W))
        expected.append(pack([(ctx, 4), (gen, 4), (wr, 1), (store, 1), (dst_space, 3),
                              (dst_index, 12), (flag_wr, 1), (flag_dst, 3), (flag_value, 1),
                              (result, 384)], LIN_EXP_W))
        if wr:
            regs.write(cycle, dst_index, result)
        cycle += 1
    return regs.initial, inputs, expected


# LEGENDRE LANE
def is_residue(value):
    return value == 0 or pow(value, (P - 1) // 2, P) == 1


def legendre_values(rng, count):
    # The last pair is a value behind four times itself. Issued back to back, the two runs end in
    # the same cycle, so one engine waits for the response port.
    quarter = ((R * R) % P) >> 2
    values = [0, 1, P - 1, R_MOD_P, 4, 2, HALF_P, (R * R) % P, 4 * quarter, quarter]
    while len(values) < count:
        x = rng.randrange(1, P)
        values.append(rng.choice([x, (x * x) % P, P - (x * x) % P]))
    return values


def cross_check(mul_samples, lin_samples, symbols):
    """Recompute a sample of the expected values with an independent field implementation."""
    import galois  # pylint: disable=import-outside-toplevel

    # 2 generates the multiplicative group (arkworks' BLS12-381 base field configuration),
    # which saves galois a search that would need the factors of p - 1.
    field = galois.GF(P, verify=False, primitive_element=2)
    r_inv = field(R_MOD_P) ** -1
    checked = 0
    for op, a, b, result in mul_samples:
        fa, fb = field(a), field(b)
        if op == MUL_AB:
            value = fa * fb * r_inv
        elif op == MUL_SD:
            value = (fa + fb) * (fa - fb) * r_inv
        else:
            value = fa * fb * 2 * r_inv
        assert int(value) == result, (op, a, b)
        checked += 1
    for op, a, b, result in lin_samples:
        fa, fb = field(a), field(b)
        if op == LIN_ADD:
            value = fa + fb
        elif op == LIN_SUB:
            value = fa - fb
        elif op == LIN_NEG:
            value = -fa
        else:
            value = fa * LIN_SCALE[op]
        assert int(value) == result, (op, a, b)
        checked += 1
    for value in symbols:
        element = field(value)
        assert (value == 0 or element.is_square()) == is_residue(value), value
        checked += 1
    return checked


def check_coverage(lane, seen, ops, conds, extra=()):
    wanted = {("op", op) for op in ops}
    wanted |= {("cond", cond, value) for cond in conds for value in (0, 1)}
    wanted |= set(extra)
    missing = sorted(wanted - seen)
    if missing:
        raise SystemExit(f"{lane} lane stream misses {missing}; lengthen it or change the seed")
    return len(wanted)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mul-cycles", type=int, default=12000)
    parser.add_argument("--lin-cycles", type=int, default=12000)
    parser.add_argument("--legendre", type=int, default=256)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    mul_samples = []
    lin_samples = []
    mul_seen = set()
    lin_seen = set()
    mul_regs, mul_in, mul_exp = mul_stream(rng, args.mul_cycles, mul_samples, mul_seen)
    write_hex(os.path.join(args.out, "mul_regs.hex"), mul_regs, 384)
    write_hex(os.path.join(args.out, "mul_in.hex"), mul_in, MUL_IN_W)
    write_hex(os.path.join(args.out, "mul_exp.hex"), mul_exp, MUL_EXP_W)

    lin_regs, lin_in, lin_exp = lin_stream(rng, args.lin_cycles, lin_samples, lin_seen)
    bins = check_coverage("multiply", mul_seen, range(6), (COND_ZERO, COND_ODD, COND_HIGH))
    bins += check_coverage(
        "linear", lin_seen, range(12),
        (COND_ZERO, COND_ODD, COND_HIGH, COND_EQ, COND_SIGN, COND_INF),
        [("truth", index, value) for index in range(4) for value in (0, 1)]
        + [("flag_and", first, second) for first in (0, 1) for second in (0, 1)])
    write_hex(os.path.join(args.out, "lin_regs.hex"), lin_regs, 384)
    write_hex(os.path.join(args.out, "lin_in.hex"), lin_in, LIN_IN_W)
    write_hex(os.path.join(args.out, "lin_exp.hex"), lin_exp, LIN_EXP_W)

    values = legendre_values(rng, args.legendre)
    write_hex(os.path.join(args.out, "leg_in.hex"),
              [(int(is_residue(v)) << 384) | v for v in values], 385)

    write_hex(os.path.join(args.out, "counts.hex"),
              [len(mul_in), len(mul_exp), len(lin_in), len(lin_exp), len(values)], 32)
    checked = cross_check(mul_samples, lin_samples, values)
    print(f"vectors: {len(mul_exp)} products, {len(lin_exp)} linear slots, "
          f"{len(values)} symbols, {bins} coverage bins hit, {checked} galois cross-checks")


if __name__ == "__main__":
    main()
