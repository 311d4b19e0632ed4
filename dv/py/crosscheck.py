#!/usr/bin/env python3

import subprocess
import sys

import numpy as np
import scipy.linalg
from py3gpp import nrSymbolModulate

MOD_NAMES = ["QPSK", "16QAM", "64QAM", "256QAM"]
BITS = [2, 4, 6, 8]
TOL = 1e-9


def read_dump(text):
    lines = iter(text.splitlines())
    cases, qam, fixed, downlink = [], {}, [], []

    def matrix(header):
        name, rows, cols = header.split()
        values = [complex(*map(float, next(lines).split())) for _ in range(int(rows) * int(cols))]
        return name, np.array(values).reshape(int(rows), int(cols))

    def vector(header):
        name, n = header.split()
        return name, np.array([float(next(lines)) for _ in range(int(n))])

    for line in lines:
        if line.startswith("case"):
            f = line.split()
            case = {f[i]: float(f[i + 1]) for i in range(2, len(f), 2)}
            for reader in (matrix, matrix, vector, vector, matrix, matrix, matrix, vector):
                name, value = reader(next(lines))
                case[name] = value
            cases.append(case)
        elif line.startswith("fixed") or line.startswith("dl"):
            f = line.split()
            group = {f[i]: int(f[i + 1]) for i in range(2, len(f), 2)}
            for _ in range(5 if f[0] == "fixed" else 4):
                name, n = next(lines).split()
                group[name] = np.array([[int(v) for v in next(lines).split()] for _ in range(int(n))], dtype=np.int64)
            (fixed if f[0] == "fixed" else downlink).append(group)
        elif line.startswith("qam"):
            mod = int(line.split()[1])
            _, points = matrix(next(lines))
            qam[mod] = points[:, 0]
    return cases, qam, fixed, downlink


def active(case):
    ant, lay = int(case["ant"]), int(case["lay"])
    mask, layers = int(case["mask"]), int(case["layers"])
    rows = [a for a in range(ant) if (mask >> (a // (ant // 4))) & 1]
    return rows, layers


def check_mmse(case):
    rows, layers = active(case)
    h = case["h"][rows, :layers]
    rho = case["rho"]
    a = h.conj().T @ h + rho * np.eye(layers)
    w = scipy.linalg.solve(a, h.conj().T, assume_a="pos")
    full = np.zeros_like(case["w"])
    full[:layers, rows] = w
    err = np.max(np.abs(full - case["w"])) / np.max(np.abs(full))

    t = w @ h
    gain = np.real(np.diag(t))
    interference = np.sum(np.abs(t) ** 2, axis=1) - np.abs(np.diag(t)) ** 2
    noise = rho * np.sum(np.abs(w) ** 2, axis=1)
    sinr = gain**2 / (interference + noise)
    gain_err = np.max(np.abs(gain - case["gain"]))
    sinr_err = np.max(np.abs(sinr - case["sinr"]) / sinr)
    return max(err, gain_err, sinr_err)


def check_rzf(case):
    rows, layers = active(case)
    h = case["h"][rows, :layers]
    rho, power = case["rho"], case["power"]
    p = np.conj(h) @ np.linalg.inv(h.T @ np.conj(h) + rho * np.eye(layers))
    p *= np.sqrt(power / np.sum(np.abs(p) ** 2))
    full = np.zeros_like(case["p"])
    full[np.ix_(rows, range(layers))] = p
    return np.max(np.abs(full - case["p"])) / np.max(np.abs(full))


def check_admm(case):
    rows, layers = active(case)
    h = case["h"][rows, :layers]
    y = case["y"][rows, 0]
    beta, gamma = case["rho"], case["gamma"]
    levels = 1 << (BITS[int(case["mod"])] // 2)
    alpha = (levels - 1) / np.sqrt(2.0 * (levels**2 - 1) / 3.0)

    def clip(v):
        return np.clip(v.real, -alpha, alpha) + 1j * np.clip(v.imag, -alpha, alpha)

    a = h.conj().T @ h + beta * np.eye(layers)
    ymf = h.conj().T @ y
    z = np.zeros(layers, complex)
    lam = np.zeros(layers, complex)
    for _ in range(int(case["iter"])):
        x = np.linalg.solve(a, ymf + beta * (z - lam))
        z = clip(x + lam)
        lam = lam - gamma * (z - x)
    out = np.zeros(case["admm"].shape[0], complex)
    out[:layers] = clip(x)
    err = np.max(np.abs(out - case["admm"][:, 0])) / alpha

    sinr = 1.0 / (beta * np.real(np.diag(np.linalg.inv(a))))
    sinr_err = np.max(np.abs(sinr - case["admm_sinr"]) / sinr)
    return max(err, sinr_err)


BOX = [2896, 3886, 4424, 4712]


def round_shift(v, s):
    return v if s == 0 else (v + (1 << (s - 1))) >> s


def sat16(v):
    return np.clip(v, -32768, 32767)


def cmul_sum(w, v, shift):
    """sat16(round(sum_j w[i][j] v[j] >> shift)) on I and Q, w as (rows, cols, 2) and v as (cols, 2)."""
    re = w[:, :, 0] @ v[:, 0] - w[:, :, 1] @ v[:, 1]
    im = w[:, :, 0] @ v[:, 1] + w[:, :, 1] @ v[:, 0]
    return np.stack([sat16(round_shift(re, shift)), sat16(round_shift(im, shift))], axis=1)


def check_fixed_admm(group):
    ant, lay, layers = group["ant"], group["lay"], group["layers"]
    w = group["w"].reshape(lay, ant, 2)
    a = group["a"].reshape(lay, lay, 2)
    m = cmul_sum(w, group["y"], group["shift"])
    m[layers:] = 0
    box = BOX[group["mod"]]
    lam = np.zeros_like(m)
    d = np.zeros_like(m)
    for i in range(1, group["iter"] + 1):
        u = sat16(m + round_shift(group["beta"] * d, 22))
        x = cmul_sum(a, u, group["tshift"])
        if i == group["iter"]:
            out = np.clip(x, -box, box)
            break
        wv = x + lam
        z = np.clip(wv, -box, box)
        lam = sat16(wv - z)
        d = z - lam
    return np.array_equal(m, group["m"]) and np.array_equal(out, group["out"])


def check_downlink(group):
    ant, lay, layers = group["ant"], group["lay"], group["layers"]
    w = group["w"].reshape(lay, ant, 2).transpose(1, 0, 2)
    s = group["s"].copy()
    s[layers:] = 0
    y = cmul_sum(w, s, group["shift"])
    g = group["g"]
    p_re = y[:, 0] * g[:, 0] - y[:, 1] * g[:, 1]
    p_im = y[:, 0] * g[:, 1] + y[:, 1] * g[:, 0]
    z = np.stack([sat16(round_shift(p_re, 14)), sat16(round_shift(p_im, 14))], axis=1)
    return np.array_equal(z, group["z"])


def check_qam(qam):
    worst = 0.0
    for mod, name in enumerate(MOD_NAMES):
        q = BITS[mod]
        labels = np.arange(1 << q)
        bits = ((labels[:, None] >> np.arange(q)[None, :]) & 1).reshape(-1)
        ref = np.asarray(nrSymbolModulate(bits.astype(np.int8), name))
        worst = max(worst, float(np.max(np.abs(ref - qam[mod]))))
    return worst


def main():
    if len(sys.argv) < 2:
        print("FAIL crosscheck (usage: crosscheck.py MODEL_DUMP [CASES])")
        return 1
    cases = sys.argv[2] if len(sys.argv) > 2 else "40"
    dump = subprocess.run([sys.argv[1], cases, "7"], capture_output=True, text=True, check=True).stdout
    if not dump.rstrip().endswith("end"):
        print("FAIL crosscheck (truncated model dump)")
        return 1
    data, qam, fixed, downlink = read_dump(dump)
    status = 0

    mmse = max(check_mmse(c) for c in data)
    rzf = max(check_rzf(c) for c in data)
    admm = max(check_admm(c) for c in data)
    checks = (("MMSE filter, gain and SINR", mmse), ("RZF precoder", rzf), ("ADMM detector output and SINR", admm))
    for name, worst in checks:
        verdict = "PASS" if worst < TOL else "FAIL"
        status |= verdict == "FAIL"
        print(f"{verdict} crosscheck {name}: {len(data)} cases, worst relative error {worst:.2e} (limit {TOL:g})")

    exact = sum(check_fixed_admm(g) for g in fixed)
    verdict = "PASS" if fixed and exact == len(fixed) else "FAIL"
    status |= verdict == "FAIL"
    print(f"{verdict} crosscheck fixed-point ADMM matched filter, tile ops and iterations in NumPy integers: "
          f"{exact} of {len(fixed)} groups bit-exact")

    exact = sum(check_downlink(g) for g in downlink)
    verdict = "PASS" if downlink and exact == len(downlink) else "FAIL"
    status |= verdict == "FAIL"
    print(f"{verdict} crosscheck downlink 64 x 16 op and mtr_dlout gain in NumPy integers: "
          f"{exact} of {len(downlink)} vectors bit-exact")

    if len(qam) != 4:
        print("FAIL crosscheck QAM labels (model dump has no constellations)")
        return 1
    worst = check_qam(qam)
    verdict = "PASS" if worst < 1e-12 else "FAIL"
    status |= verdict == "FAIL"
    print(f"{verdict} crosscheck QAM labels against py3gpp nrSymbolModulate: every label of "
          f"{', '.join(MOD_NAMES)}, worst distance {worst:.2e}")
    return status


if __name__ == "__main__":
    sys.exit(main())
