#!/usr/bin/env python3
# Independent implementation of the interface specification's arithmetic
# (Reciprocal, Step scalars, Pass, History, Far-end energy, Pass modes, Tail
# order, Double-talk detector, Tone disabler, and the canceller crossfade of the
# nonlinear processor with the processor itself off) used to produce expected
# values for the SystemVerilog self-test.
import math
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


LOG2_TABLE = [round(1024 * math.log2(1 + (2 * i + 1) / 128)) for i in range(64)]
DET_DEFAULT = dict(geigel=0x00C84000, ncc=0x0696C000, detect=0x01900600,
                   boost=0x06408000, diverge=0x0320FA00, fine=0x04001800, rise=0x00000080)
TONE_DEFAULT = dict(coef=0x56E3F5F5, block=0x0000A050, level=0x40001FE1,
                    timing=0x00322805, rot_nb=0x00007FFF, rot_wb=0x00007FFF,
                    release=0x00000019, sine=0x5DFE7F9B)


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def lg(v):
    v = max(v, 1)
    j = msb(v)
    return 1024 * j + LOG2_TABLE[(norm(v) >> 9) & 0x3F]


def db(u, v):
    return sat(((lg(u) - lg(v)) * 49321 + (1 << 15)) >> 16, 16)


def ncc(pyd, pd, py, t2):
    a = abs(pyd)
    if a == 0:
        return 1
    if pd == 0 or py == 0:
        return 0
    ma, md, my = norm(a), norm(pd), norm(py)
    lhs = ma * ma
    rhs = t2 * md * my
    k = 16 + 2 * msb(a) - msb(pd) - msb(py)
    return int(lhs << k <= rhs) if k >= 0 else int(lhs <= rhs << -k)


def leak(p, v, sh):
    return p - (p >> sh) + v


class Dtd:
    """Double-talk detector of one channel, context and flags."""

    def __init__(self):
        self.Pd = self.Py = self.Pyd = self.Px = self.Pds = self.Pes = 0
        self.hang = self.settle = self.epc_run = self.div_run = self.boost = 0
        self.peak = -(1 << 15)
        self.level = -(1 << 15)
        self.flat = 0
        self.dt = 0
        self.fine = 0
        self.unsettled = 0

    def record(self, x, d, y, e, M, mode, far, missing, reg):
        epc = div = 0
        if not missing:
            theta, hangover = reg['geigel'] & 0xFFFF, reg['geigel'] >> 16
            t2, smooth, track = reg['ncc'] & 0xFFFF, (reg['ncc'] >> 16) & 15, (reg['ncc'] >> 20) & 15
            trained = (self.peak >= ((reg['ncc'] >> 24) & 0xFF) * 256 and mode != 1
                       and mode != 3)
            drop, hold = reg['detect'] & 0xFFFF, reg['detect'] >> 16
            limit, dtime = s16(reg['diverge']), reg['diverge'] >> 16
            rise, ftime = reg['rise'] & 0xFFFF, reg['fine'] >> 16
            self.Pd = leak(self.Pd, d * d, smooth)
            self.Py = leak(self.Py, y * y, smooth)
            self.Pyd = leak(self.Pyd, y * d, smooth)
            hit = (abs(d) << 15) >= theta * M
            if not far:
                self.hang, self.dt = 0, 0
            elif hit and trained and ncc(self.Pyd, self.Pd, self.Py, t2):
                self.hang, self.dt = hangover, 1
            elif self.hang > 0:
                self.hang, self.dt = self.hang - 1, 1
            else:
                self.dt = 0
            if self.boost > 0:
                self.boost -= 1
            if mode == 1:
                self.Pes, self.peak, self.epc_run, self.div_run = self.Pds, -(1 << 15), 0, 0
                self.settle, self.level, self.flat = 0, -(1 << 15), 0
            if self.dt:
                self.epc_run = self.div_run = 0
            if far and not self.dt and mode == 0:
                self.Px = leak(self.Px, x * x, track)
                self.Pds = leak(self.Pds, d * d, track)
                self.Pes = leak(self.Pes, e * e, track)
                erle = db(self.Pds, self.Pes)
                self.settle = min(self.settle + 1, 65535)
                if self.settle >= 1 << track:
                    self.peak = max(self.peak, erle)
                elif erle > self.peak:
                    self.unsettled += 1
                if erle - self.level > rise:
                    self.level, self.flat = erle, 0
                else:
                    self.flat = min(self.flat + 1, 65535)
                self.epc_run = min(self.epc_run + 1, 65535) if self.peak - erle > drop else 0
                self.div_run = min(self.div_run + 1, 65535) if erle < limit else 0
                epc = int(self.epc_run > 0 and self.epc_run >= hold)
                div = int(self.div_run > 0 and self.div_run >= dtime)
                if epc:
                    self.boost, self.peak, self.epc_run = reg['boost'] >> 16, erle, 0
                    self.level, self.flat = erle, 0
                if div:
                    self.peak, self.epc_run, self.div_run = -(1 << 15), 0, 0
                    self.level, self.flat = -(1 << 15), 0
            self.fine = int(self.settle >= 1 << track and self.flat >= ftime)
        return dict(dt=self.dt, epc=epc, div=div, erl=db(self.Px, self.Pds),
                    erle=db(self.Pds, self.Pes))


def goertzel_end(s1, s2, E, c, q, N, ABS, REL):
    """Block end of one path: G, the phasor and the level tests."""
    G = (1 << 14) * (s1 * s1 + s2 * s2) - c * s1 * s2
    assert 0 <= G < (1 << 63)
    re = s1 * (1 << 15) - c * s2
    im = q * s2
    k = max(0, max(abs(re), abs(im)).bit_length() - 15)
    zr, zi = re >> k, im >> k
    assert -(1 << 15) <= zr < (1 << 15) and -(1 << 15) <= zi < (1 << 15)
    strong = G >= (ABS * N * N) << 17
    rel = 8 * G >= REL * N * E
    qualify = strong and rel
    signal = qualify or E >= (ABS * N) << 4
    return dict(G=G, re=re, im=im, zr=zr, zi=zi, strong=int(strong), rel=int(rel),
                qualify=int(qualify), signal=int(signal))


def flip_test(zr, zi, pr, pi, rc, rs):
    wr = pr * rc - pi * rs
    wi = pr * rs + pi * rc
    return int(zr * wr + zi * wi < 0)


def rot2(rc, rs):
    return (sat((rc * rc - rs * rs + (1 << 14)) >> 15, 16),
            sat((2 * rc * rs + (1 << 14)) >> 15, 16))


class TonePath:
    def __init__(self):
        self.s1 = self.s2 = self.E = 0
        self.run = self.weak = self.since = 0
        self.zp = (0, 0)


class Tone:
    """Tone disabler of one channel, both paths."""

    def __init__(self):
        self.paths = [TonePath(), TonePath()]
        self.count = self.quiet = 0
        self.answer = self.reversal = 0

    def record(self, x, d, wideband, reg):
        half = 16 if wideband else 0
        c = s16(reg['coef'] >> half)
        q = (reg['sine'] >> half) & 0xFFFF
        N = max((reg['block'] >> (8 if wideband else 0)) & 0xFF, 2)
        ABS, REL = reg['level'] & 0xFFFF, reg['level'] >> 16
        min_blocks = max(reg['timing'] & 0xFF, 1)
        rev_min, rev_max = (reg['timing'] >> 8) & 0xFF, (reg['timing'] >> 16) & 0xFF
        rot = reg['rot_wb'] if wideband else reg['rot_nb']
        rc, rs = s16(rot), s16(rot >> 16)
        release = max(reg['release'] & 0xFFFF, 1)
        for p, u in zip(self.paths, (x, d)):
            s0 = sat(u + ((c * p.s1 + (1 << 13)) >> 14) - p.s2, 24)
            p.s2, p.s1 = p.s1, s0
            p.E += u * u
        self.count = (self.count + 1) & 0xFF
        out = dict(end=0, answer_rise=0, reversal_rise=0, blocks=[], inputs=[])
        if self.count >= N:
            self.count = 0
            out['end'] = 1
            detected, reversed_, signal = [], [], []
            for p in self.paths:
                out['inputs'].append((p.s1, p.s2, p.E, c, q, N, ABS, REL))
                b = goertzel_end(p.s1, p.s2, p.E, c, q, N, ABS, REL)
                out['blocks'].append(b)
                p.s1 = p.s2 = p.E = 0
                flip = valid = 0
                if b['qualify'] and p.run == 0:
                    p.run, p.since = 1, 0
                elif b['qualify']:
                    r = rot2(rc, rs) if p.weak else (rc, rs)
                    flip = flip_test(b['zr'], b['zi'], p.zp[0], p.zp[1], *r)
                    p.run = min(p.run + 1, 255)
                    p.since = min(p.since + 1, 255)
                    if flip:
                        valid = int(rev_min <= p.since <= rev_max)
                        p.since = 0
                elif p.run > 0 and not p.weak:
                    p.weak, p.since = 1, min(p.since + 1, 255)
                else:
                    p.run = p.weak = p.since = 0
                if b['qualify']:
                    p.weak, p.zp = 0, (b['zr'], b['zi'])
                det = int(p.run >= min_blocks)
                detected.append(det)
                reversed_.append(int(flip and valid and det))
                signal.append(b['signal'])
            old = (self.answer, self.reversal)
            self.answer = int(self.answer or any(detected))
            self.reversal = int(self.reversal or any(reversed_))
            self.quiet = 0 if any(signal) else min(self.quiet + 1, 65535)
            if (self.answer or self.reversal) and self.quiet >= release:
                self.answer = self.reversal = self.quiet = 0
            out['answer_rise'] = int(self.answer and not old[0])
            out['reversal_rise'] = int(self.reversal and not old[1])
        return out


class Channel:
    """One channel, written from the specification with a plain list history."""

    def __init__(self, max_taps):
        self.max_taps = max_taps
        self.coef = [0] * max_taps
        self.restart(False)

    def restart(self, wideband):
        self.wideband = wideband
        self.dtd = Dtd()
        self.tone = Tone()
        self.L = self.max_taps if wideband else self.max_taps // 2
        self.lg = self.L.bit_length() - 1
        self.past = []  # samples since restart, newest last
        self.E = 0
        self.missing = 0
        self.far = 0
        self.pending = 1
        self.A, self.B, self.s = 0, 0, 63
        self.v = None  # canceller weight, set by the first record

    def x_at(self, l):
        # x(n-l) from the masked history
        if l < len(self.past) and l < self.L + 1:
            return self.past[-1 - l]
        return 0

    def process(self, x, d, missing, freeze, bypass, cfg, det=None, tone=None, tone_on=0):
        mu, ka, delta, eps, floor = cfg
        det = det or DET_DEFAULT
        tone = tone or TONE_DEFAULT
        L = self.L
        disabled = int(bool(bypass or (tone_on and self.tone.reversal)))
        frozen = freeze or self.missing or not self.far or self.dtd.dt
        held = disabled or frozen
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
            q += (abs(p) * abs(xs[l])) >> 23
            mx = max(mx, abs(xs[l]))
        y = sat((acc + (1 << 22)) >> 23, 16)
        e = sat(d - y, 16)
        # Canceller crossfade with the reset FADE; the processor is off, so w = 65536
        target = 0 if disabled else 65536
        if self.v is None:
            self.v = target
        fade = 0x0400
        self.v = min(self.v + fade, target) if self.v < target else max(self.v - fade, target)
        sout = (self.v * e + (65536 - self.v) * d + (1 << 15)) >> 16
        self.E = self.E + x * x - oldest * oldest
        self.far = 1 if (self.E >> self.lg) >= floor else 0
        self.missing = 1 if missing else 0
        if mode == 1:
            self.pending = 0
        # Tail order: detector, tone, then the step with the flag from before
        boosted = self.dtd.boost > 0
        fine = self.dtd.fine
        dr = self.dtd.record(x, d, y, e, mx, mode, self.far, missing, det)
        if dr['div']:
            self.pending = 1
        if tone_on:
            tr = self.tone.record(x, d, self.wideband, tone)
        else:
            self.tone = Tone()
            tr = dict(end=0, answer_rise=0, reversal_rise=0, blocks=[], inputs=[])
        if boosted:
            mu_eff = max(mu & 0xFFFF, det['boost'] & 0xFFFF)
        elif fine:
            mu_eff = min(mu & 0xFFFF, det['fine'] & 0xFFFF)
        else:
            mu_eff = mu
        self.A, self.B, self.s = step(mu_eff, ka, delta, eps, self.lg, n1, q, self.E, e)
        state = (self.pending | (self.far << 1) | (self.missing << 2)
                 | (mode << 3) | (disabled << 5) | (dr['dt'] << 6)
                 | (int(self.dtd.boost > 0) << 7) | (self.dtd.fine << 10))
        return dict(y=y, e=e, sout=sout, mode=mode, state=state,
                    power=self.E >> self.lg, l1=n1, l1reg=n1 >> 2, q=q,
                    energy=self.E, mx=mx, A=self.A, B=self.B, s=self.s,
                    erl=dr['erl'], erle=dr['erle'], epc=dr['epc'], div=dr['div'],
                    tone=(self.tone.reversal << 1) | self.tone.answer, tone_end=tr['end'],
                    answer_rise=tr['answer_rise'], reversal_rise=tr['reversal_rise'],
                    inputs=tr['inputs'],
                    z=[v for b in tr['blocks'] for v in (b['zr'], b['zi'])] or [0, 0, 0, 0])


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
        # A Geigel threshold near 2 keeps the detector out of this run
        res = ch.process(x, d, missing, freeze, bypass, cfg, det=dict(DET_DEFAULT, geigel=0xFFFF))
        rows.append((x, d, missing, freeze, bypass, event, cfg, res))
    return rows, list(ch.coef)


def lg_vectors(rng):
    vals = [0, 1, 2, 3, 255, 256, 32767, 32768, 32769, 33279, 33280, 65535, 65536,
            (1 << 45) - 1, 1 << 45, (1 << 46) - 1, 12345678901]
    vals += [((1 << 15) + 512 * i + (0 if i % 2 else 511)) << (i % 31) for i in range(64)]
    while len(vals) < 100:
        vals.append(((rng.next() << 31) | rng.next()) % (1 << rng.uniform(1, 46)))
    return [(v, lg(v)) for v in vals]


def db_vectors(rng):
    pairs = [(0, 0), (1, 0), (0, 1), ((1 << 46) - 1, 0), (0, (1 << 46) - 1),
             ((1 << 46) - 1, 1), (1000, 1000), (1000, 999), (2, 1), (1, 2),
             (10 ** 6, 10 ** 3), (10 ** 3, 10 ** 6), (3 << 40, 3 << 20)]
    while len(pairs) < 60:
        big = lambda: ((rng.next() << 31) | rng.next()) % (1 << rng.uniform(0, 46))
        pairs.append((big(), big()))
    return [(u, v, db(u, v)) for u, v in pairs]


def ncc_vectors(rng):
    cases = [(0, 0, 0, 0xC000), (0, 5, 7, 0), (5, 0, 7, 0xC000), (5, 7, 0, 0xC000),
             (-5, 7, 9, 0xFFFF), (1 << 45, 1 << 45, 1 << 45, 0xFFFF),
             (-(1 << 46) + 1, (1 << 46) - 1, (1 << 46) - 1, 0xFFFF),
             (1 << 45, 1, 1, 0xFFFF), (1, (1 << 45), (1 << 45), 1),
             (1, (1 << 45), (1 << 45), 0), (3, 4, 4, 0x8000), (100, 1, 1, 0xFFFF)]
    # Near the threshold: Pyd^2 close to T2 Pd Py / 2^16
    while len(cases) < 120:
        pd = ((rng.next() << 31) | rng.next()) % (1 << rng.uniform(1, 45)) + 1
        py = ((rng.next() << 31) | rng.next()) % (1 << rng.uniform(1, 45)) + 1
        t2 = rng.uniform(0, 0xFFFF)
        target = math.isqrt(t2 * pd * py >> 16)
        pyd = max(0, target + rng.uniform(-3, 3) * max(1, target >> rng.uniform(8, 20)))
        if rng.uniform(0, 3) == 0:
            pyd = ((rng.next() << 31) | rng.next()) % (1 << rng.uniform(0, 46))
        if rng.uniform(0, 1):
            pyd = -pyd
        cases.append((pyd, pd, py, t2))
    return [c + (ncc(*c),) for c in cases]


def goertzel_vectors(rng, blocks):
    cases = [(0, 0, 0, -2571, 32667, 80, 8161, 0x4000),
             (-(1 << 23), -(1 << 23), 0, -32768, 65535, 255, 65535, 0xFFFF),
             ((1 << 23) - 1, -(1 << 23), (1 << 38) - 1, 32767, 65535, 255, 65535, 0xFFFF),
             (1, 0, 1, 0, 32768, 2, 0, 0), (0, 1, 1, 0, 32768, 2, 0, 0),
             (16383, -16384, 1 << 20, 22243, 24062, 160, 8161, 0x4000)]
    cases += blocks
    while len(cases) < 80:
        cases.append((rng.uniform(-(1 << 23), (1 << 23) - 1), rng.uniform(-(1 << 23), (1 << 23) - 1),
                      ((rng.next() << 31) | rng.next()) % (1 << 38), rng.uniform(-32768, 32767),
                      rng.uniform(0, 65535), rng.uniform(2, 255), rng.uniform(0, 65535),
                      rng.uniform(0, 65535)))
    out = []
    for c in cases:
        b = goertzel_end(*c)
        out.append(c + (b['G'], b['re'], b['im'], b['zr'], b['zi'], b['strong'], b['rel'],
                        b['signal']))
    return out


def flip_vectors(rng):
    cases = [(1000, 0, 1000, 0, 32767, 0), (-1000, 0, 1000, 0, 32767, 0),
             (0, 1000, 1000, 0, 32767, 0), (0, 0, 1000, 0, 32767, 0),
             (-32768, -32768, -32768, -32768, -32768, -32768),
             (32767, 32767, -32768, 32767, 32767, -32768),
             (100, 200, 200, -100, 0, 32767), (100, 200, 200, -100, 0, -32768)]
    while len(cases) < 60:
        cases.append(tuple(rng.uniform(-32768, 32767) for _ in range(6)))
    return [c + (flip_test(*c),) for c in cases]


def rot2_vectors(rng):
    cases = [(32767, 0), (-32768, 0), (0, -32768), (-32768, -32768), (32767, 32767),
             (10126, 31164), (23170, 23170), (0, 0)]
    while len(cases) < 30:
        cases.append((rng.uniform(-32768, 32767), rng.uniform(-32768, 32767)))
    return [c + rot2(*c) for c in cases]


DET_TRACE_REGS = dict(geigel=0x00034000, ncc=0x0332C000, detect=0x00040300,
                      boost=0x0006C000, diverge=0x0004FF00, fine=0x04001800, rise=0x00000080)


FINE_TRACE_REGS = dict(DET_TRACE_REGS, fine=0x00081000)


def det_trace(rng, base=DET_TRACE_REGS):
    """Detector run at MAX_TAPS = 8 with an echo that arrives after 24 samples, double talk,
    path jumps and divergence."""
    ch = Channel(8)
    cfg = (0x4000, 0x8000, 0x10000, 0x2000, 0x2000)
    rows = []
    hist = [0] * 8
    for n in range(240):
        regs = dict(base)
        if 180 <= n < 200:
            regs['geigel'] = 0x0003FFFF
            regs['diverge'] = 0x00040100
        event = 1 if n == 205 else 0
        if event:
            ch.pending = 1
        x = 0 if 130 <= n < 140 else rng.uniform(-8000, 8000)
        hist = [x] + hist[:-1]
        if n < 24:
            echo = 0
        elif n < 80:
            echo = (hist[1] * 3) // 4 - hist[2] // 4
        else:
            echo = -hist[2] // 2 + hist[3] // 3
        d = echo + rng.uniform(-30, 30)
        if 60 <= n < 80:
            d += rng.uniform(-12000, 12000)
        if 130 <= n < 140:
            d = 32767 if n % 2 else -32768
        if 180 <= n < 200:
            d = -echo + rng.uniform(-50, 50)
        d = sat(d, 16)
        missing = 1 if n in (70, 150) else 0
        if missing:
            x, d = 0, 0
            hist[0] = 0
        freeze = 1 if n == 100 else 0
        bypass = 1 if n in (160, 161) else 0
        res = ch.process(x, d, missing, freeze, bypass, cfg, det=regs)
        rows.append((x, d, missing, freeze, bypass, event, regs['geigel'], regs['diverge'], res))
    return rows, ch.dtd.unsettled


TONE_TRACE_REGS = dict(coef=0x56E3278E, block=0x0000A010, level=0x40004E20,
                       timing=0x00060303, rot_nb=0x79BC278E, rot_wb=0x00007FFF,
                       release=0x00000004, sine=0x5DFE79BC)


def tone_trace(rng):
    """Tone run at 1600 Hz in 16-sample blocks on both paths, with reversals."""
    ch = Channel(8)
    cfg = (0x4000, 0x8000, 0x10000, 0x2000, 0x2000)
    w = 2 * math.pi * 1600 / 8000
    rows = []
    blocks = []
    phase_r = 0.0
    phase_s = 0.0
    for n in range(900):
        tone_on = 0 if 780 <= n < 800 else 1
        # Rin: reversals every 72 samples, then too close, then none
        if 16 <= n < 340:
            if n > 16 and (n - 16) % 72 == 0:
                phase_r += math.pi
            x = round(8000 * math.sin(w * n + phase_r))
        elif 560 <= n < 700:
            if (n - 560) % 24 == 0:
                phase_r += math.pi
            x = round(6000 * math.sin(w * n + phase_r))
        else:
            x = rng.uniform(-20, 20)
        # Sin: echo of Rin, plus its own answer tone without reversals
        d = x // 2 + rng.uniform(-20, 20)
        if 420 <= n < 540:
            d = round(5000 * math.sin(w * n + phase_s)) + rng.uniform(-20, 20)
        missing = 1 if n in (100, 101, 450) else 0
        if missing:
            x, d = 0, 0
        res = ch.process(x, d, missing, 0, 0, cfg, tone=TONE_TRACE_REGS, tone_on=tone_on)
        rows.append((x, d, missing, tone_on, res))
    return rows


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
    if -(1 << 31) <= v < (1 << 31):
        return str(v)
    return "64'd%d" % v if v > 0 else "-64'd%d" % -v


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

    out.append("lg")
    for v in lg_vectors(rng):
        out.append(row(v))
    out.append("db")
    for v in db_vectors(rng):
        out.append(row(v))
    out.append("ncc")
    nccs = ncc_vectors(rng)
    for v in nccs:
        out.append(row(v))
    print("ncc: %d of %d vectors confirm" % (sum(v[-1] for v in nccs), len(nccs)), file=sys.stderr)

    out.append("dettrace")
    events = dict(dt=0, epc=0, div=0, clear=0)
    rows, events['unsettled'] = det_trace(rng)
    for x, d, missing, freeze, bypass, event, geigel, diverge, r in rows:
        out.append(row((x, d, missing, freeze, bypass, event, geigel, diverge, r['y'], r['e'],
                        r['state'],
                        r['erl'], r['erle'], r['epc'], r['div'], r['A'], r['B'], r['s'])))
        events['dt'] += (r['state'] >> 6) & 1
        events['epc'] += r['epc']
        events['div'] += r['div']
        events['clear'] += int(((r['state'] >> 3) & 3) == 1)
    print("detector trace: %(dt)d double-talk samples, %(epc)d EPC, %(div)d divergence, "
          "%(clear)d clearing passes, %(unsettled)d ERLE rises kept from the peak before "
          "settling" % events, file=sys.stderr)

    out.append("tonetrace")
    block_inputs = []
    counts = dict(ends=0, answer=0, reversal=0, disabled=0)
    for x, d, missing, tone_on, r in tone_trace(rng):
        out.append(row((x, d, missing, tone_on, r['sout'], r['state'], r['tone'], r['tone_end'],
                        r['answer_rise'], r['reversal_rise'], *r['z'])))
        block_inputs += r['inputs']
        counts['ends'] += r['tone_end']
        counts['answer'] += r['answer_rise']
        counts['reversal'] += r['reversal_rise']
        counts['disabled'] += (r['state'] >> 5) & 1
    print("tone trace: %(ends)d block ends, %(answer)d ANSWER and %(reversal)d REVERSAL rises, "
          "%(disabled)d disabled passes" % counts, file=sys.stderr)

    out.append("goertzel")
    for v in goertzel_vectors(rng, block_inputs[:40]):
        out.append(row(v))
    out.append("flip")
    for v in flip_vectors(rng):
        out.append(row(v))
    out.append("rot2")
    for v in rot2_vectors(rng):
        out.append(row(v))
    out.append("finetrace")
    rows, _ = det_trace(rng, FINE_TRACE_REGS)
    fine = dict(fine=0, lowered=0, raised=0)
    for x, d, missing, freeze, bypass, event, geigel, diverge, r in rows:
        out.append(row((x, d, missing, freeze, bypass, event, geigel, diverge, r['y'], r['e'],
                        r['state'],
                        r['erl'], r['erle'], r['epc'], r['div'], r['A'], r['B'], r['s'])))
        fine['fine'] += (r['state'] >> 10) & 1
        fine['raised'] += (r['state'] >> 7) & 1
    print("fine trace: %(fine)d samples with the fine flag, %(raised)d with the raised step"
          % fine, file=sys.stderr)

    sat_y, exact_y = accumulator_case()
    out.append("accumulator y saturated %d, unsaturated %d" % (sat_y, exact_y))
    print("\n".join(out))


if __name__ == "__main__":
    main()
