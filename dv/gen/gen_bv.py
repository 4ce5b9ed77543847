"""Bitvector cases: jobs of the other kernels with one input level stored as a mask, or with
X's j level written as one."""

import os

import numpy as np
import scipy.sparse as sp

from gen import (ARRAYS, KERNEL_ADD, KERNEL_INNER, KERNEL_MUL, VT_BF16, VT_INT16, Job, draw_matrix,
                 draw_values, write_words)

CASES = ("bv_mul", "bv_add", "bv_spmspm", "bv_sddmm", "bv_err", "bv_corner")
NO_LEVEL = 0xFFFFFFFF


def mask_entries(seg, crd, dim):
    """Mask array of a level as 32-bit entries, two a word: fiber r in words r x W to r x W + W - 1."""
    words = (dim + 63) // 64
    fibers = len(seg) - 1
    mask = np.zeros(fibers * words, dtype=object)
    for r in range(fibers):
        for c in crd[seg[r]:seg[r + 1]]:
            c = int(c)
            mask[r * words + c // 64] |= 1 << (c % 64)
    out = []
    for w in mask:
        out += [int(w) & 0xFFFFFFFF, int(w) >> 32]
    return np.array(out, dtype=np.int64)


def read_words(path):
    if not os.path.exists(path):
        return np.zeros(0, dtype=np.int64)
    with open(path) as f:
        return np.array([int(line, 16) for line in f if line.strip()], dtype=np.int64)


def finish_job(out, index, job, meta):
    """Stores the job's mask level in place of its coordinates and writes the job's bitvector fields."""
    prefix = os.path.join(out, "j%d_" % index)
    level = NO_LEVEL
    if job.bv_level is not None:
        level = ARRAYS.index(job.bv_level + "_crd")
        seg = read_words(prefix + job.bv_level + "_seg.hex")
        crd = read_words(prefix + job.bv_level + "_crd.hex")
        if len(crd) and crd.max() >= job.bv_dim:
            raise SystemExit("bitvector level of job %d has a coordinate past DIM %d" % (index, job.bv_dim))
        mask = mask_entries(seg, crd, job.bv_dim)
        write_words(prefix + job.bv_level + "_crd.hex", mask, 8)
        meta[1 + level] = len(mask)
    write_words(prefix + "bv.hex", [level, job.bv_dim, job.bv_out_dim], 8)
    return meta


def bv(job, level=None, dim=0, out_dim=0):
    job.bv_level = level
    job.bv_dim = dim
    job.bv_out_dim = out_dim
    return job


def with_rows(rng, mat, rows, vtype):
    """mat with each (row, columns) of rows replacing that row's nonzeros."""
    m = mat.tolil()
    for r, cols in rows:
        m[r, :] = 0
        if len(cols):
            m[r, list(cols)] = draw_values(rng, len(cols), vtype)
    m = m.tocsr()
    m.eliminate_zeros()
    m.sort_indices()
    return m


def partner(rng, b, density, vtype, share=0.6):
    """An operand drawn at density that also holds about share of b's nonzeros, so that an
    intersection with b is not empty at wide DIM."""
    c = draw_matrix(rng, b.shape[0], b.shape[1], density, vtype, bool(rng.integers(2))).tolil()
    coo = b.tocoo()
    keep = rng.random(coo.nnz) < share
    if keep.any():
        c[coo.row[keep], coo.col[keep]] = draw_values(rng, int(keep.sum()), vtype)
    c = c.tocsr()
    c.eliminate_zeros()
    return c


def mul_job(rng, vtype, rows, dim, density, special=(), skew=True):
    """B o C with B's column level as a mask: rows in special get the listed columns."""
    b = draw_matrix(rng, rows, dim, density, vtype, skew)
    b = with_rows(rng, b, special, vtype)
    c = partner(rng, b, density, vtype)
    return bv(Job(vtype, b, c, True, True, kernel=KERNEL_MUL), "b_k", dim)


def build_case(name, rng):
    if name == "bv_mul":
        # DIM 1, 64, 65, 4,096 and 65,536; each mask array fills its region's last word
        return [mul_job(rng, VT_BF16, 8, 1, 0.5),
                mul_job(rng, VT_INT16, 12, 64, 0.2, special=((3, [63]), (5, range(64)), (7, []))),
                mul_job(rng, VT_BF16, 10, 65, 0.1, special=((0, range(65)), (4, [64]), (9, []))),
                mul_job(rng, VT_INT16, 6, 4096, 0.01, special=((1, [4095]), (2, range(4096)), (4, []))),
                mul_job(rng, VT_BF16, 4, 65536, 0.0005, special=((0, [65535]), (2, []))),
                mul_job(rng, VT_BF16, 16, 200, 0.3, skew=False)]
    if name == "bv_add":
        jobs = []
        for vtype, rows, dim, density in ((VT_BF16, 8, 256, 0.1), (VT_INT16, 1000, 4096, 0.0004)):
            b = draw_matrix(rng, rows, dim, density, vtype, True)
            c = draw_matrix(rng, rows, dim, density, vtype, True)
            jobs.append(bv(Job(vtype, b, c, False, False, kernel=KERNEL_ADD), out_dim=dim))
        one = sp.csr_matrix(([1.5], ([0], [40000])), shape=(1, 65536))
        jobs.append(bv(Job(VT_BF16, one, sp.csr_matrix((1, 65536)), False, False, kernel=KERNEL_ADD),
                       out_dim=65536))
        return jobs
    if name == "bv_spmspm":
        jobs = []
        for vtype, (m, k, n), density in ((VT_BF16, (16, 256, 14), 0.3), (VT_INT16, (12, 200, 10), 0.3),
                                          (VT_BF16, (24, 1000, 20), 0.01), (VT_INT16, (20, 1500, 16), 0.01)):
            b = draw_matrix(rng, m, k, density, vtype, True)
            c = draw_matrix(rng, n, k, density, vtype, True).T
            jobs.append(bv(Job(vtype, b, c, True, False, kernel=KERNEL_INNER), "b_k", k))
        return jobs
    if name == "bv_sddmm":
        import gen_gather
        jobs = [gen_gather.sddmm_job(rng, VT_BF16, 24, 40, 64, 0.1, empty_rows=(1, 5)),
                gen_gather.sddmm_job(rng, VT_INT16, 12, 130, 32, 0.08, empty_rows=(0, 7)),
                gen_gather.sddmm_job(rng, VT_BF16, 8, 64, 32, 0.2, empty_rows=(3,))]
        for job in jobs:
            bv(job, "b_k", job.b.shape[1])
        return jobs
    if name == "bv_err":
        # one level at DIM 200 for the copy graphs of the error jobs, and an element-wise job
        b = draw_matrix(rng, 8, 200, 0.08, VT_BF16, True)
        b = with_rows(rng, b, ((2, [10, 150, 199]), (5, [])), VT_BF16)
        jobs = [bv(Job(VT_BF16, b, b.copy(), True, True, kernel=KERNEL_MUL), "b_k", 200)]
        jobs.append(mul_job(rng, VT_INT16, 8, 64, 0.2))
        return jobs
    if name == "bv_corner":
        b = draw_matrix(rng, 8, 130, 0.1, VT_BF16, True)
        b = with_rows(rng, b, ((0, []), (3, range(130)), (6, [129])), VT_BF16)
        jobs = [bv(Job(VT_BF16, b, b.copy(), True, True, kernel=KERNEL_MUL), "b_k", 130)]
        for dim in (1, 64, 65, 65536):
            rows = 4 if dim == 65536 else 8
            b = draw_matrix(rng, rows, dim, min(0.5, 40.0 / dim), VT_INT16, True)
            b = with_rows(rng, b, ((rows - 1, [dim - 1]), (1, [])), VT_INT16)
            jobs.append(bv(Job(VT_INT16, b, b.copy(), True, True, kernel=KERNEL_MUL), "b_k", dim))
        return jobs
    raise SystemExit("unknown bitvector case %s" % name)
