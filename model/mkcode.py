#!/usr/bin/env python3
"""Build an alpha-multiplied quasi-cyclic code table for the decoder."""

import argparse
import json
import random
import sys
from collections import deque

import galois
import numpy as np

GEOMETRY = {32: {"nb": (4, 30), "mb": (3, 4)}, 64: {"nb": (4, 16), "mb": (2, 4)}}


def four_cycles(shift, z):
    """Pairs of block rows and columns that close a length-4 cycle."""
    found = []
    mb, nb = len(shift), len(shift[0])
    for b1 in range(mb):
        for b2 in range(b1 + 1, mb):
            seen = {}
            for j in range(nb):
                diff = (shift[b1][j] - shift[b2][j]) % z
                if diff in seen:
                    found.append((b1, b2, seen[diff], j))
                else:
                    seen[diff] = j
    return found


def pick_shifts(z, nb, mb, rng, tries=20000):
    """s[b][j] = a_b c_j + r_b + o_j mod Z, redrawn until no 4-cycle is left."""
    for _ in range(tries):
        slope = rng.sample(range(z), mb)
        column = rng.sample(range(z), nb)
        row_offset = [rng.randrange(z) for _ in range(mb)]
        col_offset = [rng.randrange(z) for _ in range(nb)]
        shift = [
            [(slope[b] * column[j] + row_offset[b] + col_offset[j]) % z for j in range(nb)]
            for b in range(mb)
        ]
        if not four_cycles(shift, z):
            return shift
    raise SystemExit("mkcode: no shift table without 4-cycles found")


def tanner_girth(shift, z):
    """Exact girth of the Tanner graph by breadth-first search.

    Every circulant is a permutation, so rotating all rows and columns of each
    block by one maps the graph onto itself, and one root per column block
    reaches every cycle.
    """
    mb, nb = len(shift), len(shift[0])
    n_total = nb * z
    adj = [[] for _ in range(n_total + mb * z)]
    for b in range(mb):
        for r in range(z):
            check = n_total + b * z + r
            for j in range(nb):
                col = j * z + (r + shift[b][j]) % z
                adj[check].append(col)
                adj[col].append(check)
    girth = None
    for j in range(nb):
        root = j * z
        dist = {root: 0}
        parent = {root: -1}
        queue = deque([root])
        while queue:
            u = queue.popleft()
            if girth is not None and 2 * dist[u] >= girth:
                break
            for v in adj[u]:
                if v == parent[u]:
                    continue
                if v in dist:
                    length = dist[u] + dist[v] + 1
                    if girth is None or length < girth:
                        girth = length
                else:
                    dist[v] = dist[u] + 1
                    parent[v] = u
                    queue.append(v)
    return girth if girth is not None else 0


def build_h(field, shift, mult, z):
    mb, nb = len(shift), len(shift[0])
    h = field.Zeros((mb * z, nb * z))
    for b in range(mb):
        for r in range(z):
            for j in range(nb):
                col = j * z + (r + shift[b][j]) % z
                h[b * z + r, col] = mult[col]
    return h


def read_shift_file(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append([int(v) for v in line.replace(",", " ").split()])
    if not rows or any(len(row) != len(rows[0]) for row in rows):
        raise SystemExit(f"mkcode: {path} is not a rectangular table of shifts")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--q", type=int, choices=(32, 64), required=True)
    parser.add_argument("--cols", type=int, help="column blocks Nb")
    parser.add_argument("--rows", type=int, help="block rows Mb")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--shift-file", help="explicit shifts, one block row a line")
    parser.add_argument("--mult-offsets", help="comma-separated per-block offsets t_j")
    parser.add_argument("--recover-offset", type=int, default=0, choices=range(8),
                        help="recovery offset of the code, written when nonzero")
    parser.add_argument("--gen", help="also write the null-space generator here")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    q = args.q
    z = q - 1
    rng = random.Random(args.seed)

    if args.shift_file:
        shift = read_shift_file(args.shift_file)
        mb, nb = len(shift), len(shift[0])
        if (args.cols and args.cols != nb) or (args.rows and args.rows != mb):
            raise SystemExit("mkcode: --cols/--rows disagree with the shift file")
        if any(not 0 <= s < z for row in shift for s in row):
            raise SystemExit(f"mkcode: shifts must be 0 to {z - 1}")
    else:
        if not args.cols or not args.rows:
            raise SystemExit("mkcode: --cols and --rows are needed without --shift-file")
        nb, mb = args.cols, args.rows
        shift = None

    low, high = GEOMETRY[q]["nb"]
    if not low <= nb <= high:
        raise SystemExit(f"mkcode: Nb must be {low} to {high} for q = {q}")
    low, high = GEOMETRY[q]["mb"]
    if not low <= mb <= high:
        raise SystemExit(f"mkcode: Mb must be {low} to {high} for q = {q}")
    if shift is None:
        shift = pick_shifts(z, nb, mb, rng)

    if args.mult_offsets:
        offsets = [int(v) for v in args.mult_offsets.split(",")]
        if len(offsets) != nb:
            raise SystemExit("mkcode: --mult-offsets needs one value per column block")
    else:
        offsets = [rng.randrange(q - 1) for _ in range(nb)]

    field = galois.GF(q)
    alpha = field.primitive_element
    mult = [int(alpha ** ((c + offsets[j]) % (q - 1))) for j in range(nb) for c in range(z)]

    h = build_h(field, shift, mult, z)
    rank = int(np.linalg.matrix_rank(h))
    n_total = nb * z
    cycles = four_cycles(shift, z)
    girth = tanner_girth(shift, z)

    command = "model/mkcode.py " + " ".join(sys.argv[1:])
    table = {
        "generated_by": command,
        "q": q,
        "z": z,
        "nb": nb,
        "mb": mb,
        "n": n_total,
        "rank": rank,
        "k": n_total - rank,
        "girth": girth,
        "four_cycles": len(cycles),
        "seed": args.seed,
        "mult_offsets": offsets,
    }
    if args.recover_offset:
        table["recover_offset"] = args.recover_offset
    table |= {
        "shift": shift,
        "mult": mult,
    }
    with open(args.output, "w") as handle:
        handle.write("{\n")
        items = list(table.items())
        for i, (key, value) in enumerate(items):
            tail = "," if i + 1 < len(items) else ""
            if key == "shift":
                rows = ",\n    ".join(json.dumps(row) for row in value)
                handle.write(f'  "{key}": [\n    {rows}\n  ]{tail}\n')
            else:
                handle.write(f'  "{key}": {json.dumps(value)}{tail}\n')
        handle.write("}\n")

    if args.gen:
        gen = h.null_space()
        if gen.shape[0] != n_total - rank or np.any(h @ gen.T):
            raise SystemExit("mkcode: null space does not match the rank")
        with open(args.gen, "w") as handle:
            handle.write(f"# generated by {command}\n")
            handle.write(f"{q} {n_total} {gen.shape[0]}\n")
            for row in np.asarray(gen, dtype=int):
                handle.write(" ".join(str(v) for v in row) + "\n")

    print(
        f"{args.output}: q {q}, Nb {nb}, Mb {mb}, N {n_total}, rank {rank}, "
        f"K {n_total - rank}, rate {(n_total - rank) / n_total:.4f}, girth {girth}, "
        f"4-cycles {len(cycles)}"
    )


if __name__ == "__main__":
    main()
