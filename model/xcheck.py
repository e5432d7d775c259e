#!/usr/bin/env python3
"""Second, plain implementation of the decoding algorithm, compared with a
dump of the C model (model_dump) layer by layer."""

import json
import sys

import galois
import numpy as np

CANDIDATES = {
    4: [(1, 0), (2, 0), (2, 1), (3, 0), (4, 0)],
    8: [(1, 0), (2, 0), (2, 1), (3, 0), (3, 1), (3, 2), (4, 0), (5, 0), (6, 0), (7, 0), (8, 0)],
}


class Field:
    def __init__(self, q):
        gf = galois.GF(q)
        elements = gf.elements
        self.q = q
        self.mul = np.array(np.multiply.outer(elements, elements), dtype=int).tolist()
        self.inv = [0] + [int(v) for v in np.reciprocal(elements[1:])]


def channel(field, values, h):
    q = field.q
    if q == 32:
        lam = [max(v, -31) for v in values]
        d = [1 if v < 0 else 0 for v in lam]
        lx = []
        for a in range(q):
            total = sum(abs(lam[k]) for k in range(5) if ((a >> k) & 1) != d[k])
            lx.append(min(127, total))
    else:
        top = max(values)
        lx = [top - v for v in values]
    ly = [0] * q
    for a in range(q):
        ly[field.mul[h][a]] = lx[a]
    return ly


def check_node(q, l, qs, z):
    nb = len(qs)
    theta = 0
    for v in z:
        theta ^= v
    m1, m2, p = {}, {}, {}
    for e in range(1, q):
        column = [qs[j][e] for j in range(nb)]
        m1[e] = min(column)
        p[e] = column.index(m1[e])
        m2[e] = min(column[j] for j in range(nb) if j != p[e])
    beta = [None] + sorted(range(1, q), key=lambda e: (m1[e], e))[:l]
    entries, legal = [], []
    for k, other in CANDIDATES[l]:
        if other == 0:
            cand = (beta[k], m1[beta[k]], m2[beta[k]], p[beta[k]], p[beta[k]])
        else:
            if p[beta[k]] == p[beta[other]]:
                continue
            sym = beta[k] ^ beta[other]
            cand = (sym, m1[beta[k]], m1[sym], p[beta[k]], p[beta[other]])
        if cand[0] not in legal and len(entries) < l:
            entries.append(cand)
        legal.append(cand[0])
    zstar = [v ^ theta for v in z]
    return theta, entries, zstar


def recover(q, entries, zstar, lane, offset):
    _, last_intr, last_extr, last_pa, last_pb = entries[-1]
    last_hit = lane in (last_pa, last_pb)
    rest = last_extr if last_hit else last_intr
    if offset:
        rest = min(63, last_intr + offset)
        if last_hit:
            rest = min(rest, last_extr)
    r = [rest] * q
    r[zstar] = 0
    for sym, intr, extr, pa, pb in entries:
        r[sym ^ zstar] = extr if lane in (pa, pb) else intr
    return r


def decode(table, chan, imax, tau):
    q, z, nb, mb = table["q"], table["z"], table["nb"], table["mb"]
    field = Field(q)
    l = 4 if q == 32 else 8
    per = 5 if q == 32 else 64
    n_total, m_total = nb * z, mb * z
    mult = table["mult"]
    offset = table.get("recover_offset", 0)
    post = [channel(field, chan[n * per:(n + 1) * per], mult[n]) for n in range(n_total)]
    stored = [None] * m_total
    hard = [None] * n_total
    tau_eff = min(tau, m_total)
    count = 0
    log = []
    t = 0
    converged = 0
    while True:
        row = t % m_total
        b, r = divmod(row, z)
        lanes = []
        for j in range(nb):
            addr = (r + table["shift"][b][j]) % z
            n = j * z + addr
            old = stored[row] if t >= m_total else None
            rold = recover(q, old[1], old[2][j], j, offset) if old else [0] * q
            qv = [post[n][a] - rold[a] for a in range(q)]
            zj = qv.index(min(qv))
            qp = [min(127, v - qv[zj]) for v in qv]
            qs = [(3 * min(63, qp[e ^ zj]) + 2) >> 2 for e in range(q)]
            lanes.append((n, addr, zj, qp, qs))
        theta, entries, zstar = check_node(q, l, [x[4] for x in lanes], [x[2] for x in lanes])
        stored[row] = (theta, entries, zstar)
        valid = theta == 0 and (t < z or all(hard[n] == zj for n, _, zj, _, _ in lanes))
        writes = []
        for j, (n, addr, zj, qp, _) in enumerate(lanes):
            rnew = recover(q, entries, zstar[j], j, offset)
            new = [min(127, qp[a] + rnew[a]) for a in range(q)]
            post[n] = new
            low = min(new)
            hard[n] = zj if new[zj] == low else new.index(low)
            writes.append((addr, zj, new))
        log.append((theta, entries, zstar, writes))
        count = min(count + 1, tau_eff) if valid else 0
        if count == tau_eff and t >= z - 1:
            converged = 1
            break
        if t == imax * m_total - 1:
            break
        t += 1
    dec = [field.mul[field.inv[mult[n]]][hard[n]] for n in range(n_total)]
    return log, (t, t // m_total + 1, converged), dec


def offsets(log, z, nb):
    d = []
    for k in range(len(log)):
        if k == 0:
            d.append(0)
            continue
        value = d[k - 1] + 1
        if k >= z:
            for w in range(k):
                if any(log[w][3][j][0] == log[k][3][j][0] for j in range(nb)):
                    value = max(value, d[w] + 7)
        d.append(value)
    return d


def main():
    code_path, dump_path, imax, tau = sys.argv[1], sys.argv[2], int(sys.argv[3]), int(sys.argv[4])
    with open(code_path) as handle:
        table = json.load(handle)
    q, nb = table["q"], table["nb"]
    l = 4 if q == 32 else 8
    nb_max = 30 if q == 32 else 16

    cn_lines, llr_lines, result = [], [], None
    with open(dump_path) as handle:
        for line in handle:
            fields = line.split()
            values = [int(v) for v in fields[1:]]
            if fields[0] == "chan":
                chan = values
            elif fields[0] == "cn":
                cn_lines.append(values)
            elif fields[0] == "llr":
                llr_lines.append(values)
            elif fields[0] == "result":
                result = values

    log, status, dec = decode(table, chan, imax, tau)
    d = offsets(log, table["z"], nb)
    mismatches = []
    if len(cn_lines) != len(log):
        mismatches.append(f"layers: model {len(cn_lines)}, here {len(log)}")
    for k, (theta, entries, zstar, writes) in enumerate(log[: len(cn_lines)]):
        flat = [k, d[k], theta] + [v for entry in entries for v in entry]
        flat += zstar + [0] * (nb_max - nb)
        if cn_lines[k] != flat:
            mismatches.append(f"cn write of layer {k}")
        for j, (addr, zj, new) in enumerate(writes):
            if llr_lines[k * nb + j] != [k, j, addr, zj] + new:
                mismatches.append(f"write-back of layer {k} lane {j}")
    if result != list(status) + dec:
        mismatches.append("result")
    for text in mismatches[:10]:
        print("mismatch:", text)
    print(f"{len(log)} layers, status {status}, {len(mismatches)} mismatches")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
