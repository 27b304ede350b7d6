#!/usr/bin/env python3
"""Write lane_vectors.svh: parameter sets, points and expected lane results.

The expected values come from the formulas of the interface specification
(Classification), written here from scratch in Python integers.
"""

import argparse
import math
import pathlib
import random

LL_MIN = -(1 << 31)
Y_MAX = (1 << 27) - 1
D_MAX = (1 << 22) - 1
K_MIN, K_MAX = -(1 << 19), (1 << 19) - 1

# case kinds, counted by the testbench
KINDS = [
    "mixture",
    "raw",
    "grouping",
    "tie",
    "round",
    "saturate",
    "scale",
    "leak",
    "table",
    "clamp",
    "likelihood",
]


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def correction(index):
    if index >= 512:
        return 0
    return math.floor(1024 * math.log(1 + math.exp(-(index + 0.5) / 64)) + 0.5)


def maxstar(a, b):
    return max(a, b) + correction(abs(a - b) >> 4)


def pack_state(mu_i, mu_q, m11, m21, m22, shift, k, field_a=0, field_b=0):
    words = [
        (mu_i & 0xFFFF) | (mu_q & 0xFFFF) << 16,
        (m11 & 0xFFFF) | (m21 & 0xFFFF) << 16,
        (m22 & 0xFFFF) | (shift & 0x1F) << 16 | (field_a & 0x7FF) << 21,
        (k & 0xFFFFF) | (field_b & 0xFFF) << 20,
    ]
    return sum(w << (32 * n) for n, w in enumerate(words))


def unpack_state(entry):
    return {
        "mu_i": sext(entry, 16),
        "mu_q": sext(entry >> 16, 16),
        "m11": sext(entry >> 32, 16),
        "m21": sext(entry >> 48, 16),
        "m22": sext(entry >> 64, 16),
        "shift": (entry >> 80) & 0x1F,
        "a": (entry >> 85) & 0x7FF,
        "k": sext(entry >> 96, 20),
        "b": (entry >> 116) & 0xFFF,
    }


def likelihood(st, i, q):
    d1, d2 = i - st["mu_i"], q - st["mu_q"]
    raw = (st["m11"] * d1 + st["m21"] * d2, st["m22"] * d2)
    shift = st["shift"]
    rnd = 1 << (shift - 1) if shift else 0
    y = [min(max((r + rnd) >> shift, -Y_MAX - 1), Y_MAX) for r in raw]
    q_half = (y[0] * y[0] + y[1] * y[1] + (1 << 22)) >> 23
    return max(st["k"] - q_half, LL_MIN)


def classify(entries, i, q):
    """Return (l0, l1, l2, llr, hard, leak) for three 128-bit entries and a point."""
    st = [unpack_state(e) for e in entries]
    l = [likelihood(s, i, q) for s in st]
    a0, b0, b2 = st[0]["a"], st[0]["b"], st[2]["b"]
    three, leak_enable, bits = a0 & 1, (a0 >> 1) & 1, (a0 >> 2) & 7
    scale, threshold = b0 & 0x3FF, sext(b2, 12)

    used = [0, 1, 2] if three else [0, 1]
    groups = []
    for bit in (0, 1):
        members = [s for s in used if (bits >> s) & 1 == bit]
        value = None
        for s in members:
            value = l[s] if value is None else maxstar(value, l[s])
        groups.append(value)
    if groups[1] is None:
        d = D_MAX
    elif groups[0] is None:
        d = -D_MAX
    else:
        d = min(max(groups[0] - groups[1], -D_MAX), D_MAX)
    llr = min(max((d * scale + (1 << 14)) >> 15, -127), 127)
    leak = int(bool(three and leak_enable and l[2] - maxstar(l[0], l[1]) > threshold * 64))
    return l + [llr, int(llr < 0), leak]


def chan_fields(three, leak_enable, bits, scale, threshold):
    field_a = (three & 1) | (leak_enable & 1) << 1 | (bits & 7) << 2
    return field_a, scale & 0x3FF, threshold & 0xFFF


def flat_set(ks, three=1, leak_enable=0, bits=0b010, scale=256, threshold=0):
    """A set with zero mantissas, so that every l equals its k."""
    a, b0, b2 = chan_fields(three, leak_enable, bits, scale, threshold)
    return [
        pack_state(0, 0, 0, 0, 0, 0, ks[0], field_a=a, field_b=b0),
        pack_state(0, 0, 0, 0, 0, 0, ks[1]),
        pack_state(0, 0, 0, 0, 0, 0, ks[2], field_b=b2),
    ]


class Cases:
    def __init__(self, rng):
        self.rng = rng
        self.rows = []

    def add(self, kind, entries, i, q):
        expect = classify(entries, i, q)
        self.rows.append((KINDS.index(kind), entries, i & 0xFFFF, q & 0xFFFF, expect))
        return expect

    def flat(self, kind, ks, **fields):
        rng = self.rng
        return self.add(kind, flat_set(ks, **fields), rng.randrange(-32768, 32768),
                        rng.randrange(-32768, 32768))


def mixture_state(rng, prior):
    """A Gaussian state with a covariance condition number up to 100, as firmware would load it."""
    sigma = rng.uniform(80, 3000)
    ratio = rng.uniform(1, 100)
    angle = rng.uniform(0, math.pi)
    l1, l2 = sigma * sigma, sigma * sigma / ratio
    c, s = math.cos(angle), math.sin(angle)
    cov = [
        [c * c * l1 + s * s * l2, c * s * (l1 - l2)],
        [c * s * (l1 - l2), s * s * l1 + c * c * l2],
    ]
    det = cov[0][0] * cov[1][1] - cov[0][1] ** 2
    p11, p12, p22 = cov[1][1] / det, -cov[0][1] / det, cov[0][0] / det
    c11 = math.sqrt(p11)
    c21 = p12 / c11
    c22 = math.sqrt(p22 - c21 * c21)
    shift = 0
    while shift < 31 and max(abs(c11), abs(c21), abs(c22)) * 2 ** (17 + shift) < 32767:
        shift += 1
    mant = [max(-32768, min(32767, round(v * 2 ** (16 + shift)))) for v in (c11, c21, c22)]
    k = round(1024 * (math.log(prior) + math.log(c11 * c22) - math.log(2 * math.pi)))
    mean = (rng.randint(-20000, 20000), rng.randint(-20000, 20000))
    return mean, cov, mant, shift, max(K_MIN, min(K_MAX, k))


def add_mixtures(cases, count):
    rng = cases.rng
    for _ in range(count):
        three = rng.random() < 0.5
        n = 3 if three else 2
        priors = [rng.uniform(0.2, 1.0) for _ in range(n)]
        priors = [p / sum(priors) for p in priors]
        states = [mixture_state(rng, p) for p in priors]
        bits = rng.randrange(8)
        leak_enable = int(three and rng.random() < 0.7)
        a, b0, b2 = chan_fields(three, leak_enable, bits, rng.randrange(1024),
                                rng.randrange(-2048, 2048))
        entries = []
        for s in range(3):
            if s < n:
                (mi, mq), _, (m11, m21, m22), shift, k = states[s]
            else:
                mi = mq = m11 = m21 = m22 = shift = k = 0
            entries.append(pack_state(mi, mq, m11, m21, m22, shift, k,
                                      field_a=a if s == 0 else 0,
                                      field_b=b0 if s == 0 else b2 if s == 2 else 0))
        (mi, mq), cov, _, _, _ = states[rng.randrange(n)]
        spread = rng.choice([1, 1, 2, 4])
        g1, g2 = rng.gauss(0, 1), rng.gauss(0, 1)
        c11 = math.sqrt(cov[0][0])
        c21 = cov[0][1] / c11
        c22 = math.sqrt(max(cov[1][1] - c21 * c21, 0))
        i = round(mi + spread * c11 * g1)
        q = round(mq + spread * (c21 * g1 + c22 * g2))
        cases.add("mixture", entries, max(-32768, min(32767, i)), max(-32768, min(32767, q)))


def add_raw(cases, count):
    rng = cases.rng
    for _ in range(count):
        entries = [rng.getrandbits(128) for _ in range(3)]
        if rng.random() < 0.5:
            # small exponents keep y inside s28 more often
            entries = [e & ~(0x1F << 80) | rng.randrange(12, 32) << 80 for e in entries]
        cases.add("raw", entries, rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))


def add_directed(cases):
    rng = cases.rng

    def rk():
        return rng.randint(-30000, 30000)

    # every grouping, two and three states, both empty groups
    for three in (0, 1):
        for bits in range(8):
            for _ in range(3):
                cases.flat("grouping", [rk(), rk(), rk()], three=three, bits=bits,
                           scale=rng.choice([64, 256, 1023]))

    # exact ties: LLR 0 and hard decision 0
    for three, bits in ((0, 0b010), (0, 0b101), (1, 0b100), (1, 0b011), (1, 0b010), (1, 0b001)):
        k = rk()
        ks = [k, k, k]
        if three:
            # the state alone in its group takes the max-star of the other two
            values = [(bits >> t) & 1 for t in range(3)]
            lone = [s for s in range(3) if values.count(values[s]) == 1]
            ks[lone[0]] = maxstar(k, k)
        cases.flat("tie", ks, three=three, bits=bits, scale=rng.randrange(1024))
    for scale in (1, 256, 1023):
        # v just inside and outside the band that rounds to 0
        for v in (-(1 << 14), -(1 << 14) - 1, (1 << 14) - 1, 1 << 14):
            for d in (v // scale, -(-v // scale)):
                if abs(d) < 50000:
                    cases.flat("round", [d, 0, 0], three=0, bits=0b10, scale=scale)

    # LLR saturation edges at scale 1.0 (LLR = D / 128 rounded)
    for d in (16256, 16319, 16320, 16321, -16256, -16320, -16321, -16322, 300000, -300000):
        for bits in (0b10, 0b01):
            ks = [d, 0, 0] if bits == 0b10 else [0, d, 0]
            cases.flat("saturate", ks, three=0, bits=bits, scale=256)

    # scale 0 and full scale
    for scale in (0, 1, 1023):
        for d in (0, 1, -1, 5000, -5000, 500000, -500000):
            cases.flat("scale", [d // 2, -d + d // 2, 0], three=0, bits=0b10, scale=scale)

    # leak threshold edges
    for threshold in (-2048, -1, 0, 1, 700, 2047):
        k0, k1 = rk(), rk()
        base = maxstar(k0, k1) + threshold * 64
        for delta in (-1, 0, 1):
            k2 = base + delta
            if K_MIN <= k2 <= K_MAX:
                for three, leak_enable in ((1, 1), (1, 0), (0, 1)):
                    cases.flat("leak", [k0, k1, k2], three=three, leak_enable=leak_enable,
                               bits=rng.randrange(8), threshold=threshold,
                               scale=rng.randrange(1024))

    # max-star table ends, both orders
    for dist in (0, 1, 15, 16, 17, 8175, 8176, 8191, 8192, 8193, 100000):
        for sign in (1, -1):
            k0 = rng.randint(-200000, 200000)
            k1 = k0 - sign * dist
            if K_MIN <= k1 <= K_MAX:
                cases.flat("table", [k0, k1, rk()], three=1, bits=0b100, scale=1023)
                cases.flat("table", [k0, rk(), k1], three=1, bits=0b010, scale=1023)

    # D clamp edges: l1 = -q_half with q_half set through y1 and y2
    for target in (D_MAX - 1, D_MAX, D_MAX + 1, D_MAX + 2, 1 << 30):
        for sign in (1, -1):
            point = clamp_point(target)
            if point is None:
                continue
            m11, d1, d2 = point
            far = pack_state(0, 0, m11, 0, 1, 0, 0)
            a, b0, b2 = chan_fields(0, 0, 0b10 if sign > 0 else 0b01, 1023, 0)
            near = pack_state(0, 0, 0, 0, 0, 0, 0, field_a=a, field_b=b0)
            cases.add("clamp", [near, far, pack_state(0, 0, 0, 0, 0, 0, 0, field_b=b2)], d1, d2)

    # likelihood extremes: y saturation both ways, l saturation, rounding of y, every shift
    a, b0, b2 = chan_fields(1, 1, 0b100, 1023, 0)
    extremes = [
        (pack_state(0, 0, -32768, -32768, -32768, 0, K_MIN, a, b0), 32767, 32767),
        (pack_state(0, 0, 32767, 32767, 32767, 0, K_MAX, a, b0), -32768, -32768),
        (pack_state(-32768, -32768, 32767, 0, 32767, 0, 0, a, b0), 32767, 32767),
        (pack_state(32767, 32767, 1, 1, 1, 1, 0, a, b0), 32766, 32766),
        (pack_state(0, 0, 1, 0, 1, 1, 0, a, b0), -1, -3),
        (pack_state(0, 0, 1, 0, 1, 1, 0, a, b0), 1, 3),
        (pack_state(0, 0, 3, 0, 3, 2, 0, a, b0), -2, 2),
    ]
    for entry, i, q in extremes:
        other = pack_state(rk() // 4, rk() // 4, 500, -200, 400, 14, rk())
        cases.add("likelihood", [entry, other, pack_state(0, 0, 0, 0, 0, 0, 0, field_b=b2)], i, q)
    for shift in range(32):
        m = [rng.randrange(-32768, 32768) for _ in range(3)]
        entry = pack_state(rk(), rk(), m[0], m[1], m[2], shift, rk(), a, b0)
        cases.add("likelihood", [entry, entry ^ (1 << 96), pack_state(0, 0, 0, 0, 0, 0, 0)],
                  rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))


def clamp_point(target):
    """m11, d1, d2 with shift 0, m21 = 0 and m22 = 1 so that q_half == target."""
    need = (target << 23) - (1 << 22)
    for m11 in range(32767, 1000, -1):
        d1 = math.isqrt(need) // m11
        y1 = m11 * d1
        if d1 > 32767 or y1 > Y_MAX:
            continue
        rest = need - y1 * y1
        d2 = math.isqrt(rest)
        d2 += d2 * d2 < rest
        if d2 <= 32767 and y1 * y1 + d2 * d2 < need + (1 << 23):
            return m11, d1, d2
    return None


def render(rows):
    lines = [
        "// Generated by dv/unit/lane/lane_ref.py, do not edit.",
        f"localparam int unsigned NumCases = {len(rows)};",
        f"localparam int unsigned NumKinds = {len(KINDS)};",
        "localparam string KindName[NumKinds] = '{" + ", ".join(f'"{k}"' for k in KINDS) + "};",
        "",
        "function automatic void load_cases(ref lane_case_t cases[NumCases]);",
    ]
    for n, (kind, entries, i, q, (l0, l1, l2, llr, hard, leak)) in enumerate(rows):
        fields = [
            f"8'd{kind}",
            *(f"128'h{e:032x}" for e in entries),
            f"16'h{i:04x}",
            f"16'h{q:04x}",
            *(f"32'h{l & 0xFFFFFFFF:08x}" for l in (l0, l1, l2)),
            f"8'h{llr & 0xFF:02x}",
            f"1'b{hard}",
            f"1'b{leak}",
        ]
        lines.append(f"  cases[{n}] = {{{', '.join(fields)}}};")
    lines.append("endfunction")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    here = pathlib.Path(__file__).resolve().parent
    parser.add_argument("-o", "--output", type=pathlib.Path, default=here / "lane_vectors.svh")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mixtures", type=int, default=1200)
    parser.add_argument("--raw", type=int, default=600)
    args = parser.parse_args()

    cases = Cases(random.Random(args.seed))
    add_directed(cases)
    add_mixtures(cases, args.mixtures)
    add_raw(cases, args.raw)
    args.output.write_text(render(cases.rows))


if __name__ == "__main__":
    main()
