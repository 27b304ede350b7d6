#!/usr/bin/env python3
"""Independent check of the design's LLRs against SciPy.

Reads a shot dump written by zqm_dump_shot (format in dv/model/zq_model.h),
recomputes every LLR from the parameters read as real numbers, and checks
that the design's LLR is within one LSB wherever the scaled LLR is under
15 nat, and that its hard decision agrees with the sign wherever the exact
value is more than one LSB from zero.
"""

import argparse
import math
import sys
from collections import defaultdict

import numpy as np
from scipy.special import logsumexp
from scipy.stats import multivariate_normal

LIMIT_NAT = 15.0
TOLERANCE_LSB = 1.0


def parse_line(line, number):
    tokens = line.split()
    shot = {"line": number, "states": []}
    pos = 0
    while pos < len(tokens):
        key = tokens[pos]
        if key == "shot":
            shot["shot"] = int(tokens[pos + 1])
            pos += 2
        elif key == "ch":
            shot["channel"] = int(tokens[pos + 1])
            pos += 2
        elif key == "ns":
            shot["ns"] = int(tokens[pos + 1])
            pos += 2
        elif key == "scale":
            shot["scale"] = float(tokens[pos + 1])
            pos += 2
        elif key == "st":
            bit = int(tokens[pos + 1])
            values = tuple(float(v) for v in tokens[pos + 2 : pos + 8])
            shot["states"].append((bit,) + values)
            pos += 8
        elif key == "iq":
            shot["i"] = int(tokens[pos + 1])
            shot["q"] = int(tokens[pos + 2])
            pos += 3
        elif key == "hw":
            shot["llr"] = int(tokens[pos + 1])
            shot["hard"] = int(tokens[pos + 2])
            pos += 3
        else:
            raise ValueError(f"line {number}: unknown field {key!r}")
    for field in ("ns", "scale", "i", "q", "llr", "hard"):
        if field not in shot:
            raise ValueError(f"line {number}: missing field {field!r}")
    if len(shot["states"]) != shot["ns"] or shot["ns"] not in (2, 3):
        raise ValueError(f"line {number}: {len(shot['states'])} states for ns {shot['ns']}")
    return shot


def state_log_likelihood(state, points):
    """ln(prior) + ln N(x; mu, inv(L L^T)) for every row of points."""
    _, mu_i, mu_q, l11, l21, l22, k_nat = state
    chol = np.array([[l11, 0.0], [l21, l22]])
    precision = chol @ chol.T
    covariance = np.linalg.inv(precision)
    log_prior = k_nat - math.log(abs(l11 * l22)) + math.log(2.0 * math.pi)
    logpdf = multivariate_normal.logpdf(points, mean=[mu_i, mu_q], cov=covariance,
                                        allow_singular=False)
    return log_prior + np.atleast_1d(logpdf)


def reference_llr(key, points):
    """Scaled LLR in LSB units (8 * scale * nat); +-inf for an empty group."""
    scale, states = key
    logs = np.array([state_log_likelihood(s, points) for s in states])
    bits = np.array([s[0] for s in states])
    if not np.any(bits == 1):
        return np.full(len(points), np.inf), np.full(len(points), np.inf)
    if not np.any(bits == 0):
        return np.full(len(points), -np.inf), np.full(len(points), -np.inf)
    nat = logsumexp(logs[bits == 0], axis=0) - logsumexp(logs[bits == 1], axis=0)
    return 8.0 * scale * nat, scale * nat


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="shot dump written by zqm_dump_shot")
    parser.add_argument("--show", type=int, default=10, help="misses to print")
    args = parser.parse_args()

    groups = defaultdict(list)
    count = 0
    try:
        with open(args.dump) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                shot = parse_line(line, number)
                groups[(shot["scale"], tuple(shot["states"]))].append(shot)
                count += 1
    except (OSError, ValueError) as err:
        print(f"check_llr_scipy: FAIL: {err}")
        return 2
    if count == 0:
        print(f"check_llr_scipy: FAIL: no shot in {args.dump}")
        return 2

    checked = 0
    misses = 0
    sign_misses = 0
    worst = 0.0
    for key, shots in groups.items():
        points = np.array([[s["i"], s["q"]] for s in shots], dtype=float)
        lsb, nat = reference_llr(key, points)
        for shot, ref, ref_nat in zip(shots, lsb, nat):
            miss = []
            if shot["hard"] != int(shot["llr"] < 0):
                miss.append("hard does not match the LLR sign")
            if abs(ref_nat) < LIMIT_NAT:
                checked += 1
                error = abs(shot["llr"] - ref)
                worst = max(worst, error)
                if error > TOLERANCE_LSB:
                    miss.append(f"error {error:.3f} LSB")
            if abs(ref) > TOLERANCE_LSB and shot["hard"] != int(ref < 0):
                sign_misses += 1
                miss.append("hard decision against the sign")
            if miss:
                misses += 1
                if misses <= args.show:
                    print(f"miss line {shot['line']}: ch {shot.get('channel', '?')} "
                          f"i {shot['i']} q {shot['q']} llr {shot['llr']} "
                          f"reference {ref:.4f}: {', '.join(miss)}")

    verdict = "PASS" if misses == 0 else "FAIL"
    print(f"check_llr_scipy: {verdict}: {count} shots, {checked} under {LIMIT_NAT:g} nat, "
          f"{misses} misses ({sign_misses} sign), worst {worst:.4f} LSB")
    return 0 if misses == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
