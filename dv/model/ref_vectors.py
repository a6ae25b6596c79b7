#!/usr/bin/env python3
# Independent implementation of the interface specification's arithmetic
# (Reciprocal, Step scalars, Pass, History, Far-end energy, Pass modes) used to
# produce expected values for the SystemVerilog self-test.
import sys

M48 = (1 << 48) - 1


def sat(v, n):
    lo, hi = -(1 << (n - 1)), (1 << (n - 1)) - 1
    return lo if v < lo else hi if v > hi else v


def msb(v):
    assert v > 0
    return v.bit_length() - 1


def recip(d):
    d &= M48
    if d == 0:
        d = 1
    k = msb(d)
    m = ((d << (47 - k)) >> 32) & 0xFFFF
    i = (m >> 9) & 0x3F
    r0 = (1 << 31) // ((1 << 15) + 512 * i + 256)
    a = (1 << 32) - m * r0
    assert a >= 0
    r1 = min((r0 * a) // (1 << 31), 65535)
    b = (1 << 32) - m * r1
    assert b >= 0
    r = min((r1 * b) // (1 << 31), 65535)
    return r, k


def shift(v, j):
    return v << j if j >= 0 else v >> (-j)


def norm(v):
    j = msb(v)
    return v >> (j - 15) if j >= 15 else v << (15 - j)


def step(mu, ka, delta, eps, lg, n1, q, e_energy, err):
    mu &= 0xFFFF
    ka &= 0xFFFF
    kb = 65536 - ka
    d1 = n1 + eps
    r1, k1 = recip(d1)
    term1 = (ka * e_energy) >> (16 + lg)
    if q == 0:
        term2 = 0
    else:
        jq = msb(q)
        term2 = min(shift(((kb * norm(q)) >> 16) * r1, jq - k1 - 8), M48)
    term1 = min(term1, M48)
    p = min(term1 + term2, M48)
    d2 = min(p + delta, M48)
    r2, k2 = recip(d2)
    ua = ((((mu * ka) >> 16) * r2) >> 16)
    ub = ((((((mu * kb) >> 16) * r1) >> 16) * r2) >> 16)
    mag = abs(err)
    va, ea = ua * mag, 7 - k2 - lg
    vb, eb = ub * mag, 23 - k1 - k2
    limits = []
    if va:
        limits.append(22 - msb(va) - ea)
    if vb:
        limits.append(14 - msb(vb) - eb)
    if not limits:
        s = 63
    else:
        s = max(0, min(63, min(limits)))
    a = min(shift(va, ea + s), (1 << 23) - 1)
    b = min(shift(vb, eb + s), (1 << 15) - 1)
    sg = -1 if err < 0 else 1
    return sg * a, sg * b, s


def update(h, a, b, s, u):
    m = abs(h)
    t = b * m
    g = sat(a + (t >> 16), 24)
    v = g * u
    r = v if s == 0 else (v + (1 << (s - 1))) >> s
    return sat(h + r, 24)


class Channel:
    """One channel, written from the specification with a plain list history."""

    def __init__(self, max_taps):
        self.max_taps = max_taps
        self.coef = [0] * max_taps
        self.restart(False)

    def restart(self, wideband):
        self.L = self.max_taps if wideband else self.max_taps // 2
        self.lg = self.L.bit_length() - 1
        self.past = []  # samples since restart, newest last
        self.E = 0
        self.missing = 0
        self.far = 0
        self.pending = 1
        self.A, self.B, self.s = 0, 0, 63

    def x_at(self, l):
        # x(n-l) from the masked history
        if l < len(self.past) and l < self.L + 1:
            return self.past[-1 - l]
        return 0

    def process(self, x, d, missing, freeze, bypass, cfg):
        mu, ka, delta, eps, floor = cfg
        L = self.L
        frozen = freeze or self.missing or not self.far
        held = bypass or frozen
        if held:
            mode = 3 if self.pending else 2
        else:
            mode = 1 if self.pending else 0
        # History: x(n-L) counts only once L samples have been written before
        oldest = self.past[-L] if len(self.past) >= L else 0
        self.past.append(x)
        if len(self.past) > L + 1:
            self.past.pop(0)
        xs = [self.x_at(l) for l in range(L)] + [oldest]
        acc = 0
        pair = 0
        n1 = q = mx = 0
        for l in range(L):
            h = self.coef[l]
            if mode == 0:
                hn = update(h, self.A, self.B, self.s, xs[l + 1])
            elif mode == 2:
                hn = h
            else:
                hn = 0
            if mode in (0, 1):
                self.coef[l] = hn
            p = hn * xs[l]
            pair += p
            if l % 2 == 1:
                acc = sat(acc + pair, 48)
                pair = 0
            n1 += abs(hn)
            q += (abs(p) >> 23) * abs(xs[l])
            mx = max(mx, abs(xs[l]))
        y = sat((acc + (1 << 22)) >> 23, 16)
        e = sat(d - y, 16)
        sout = d if bypass else e
        self.E = self.E + x * x - oldest * oldest
        self.far = 1 if (self.E >> self.lg) >= floor else 0
        self.missing = 1 if missing else 0
        if mode == 1:
            self.pending = 0
        self.A, self.B, self.s = step(mu, ka, delta, eps, self.lg, n1, q, self.E, e)
        state = (self.pending | (self.far << 1) | (self.missing << 2)
                 | (mode << 3) | ((1 if bypass else 0) << 5))
        return dict(y=y, e=e, sout=sout, mode=mode, state=state,
                    power=self.E >> self.lg, l1=n1, l1reg=n1 >> 2, q=q,
                    energy=self.E, mx=mx, A=self.A, B=self.B, s=self.s)


class Lcg:
    def __init__(self, seed):
        self.v = seed

    def next(self):
        self.v = (self.v * 6364136223846793005 + 1442695040888963407) % (1 << 64)
        return self.v >> 33

    def uniform(self, lo, hi):
        return lo + self.next() % (hi - lo + 1)


def recip_vectors(rng):
    vals = [0, 1, 2, 3, 5, 7, 255, 256, 257, 65535, 65536, 65537,
            (1 << 32) - 1, 1 << 32, (1 << 35) - 1, (1 << 47), (1 << 48) - 1,
            (1 << 47) + (1 << 46), 0x10000 + 0x2000, 12345678901]
    # Mantissas whose result depends on the seed table, then one per seed entry
    vals += [32769, 32770, 34881, 35310, 36291, 42966, 48590, 65534,
             32769 << 20, 34881 << 7, 42966 << 32, 65534 << 1]
    vals += [((1 << 15) + 512 * i + 300) << (i % 33) for i in range(64)]
    while len(vals) < 112:
        bits = rng.uniform(1, 48)
        vals.append(rng.next() % (1 << bits) if bits < 31 else
                    ((rng.next() << 31) | rng.next()) % (1 << bits))
    return [(v, *recip(v)) for v in vals]


def step_vectors(rng):
    base = (0x4000, 0x8000, 0x10000, 0x2000)
    cases = [
        # mu, ka, delta, eps, lg, N, Q, E, e
        (*base, 9, 0, 0, 0, 0),
        (*base, 9, 0, 0, 0, 100),
        (*base, 9, 0, 0, 0, -32768),
        (*base, 10, 1 << 23, 123456789, 1 << 36, 1000),
        (*base, 9, 1 << 21, 0, 1 << 33, -517),
        (*base, 2, 0, 0, 0, 32767),
        (0, 0x8000, 0x10000, 0x2000, 9, 5000000, 7777777, 999999999, 321),
        (0xFFFF, 0, 0, 0, 9, 0, 0, 0, 1),
        (0xFFFF, 0xFFFF, 0, 0, 10, (1 << 34) - 1, (1 << 41) - 1, (1 << 41) - 1, -32768),
        (0xFFFF, 0, 0xFFFFFFFF, 0xFFFFFFFF, 3, (1 << 34) - 1, (1 << 41) - 1, (1 << 41) - 1, 32767),
        (0x4000, 0x8000, 0, 0, 9, 1, 1, 1, -1),
        (0x4000, 0x2000, 1, 1, 10, 8388608, 8191, 2 ** 30, 77),
    ]
    while len(cases) < 60:
        lg = rng.uniform(2, 10)
        nb = rng.uniform(0, 34)
        qb = rng.uniform(0, 41)
        eb = rng.uniform(0, 41)
        big = lambda b: ((rng.next() << 31) | rng.next()) % (1 << b) if b else 0
        cases.append((rng.uniform(0, 0xFFFF), rng.uniform(0, 0xFFFF),
                      big(rng.uniform(0, 32)), big(rng.uniform(0, 32)), lg,
                      big(nb), big(qb), big(eb), rng.uniform(-32768, 32767)))
    return [(c, step(*c)) for c in cases]


def update_vectors(rng):
    cases = [
        # h, A, B, s, u
        (0, 5, 0, 0, -3),
        (-(1 << 23), 0, 1, 0, 1),
        (-(1 << 23), 0, 32767, 0, -32768),
        (-(1 << 23), 0, -32767, 5, 32767),
        ((1 << 23) - 1, (1 << 23) - 1, 0, 0, 32767),
        (-(1 << 23), -(1 << 23) + 1, 0, 0, 32767),
        (100, 0, 0, 1, 0),
        (100, -3, 0, 1, 1),
        (100, -1, 0, 1, 1),
        (100, 1, 0, 1, 1),
        (100, 3, 0, 1, 1),
        (100, -5, 0, 2, 1),
        (-7, 8388607, 32767, 63, 32767),
        (-7, -8388607, -32767, 63, -32768),
        (12345, -8388607, -32767, 62, -32768),
        (12345, 1 << 20, -(1 << 15) + 1, 30, -32768),
        (-(1 << 23), (1 << 23) - 1, (1 << 15) - 1, 0, 1),
        (-(1 << 23), -(1 << 23) + 1, -(1 << 15) + 1, 0, 1),
        ((1 << 23) - 1, -(1 << 23) + 1, -(1 << 15) + 1, 7, -32768),
        (-3000000, 4000000, -20000, 16, -20000),
    ]
    while len(cases) < 50:
        cases.append((rng.uniform(-(1 << 23), (1 << 23) - 1),
                      rng.uniform(-(1 << 23) + 1, (1 << 23) - 1),
                      rng.uniform(-(1 << 15) + 1, (1 << 15) - 1),
                      rng.uniform(0, 63) if rng.uniform(0, 3) == 0 else rng.uniform(8, 30),
                      rng.uniform(-32768, 32767)))
    return [(c, update(*c)) for c in cases]


def trace(rng):
    """A short channel run at MAX_TAPS = 8 with every mode and event."""
    ch = Channel(8)
    default = (0x4000, 0x8000, 0x10000, 0x2000, 0x2000)
    rows = []
    hist = [0, 0, 0, 0, 0, 0, 0, 0]
    for n in range(64):
        event = 0
        cfg = default
        if n == 28 or n == 50:
            event = 1
        if n == 34:
            event = 3
        if n == 58:
            event = 2
        if n >= 44 and n < 48:
            cfg = (0xC000, 0x2000, 0x400, 0x100, 0x2000)
        if n in (54, 55):
            cfg = default[:4] + (0x7FFFFFFF,)
        if event == 1:
            ch.pending = 1
        elif event >= 2:
            ch.restart(event == 3)
        x = rng.uniform(-20000, 20000)
        if 20 <= n < 23:
            x = 0
        if n == 40:
            x = -32768
        hist = [x] + hist[:-1]
        d = sat((hist[1] * 3) // 4 - hist[2] // 3 + hist[3] // 8 + rng.uniform(-40, 40), 16)
        if n == 41:
            d = -32768
        missing = 1 if n in (12, 38) else 0
        if n == 12:
            d = 0
        freeze = 1 if n in (16, 17, 50) else 0
        bypass = 1 if n in (24, 25, 51) else 0
        res = ch.process(x, d, missing, freeze, bypass, cfg)
        rows.append((x, d, missing, freeze, bypass, event, cfg, res))
    return rows, list(ch.coef)


def accumulator_case():
    # All history -2^15, taps 0..511 at -2^23, 512..1022 at 2^23-1, 1023 at 2^23-1-896
    h = [-(1 << 23)] * 512 + [(1 << 23) - 1] * 511 + [(1 << 23) - 1 - 896]
    x = -32768
    acc = 0
    exact = 0
    for t in range(512):
        p = h[2 * t] * x + h[2 * t + 1] * x
        acc = sat(acc + p, 48)
        exact += p
    return sat((acc + (1 << 22)) >> 23, 16), sat((exact + (1 << 22)) >> 23, 16)


def lit(v):
    return str(v) if -(1 << 31) <= v < (1 << 31) else "64'd%d" % v


def row(values):
    return "      '{%s}," % ", ".join(lit(v) for v in values)


def main():
    rng = Lcg(20261220)
    out = []
    # Check the claim that 2^32 - m*r never goes negative, over every mantissa
    worst = None
    for m in range(1 << 15, 1 << 16):
        i = (m >> 9) & 0x3F
        r0 = (1 << 31) // ((1 << 15) + 512 * i + 256)
        r1 = min((r0 * ((1 << 32) - m * r0)) >> 31, 65535)
        a, b = (1 << 32) - m * r0, (1 << 32) - m * r1
        assert a >= 0 and b >= 0, m
        r = min((r1 * b) >> 31, 65535)
        err = abs(r - (1 << 31) / m) 
        worst = err if worst is None or err > worst else worst
    print("reciprocal: 2^32 - m*r >= 0 for every mantissa, worst |r - 2^31/m| = %.3f" % worst,
          file=sys.stderr)

    out.append("recip")
    for v, r, k in recip_vectors(rng):
        out.append(row((v, r, k)))
    out.append("step")
    for c, (a, b, s) in step_vectors(rng):
        out.append(row(c + (a, b, s)))
    out.append("update")
    for c, h in update_vectors(rng):
        out.append(row(c + (h,)))
    out.append("trace")
    rows, coef = trace(rng)
    for x, d, missing, freeze, bypass, event, cfg, r in rows:
        out.append(row((x, d, missing, freeze, bypass, event) + cfg + (
            r['y'], r['e'], r['sout'], r['state'], r['power'], r['l1reg'], r['q'], r['energy'],
            r['mx'], r['A'], r['B'], r['s'])))
    out.append("final coefficients " + ", ".join(str(v) for v in coef))
    sat_y, exact_y = accumulator_case()
    out.append("accumulator y saturated %d, unsaturated %d" % (sat_y, exact_y))
    print("\n".join(out))


if __name__ == "__main__":
    main()
