#!/usr/bin/env python3
import re
import sys
from collections import Counter
from fractions import Fraction
from math import isqrt

SINGLE, DOUBLE = 0, 1
FIELDS = {SINGLE: (8, 23), DOUBLE: (11, 52)}
CANONICAL_NAN = {SINGLE: 0x7FC00000, DOUBLE: 0x7FF8000000000000}
RNE, RTZ, RDN, RUP, RMM, DYN = 0, 1, 2, 3, 4, 7
MASK64 = (1 << 64) - 1
NAN_BOX = 0xFFFFFFFF00000000
SQRT_BITS = 1200

RETIRE = re.compile(r'core +\d+: \d 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$')
WRITE = re.compile(r' ([xf])(\d+) +0x([0-9a-f]+)| c(\d+)_\w+ 0x([0-9a-f]+)| mem 0x[0-9a-f]+( 0x[0-9a-f]+)?')


def unpack(bits, fmt):
    exp_bits, man_bits = FIELDS[fmt]
    sign = bits >> (exp_bits + man_bits) & 1
    exponent = bits >> man_bits & ((1 << exp_bits) - 1)
    mantissa = bits & ((1 << man_bits) - 1)
    if exponent == (1 << exp_bits) - 1:
        return ('nan' if mantissa else 'inf', sign, None)
    bias = (1 << (exp_bits - 1)) - 1
    magnitude = Fraction(mantissa | (1 << man_bits if exponent else 0)) * \
        Fraction(2) ** (max(exponent, 1) - bias - man_bits)
    return ('num', sign, magnitude)


def pack(value, fmt, rm, sticky=False):
    kind, sign, magnitude = value
    exp_bits, man_bits = FIELDS[fmt]
    top = exp_bits + man_bits
    if kind == 'nan':
        return CANONICAL_NAN[fmt]
    if kind == 'inf':
        return sign << top | ((1 << exp_bits) - 1) << man_bits
    if magnitude == 0:
        return sign << top
    bias = (1 << (exp_bits - 1)) - 1
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while Fraction(2) ** exponent > magnitude:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    exponent = max(exponent, 1 - bias)
    scaled = magnitude / Fraction(2) ** (exponent - man_bits)
    whole, remainder = divmod(scaled.numerator, scaled.denominator)
    half = 2 * remainder - scaled.denominator
    inexact = remainder != 0 or sticky
    up = {RNE: half > 0 or (half == 0 and (sticky or whole & 1)), RTZ: False,
          RDN: inexact and sign, RUP: inexact and not sign, RMM: half >= 0}[rm]
    whole += up
    if whole >> (man_bits + 1):
        whole >>= 1
        exponent += 1
    if exponent > bias:
        to_max = rm == RTZ or (rm == RDN and not sign) or (rm == RUP and sign)
        return sign << top | (((1 << top) - 1 - (1 << man_bits)) if to_max else ((1 << exp_bits) - 1) << man_bits)
    biased = exponent + bias if whole >> man_bits else 0
    return sign << top | biased << man_bits | (whole & ((1 << man_bits) - 1))


def signed(value):
    return -value[2] if value[1] else value[2]


def number(fraction):
    return ('num', int(fraction < 0), abs(fraction))


def add(a, b, rm):
    if 'nan' in (a[0], b[0]):
        return ('nan', 0, None)
    if a[0] == 'inf' and b[0] == 'inf':
        return a if a[1] == b[1] else ('nan', 0, None)
    if 'inf' in (a[0], b[0]):
        return a if a[0] == 'inf' else b
    total = signed(a) + signed(b)
    if total == 0:
        both_zero_same = a[2] == 0 and b[2] == 0 and a[1] == b[1]
        return ('num', a[1] if both_zero_same else int(rm == RDN), Fraction(0))
    return number(total)


def multiply(a, b):
    sign = a[1] ^ b[1]
    if 'nan' in (a[0], b[0]):
        return ('nan', 0, None)
    if 'inf' in (a[0], b[0]):
        zero = (a[0] == 'num' and a[2] == 0) or (b[0] == 'num' and b[2] == 0)
        return ('nan', 0, None) if zero else ('inf', sign, None)
    return ('num', sign, a[2] * b[2])


def divide(a, b):
    sign = a[1] ^ b[1]
    if 'nan' in (a[0], b[0]) or (a[0] == b[0] == 'inf') or (a[0] == b[0] == 'num' and a[2] == b[2] == 0):
        return ('nan', 0, None)
    if a[0] == 'inf' or (b[0] == 'num' and b[2] == 0):
        return ('inf', sign, None)
    if b[0] == 'inf':
        return ('num', sign, Fraction(0))
    return ('num', sign, a[2] / b[2])


def square_root(a, fmt, rm):
    if a[0] == 'nan' or (a[1] and not (a[0] == 'num' and a[2] == 0)):
        return CANONICAL_NAN[fmt]
    if a[0] == 'inf' or a[2] == 0:
        return pack(a, fmt, rm)
    scaled = a[2].numerator * 4 ** SQRT_BITS
    root = isqrt(scaled // a[2].denominator)
    exact = root * root * a[2].denominator == scaled
    return pack(('num', 0, Fraction(root, 2 ** SQRT_BITS)), fmt, rm, sticky=not exact)


def to_integer(a, rm, width, is_signed):
    low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if is_signed else (0, (1 << width) - 1)
    if a[0] == 'nan':
        result = high
    elif a[0] == 'inf':
        result = low if a[1] else high
    else:
        value = signed(a)
        floor = value.numerator // value.denominator
        fraction = value - floor
        up = {RNE: fraction > Fraction(1, 2) or (fraction == Fraction(1, 2) and floor & 1),
              RTZ: fraction != 0 and value < 0, RDN: False, RUP: fraction != 0,
              RMM: fraction > Fraction(1, 2) or (fraction == Fraction(1, 2) and value > 0)}[rm]
        result = min(max(floor + up, low), high)
    if width == 32:
        result = (result & 0xFFFFFFFF) - ((result & 0x80000000) << 1)
    return result & MASK64


def classify(bits, fmt):
    kind, sign, magnitude = unpack(bits, fmt)
    if kind == 'nan':
        quiet = bits >> (FIELDS[fmt][1] - 1) & 1
        return 1 << (9 if quiet else 8)
    if kind == 'inf':
        return 1 << (0 if sign else 7)
    if magnitude == 0:
        return 1 << (3 if sign else 4)
    subnormal = bits >> FIELDS[fmt][1] & ((1 << FIELDS[fmt][0]) - 1) == 0
    return 1 << ((2 if subnormal else 1) if sign else (5 if subnormal else 6))


def read(bits, fmt):
    if fmt == SINGLE:
        return bits & 0xFFFFFFFF if bits >> 32 == 0xFFFFFFFF else CANONICAL_NAN[SINGLE]
    return bits


def write(bits, fmt):
    return NAN_BOX | bits if fmt == SINGLE else bits


def integer_source(bits, selector):
    width = 32 if selector < 2 else 64
    value = bits & ((1 << width) - 1)
    if selector in (0, 2) and value >> (width - 1):
        value -= 1 << width
    return value


def expect(insn, xregs, fregs, frm):
    opcode, rd = insn & 0x7F, (insn >> 7) & 31
    rs1, rs2, rs3 = (insn >> 15) & 31, (insn >> 20) & 31, insn >> 27
    rm = (insn >> 12) & 7
    rounding = frm if rm == DYN else rm
    fmt = (insn >> 25) & 3
    if opcode in (0x43, 0x47, 0x4B, 0x4F):
        a, b, c = (unpack(read(fregs[r], fmt), fmt) for r in (rs1, rs2, rs3))
        product = multiply(a, b)
        if opcode in (0x4B, 0x4F) and product[0] != 'nan':
            product = (product[0], product[1] ^ 1, product[2])
        if opcode in (0x47, 0x4F) and c[0] != 'nan':
            c = (c[0], c[1] ^ 1, c[2])
        name = {0x43: 'fmadd', 0x47: 'fmsub', 0x4B: 'fnmsub', 0x4F: 'fnmadd'}[opcode]
        return name, 'f', rd, write(pack(add(product, c, rounding), fmt, rounding), fmt)
    if opcode != 0x53:
        return None
    funct5 = insn >> 27
    a_bits, b_bits = read(fregs[rs1], fmt), read(fregs[rs2], fmt)
    a, b = unpack(a_bits, fmt), unpack(b_bits, fmt)
    if funct5 in (0x00, 0x01):
        if funct5 == 0x01 and b[0] != 'nan':
            b = (b[0], b[1] ^ 1, b[2])
        return ('fadd', 'fsub')[funct5], 'f', rd, write(pack(add(a, b, rounding), fmt, rounding), fmt)
    if funct5 == 0x02:
        return 'fmul', 'f', rd, write(pack(multiply(a, b), fmt, rounding), fmt)
    if funct5 == 0x03:
        return 'fdiv', 'f', rd, write(pack(divide(a, b), fmt, rounding), fmt)
    if funct5 == 0x0B:
        return 'fsqrt', 'f', rd, write(square_root(a, fmt, rounding), fmt)
    if funct5 == 0x04:
        sign_bit = 1 << (sum(FIELDS[fmt]))
        sign = {0: b_bits, 1: ~b_bits, 2: a_bits ^ b_bits}[rm] & sign_bit
        return 'fsgnj', 'f', rd, write(a_bits & ~sign_bit | sign, fmt)
    if funct5 == 0x05:
        if a[0] == b[0] == 'nan':
            result = CANONICAL_NAN[fmt]
        elif 'nan' in (a[0], b[0]):
            result = b_bits if a[0] == 'nan' else a_bits
        else:
            a_key, b_key = (signed(a) if a[0] == 'num' else (-1) ** a[1] * 10 ** 400, -a[1]), \
                (signed(b) if b[0] == 'num' else (-1) ** b[1] * 10 ** 400, -b[1])
            result = a_bits if (a_key <= b_key) == (rm == 0) else b_bits
        return 'fminmax', 'f', rd, write(result, fmt)
    if funct5 == 0x08:
        source = rs2
        value = unpack(read(fregs[rs1], source), source)
        return 'fcvt.f.f', 'f', rd, write(pack(value, fmt, rounding), fmt)
    if funct5 == 0x14:
        if 'nan' in (a[0], b[0]):
            result = 0
        else:
            a_value = signed(a) if a[0] == 'num' else (-1) ** a[1] * 10 ** 400
            b_value = signed(b) if b[0] == 'num' else (-1) ** b[1] * 10 ** 400
            result = int({2: a_value == b_value, 1: a_value < b_value, 0: a_value <= b_value}[rm])
        return 'fcmp', 'x', rd, result
    if funct5 == 0x18:
        return 'fcvt.i.f', 'x', rd, to_integer(a, rounding, 32 if rs2 < 2 else 64, rs2 in (0, 2))
    if funct5 == 0x1A:
        value = integer_source(xregs[rs1], rs2)
        result = pack(number(Fraction(value)), fmt, rounding)
        return 'fcvt.f.i', 'f', rd, write(result, fmt)
    if funct5 == 0x1C and rm == 1:
        return 'fclass', 'x', rd, classify(a_bits, fmt)
    if funct5 == 0x1C:
        raw = fregs[rs1]
        if fmt == SINGLE:
            raw = (raw & 0xFFFFFFFF) - ((raw & 0x80000000) << 1)
        return 'fmv.x.f', 'x', rd, raw & MASK64
    if funct5 == 0x1E:
        return 'fmv.f.x', 'f', rd, write(xregs[rs1] & (0xFFFFFFFF if fmt == SINGLE else MASK64), fmt)
    return None


def check(path, passed, failed):
    xregs, fregs, frm = [0] * 32, [0] * 32, 0
    for number_, line in enumerate(open(path), 1):
        match = RETIRE.match(line)
        if not match:
            continue
        insn = int(match.group(2), 16)
        writes = {}
        for token in WRITE.finditer(match.group(3)):
            if token.group(1):
                writes[token.group(1), int(token.group(2))] = int(token.group(3), 16)
            elif token.group(4):
                writes['c', int(token.group(4))] = int(token.group(5), 16)
        if insn & 3 == 3:
            expected = expect(insn, xregs, fregs, frm)
            if insn & 0x707F == 0x2007:
                expected = ('flw nan-box', 'f', (insn >> 7) & 31,
                            NAN_BOX | (writes.get(('f', (insn >> 7) & 31), 0) & 0xFFFFFFFF))
            if expected:
                name, kind, rd, value = expected
                got = writes.get((kind, rd))
                if kind == 'x' and rd == 0:
                    got = value = None
                if got == value:
                    passed[name] += 1
                else:
                    failed[name] += 1
                    shown = 'none' if got is None else f'0x{got:016x}'
                    print(f'{path}:{number_}: {name} 0x{insn:08x} expected 0x{value:016x} got {shown}')
        for (kind, index), value in writes.items():
            if kind == 'x':
                xregs[index] = value
            elif kind == 'f':
                fregs[index] = value
            elif index == 2:
                frm = value & 7
            elif index == 3:
                frm = value >> 5 & 7


def main():
    passed, failed = Counter(), Counter()
    for path in sys.argv[1:]:
        check(path, passed, failed)
    for name in sorted(passed | failed):
        print(f'  {name:12} {passed[name]:5} passed {failed[name]:3} failed')
    print(f'check_fp: {sum(passed.values())} passed, {sum(failed.values())} failed')
    sys.exit(1 if failed or not passed else 0)


if __name__ == '__main__':
    main()
