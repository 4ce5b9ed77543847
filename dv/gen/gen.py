#!/usr/bin/env python3
"""Inputs and SciPy results of the top-level tests, as hex files."""

import argparse
import os
import sys

import numpy as np
import scipy.sparse as sp
from ml_dtypes import bfloat16

ARRAYS = ["b_i_seg", "b_i_crd", "b_k_seg", "b_k_crd", "b_val",
          "c_j_seg", "c_j_crd", "c_k_seg", "c_k_crd", "c_val"]
META_WORDS = 16
VT_BF16 = 0
VT_INT16 = 1
KERNEL_INNER = 0
KERNEL_ADD = 1
KERNEL_MUL = 2
KERNEL_ROW = 3
KERNEL_SPMM = 4
CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


class Job:
    def __init__(self, vtype, b, c, keep_rows=False, keep_cols=False,
                 map_i=None, map_j=None, map_k=None, kernel=KERNEL_INNER):
        self.kernel = kernel
        self.vtype = vtype
        self.b = b.tocsr()
        self.c = c.tocsc()
        self.keep_rows = keep_rows
        self.keep_cols = keep_cols
        self.map_i = map_i
        self.map_j = map_j
        self.map_k = map_k


def draw_values(rng, n, vtype, wide_int=False):
    if vtype == VT_BF16:
        scale = 2.0 ** rng.integers(-6, 7)
        v = (rng.standard_normal(n) * scale).astype(bfloat16)
        zero = v.astype(np.float32) == 0
        v[zero] = bfloat16(1.0)
        return v.astype(np.float64)
    lim = 32767 if wide_int else 300
    v = rng.integers(-lim, lim + 1, n)
    v[v == 0] = 1
    return v.astype(np.float64)


def draw_subnormal(rng, n, kernel):
    """BF16 values whose FP32 products and sums fall at or below the smallest normal, exactly."""
    sign = rng.choice([-1.0, 1.0], n)
    if kernel == KERNEL_ADD:
        # subnormal BF16 inputs, and the two lowest normal binades
        sub = rng.random(n) < 0.75
        v = np.where(sub, rng.integers(1, 128, n), rng.integers(128, 512, n)) * 2.0 ** -133
    else:
        # eight-bit integers times 2^-74..2^-69: products are multiples of 2^-148 below 2^-122
        v = rng.integers(1, 256, n) * 2.0 ** rng.integers(-74, -68, n).astype(np.float64)
    return (sign * v).astype(bfloat16).astype(np.float64)


def draw_matrix(rng, rows, cols, density, vtype, skew=False, wide_int=False):
    target = density * rows * cols
    if skew:
        weights = rng.pareto(1.2, rows) + 0.05
    else:
        weights = rng.random(rows) + 0.5
    counts = np.minimum(np.round(weights / weights.sum() * target).astype(int), cols)
    if counts.sum() == 0 and target > 0.3:
        counts[rng.integers(rows)] = 1
    indptr = np.zeros(rows + 1, dtype=np.int64)
    indptr[1:] = np.cumsum(counts)
    indices = np.concatenate([np.sort(rng.choice(cols, k, replace=False)) for k in counts] or
                             [np.zeros(0, dtype=np.int64)]).astype(np.int64)
    data = draw_values(rng, len(indices), vtype, wide_int)
    return sp.csr_matrix((data, indices, indptr), shape=(rows, cols))


def coord_map(rng, n, top=False):
    """Strictly increasing map of 0..n-1 onto 32-bit coordinates, ending at 0xFFFFFFFF when top."""
    gaps = rng.integers(1, 1 << 20, n).astype(np.int64)
    m = np.cumsum(gaps) - gaps[0]
    if top:
        m = m + (0xFFFFFFFF - m[-1])
    return m


def levels(mat, keep, outer_map, inner_map):
    """Two compressed levels of a CSR matrix (outer rows, inner columns)."""
    mat = mat.tocsr()
    mat.sort_indices()
    lengths = np.diff(mat.indptr)
    rows = np.arange(mat.shape[0]) if keep else np.nonzero(lengths)[0]
    crd_o = rows if outer_map is None else outer_map[rows]
    seg_i = np.concatenate([[0], np.cumsum(lengths[rows])]).astype(np.int64)
    inner = np.concatenate([mat.indices[mat.indptr[r]:mat.indptr[r + 1]] for r in rows] or
                           [np.zeros(0, dtype=np.int64)]).astype(np.int64)
    vals = np.concatenate([mat.data[mat.indptr[r]:mat.indptr[r + 1]] for r in rows] or
                          [np.zeros(0)])
    crd_i = inner if inner_map is None else inner_map[inner]
    seg_o = np.array([0, len(rows)], dtype=np.int64)
    return seg_o, crd_o, seg_i, crd_i, vals


def value_bits(vals, vtype):
    if vtype == VT_BF16:
        return vals.astype(np.float32).astype(bfloat16).view(np.uint16).astype(np.int64)
    return vals.astype(np.int64) & 0xFFFF


def write_words(path, words, digits):
    with open(path, "w") as f:
        for w in words:
            f.write("%0*x\n" % (digits, int(w) & ((1 << (4 * digits)) - 1)))


def write_job(out, index, job):
    b_lv = levels(job.b, job.keep_rows, job.map_i, job.map_k)
    c_lv = levels(job.c.T.tocsr(), job.keep_cols, job.map_j, job.map_k)
    arrays = {
        "b_i_seg": b_lv[0], "b_i_crd": b_lv[1], "b_k_seg": b_lv[2], "b_k_crd": b_lv[3],
        "b_val": value_bits(b_lv[4], job.vtype),
        "c_j_seg": c_lv[0], "c_j_crd": c_lv[1], "c_k_seg": c_lv[2], "c_k_crd": c_lv[3],
        "c_val": value_bits(c_lv[4], job.vtype),
    }
    prefix = os.path.join(out, "j%d_" % index)
    for name in ARRAYS:
        write_words(prefix + name + ".hex", arrays[name], 4 if name.endswith("val") else 8)

    # scipy's product, the magnitude bound and the product count per output element
    b = job.b.tocsr()
    c = job.c.tocsr()
    if job.vtype == VT_BF16:
        x = (b @ c).tocsr()
    else:
        x = (sp.csr_matrix(b, dtype=np.int64) @ sp.csr_matrix(c, dtype=np.int64)).tocsr()
    mag = (abs(b) @ abs(c)).tocsr()
    ones_b = sp.csr_matrix((np.ones(b.nnz, dtype=np.int64), b.indices, b.indptr), shape=b.shape)
    ones_c = sp.csr_matrix((np.ones(c.nnz, dtype=np.int64), c.indices, c.indptr), shape=c.shape)
    cnt = (ones_b @ ones_c).tocsr()
    cnt.sort_indices()
    words = []
    rows_i = job.map_i
    cols_j = job.map_j
    for i in range(cnt.shape[0]):
        for p in range(cnt.indptr[i], cnt.indptr[i + 1]):
            j = cnt.indices[p]
            v = x[i, j]
            if job.vtype == VT_BF16:
                vbits = np.array([v], dtype=np.float64).view(np.int64)[0]
            else:
                vbits = int(v)
            mbits = np.array([mag[i, j]], dtype=np.float64).view(np.int64)[0]
            words += [i if rows_i is None else rows_i[i], j if cols_j is None else cols_j[j],
                      vbits, mbits, cnt.data[p]]
    write_words(prefix + "ref.hex", words, 16)
    meta = [job.vtype] + [len(arrays[n]) for n in ARRAYS] + [len(words) // 5,
                                                             b.shape[0], b.shape[1], c.shape[1], 0]
    return meta


def write_elementwise(out, index, job):
    """X = B + C (union) or B o C (intersection), both stored as rows i then columns j."""
    b = job.b.tocsr()
    c = job.c.tocsr()
    b.sort_indices()
    c.sort_indices()
    b_lv = levels(b, job.keep_rows, None, None)
    c_lv = levels(c, job.keep_cols, None, None)
    arrays = {
        "b_i_seg": b_lv[0], "b_i_crd": b_lv[1], "b_k_seg": b_lv[2], "b_k_crd": b_lv[3],
        "b_val": value_bits(b_lv[4], job.vtype),
        "c_j_seg": c_lv[0], "c_j_crd": c_lv[1], "c_k_seg": c_lv[2], "c_k_crd": c_lv[3],
        "c_val": value_bits(c_lv[4], job.vtype),
    }
    prefix = os.path.join(out, "j%d_" % index)
    for name in ARRAYS:
        write_words(prefix + name + ".hex", arrays[name], 4 if name.endswith("val") else 8)

    # the pattern comes from the stored entries, so a sum that cancels to zero stays an element
    ones_b = sp.csr_matrix((np.ones(b.nnz, dtype=np.int64), b.indices, b.indptr), shape=b.shape)
    ones_c = sp.csr_matrix((np.ones(c.nnz, dtype=np.int64), c.indices, c.indptr), shape=c.shape)
    pattern = (ones_b + ones_c) if job.kernel == KERNEL_ADD else ones_b.multiply(ones_c)
    pattern = sp.csr_matrix(pattern)
    pattern.sort_indices()
    bd = b.toarray()
    cd = c.toarray()
    words = []
    for i in range(pattern.shape[0]):
        for p in range(pattern.indptr[i], pattern.indptr[i + 1]):
            j = pattern.indices[p]
            if job.kernel == KERNEL_ADD:
                v = bd[i, j] + cd[i, j]
                mag = abs(bd[i, j]) + abs(cd[i, j])
                n = int(pattern.data[p])
            else:
                v = bd[i, j] * cd[i, j]
                mag = abs(v)
                n = 1
            if job.vtype == VT_BF16:
                vbits = np.array([v], dtype=np.float64).view(np.int64)[0]
            else:
                vbits = int(v)
            mbits = np.array([mag], dtype=np.float64).view(np.int64)[0]
            words += [i, j, vbits, mbits, n]
    write_words(prefix + "ref.hex", words, 16)
    meta = [job.vtype] + [len(arrays[n]) for n in ARRAYS] + [len(words) // 5,
                                                             b.shape[0], b.shape[1], c.shape[1],
                                                             job.kernel]
    return meta


def write_rowwise(out, index, job):
    """Row-wise SpMSpM (C by rows) or SpMM (C dense, row-major); the C arrays sit in the c_j slots."""
    b = job.b.tocsr()
    c = job.c.tocsr()
    b.sort_indices()
    c.sort_indices()
    b_lv = levels(b, job.keep_rows, None, None)
    empty = np.zeros(0, dtype=np.int64)
    if job.kernel == KERNEL_SPMM:
        c_seg, c_crd, c_vals = empty, empty, c.toarray().reshape(-1)
    else:
        c_seg, c_crd, c_vals = c.indptr.astype(np.int64), c.indices.astype(np.int64), c.data
    arrays = {
        "b_i_seg": b_lv[0], "b_i_crd": b_lv[1], "b_k_seg": b_lv[2], "b_k_crd": b_lv[3],
        "b_val": value_bits(b_lv[4], job.vtype),
        "c_j_seg": c_seg, "c_j_crd": c_crd, "c_k_seg": empty, "c_k_crd": empty,
        "c_val": value_bits(c_vals, job.vtype),
    }
    prefix = os.path.join(out, "j%d_" % index)
    for name in ARRAYS:
        write_words(prefix + name + ".hex", arrays[name], 4 if name.endswith("val") else 8)

    # scipy's product, the magnitude and the product count; SpMM lists every column of a stored row
    if job.vtype == VT_BF16:
        x = (b @ c).toarray()
    else:
        x = (sp.csr_matrix(b, dtype=np.int64) @ sp.csr_matrix(c, dtype=np.int64)).toarray()
    mag = (abs(b) @ abs(c)).toarray()
    ones_b = sp.csr_matrix((np.ones(b.nnz, dtype=np.int64), b.indices, b.indptr), shape=b.shape)
    ones_c = sp.csr_matrix((np.ones(c.nnz, dtype=np.int64), c.indices, c.indptr), shape=c.shape)
    cnt = (ones_b @ ones_c).tocsr()
    cnt.sort_indices()
    cnt_dense = cnt.toarray()
    words = []
    for i in b_lv[1]:
        cols = range(c.shape[1]) if job.kernel == KERNEL_SPMM else cnt.indices[cnt.indptr[i]:cnt.indptr[i + 1]]
        for j in cols:
            if job.vtype == VT_BF16:
                vbits = np.array([x[i, j]], dtype=np.float64).view(np.int64)[0]
            else:
                vbits = int(x[i, j])
            mbits = np.array([mag[i, j]], dtype=np.float64).view(np.int64)[0]
            words += [i, j, vbits, mbits, cnt_dense[i, j]]
    write_words(prefix + "ref.hex", words, 16)
    meta = [job.vtype] + [len(arrays[n]) for n in ARRAYS] + [len(words) // 5,
                                                             b.shape[0], b.shape[1], c.shape[1],
                                                             job.kernel]
    return meta


def draw_heavy(rng, m, k, density, vtype, skew, heavy):
    """B (m x k) sparse, with each row listed in heavy given that many nonzeros."""
    b = draw_matrix(rng, m, k, density, vtype, skew).tolil()
    for row, count in heavy:
        cols = np.sort(rng.choice(k, count, replace=False))
        b[row, :] = 0
        b[row, cols] = draw_values(rng, count, vtype)
    b = b.tocsr()
    b.eliminate_zeros()
    return b


def rowwise_job(rng, vtype, size, density, skew, keep, heavy=(), kernel=KERNEL_ROW, c_density=None):
    """B (m x k) sparse with rows listed in heavy given that many nonzeros; C (k x n) sparse or dense."""
    m, k, n = size
    b = draw_heavy(rng, m, k, density, vtype, skew, heavy)
    if kernel == KERNEL_SPMM:
        c = sp.csr_matrix(draw_values(rng, k * n, vtype).reshape(k, n))
    else:
        c = draw_matrix(rng, k, n, max(density, 0.05) if c_density is None else c_density, vtype,
                        skew)
    return Job(vtype, b, c, keep, keep, kernel=kernel)


def elementwise_job(rng, kernel, vtype, size, density, keep, wide_int=False):
    m, n = size
    b = draw_matrix(rng, m, n, density, vtype, bool(rng.integers(2)), wide_int)
    c = draw_matrix(rng, m, n, density, vtype, bool(rng.integers(2)), wide_int)
    return Job(vtype, b, c, keep, keep, kernel=kernel)


def measure_spmm(rng, rows, k, n, density, gathered):
    """BF16 SpMM with round(density x rows x k) nonzeros of B at uniform places, C dense."""
    import gen_gather
    nnz = int(round(density * rows * k))
    flat = np.sort(rng.choice(rows * k, nnz, replace=False))
    b = sp.csr_matrix((draw_values(rng, nnz, VT_BF16), (flat // k, flat % k)), shape=(rows, k))
    c = draw_values(rng, k * n, VT_BF16).reshape(k, n)
    if gathered:
        return gen_gather.GatherJob(gen_gather.KERNEL_GSPMM, VT_BF16, b, [c], False)
    return Job(VT_BF16, b, sp.csr_matrix(c), False, False, kernel=KERNEL_SPMM)


class DeepJob:
    """A four-level compressed tensor, its levels in the ten input slots: level 0 in b_i, level 1
    in b_k, level 2 in c_j, level 3 and its values in c_k and c_val. The reference lists every
    stored element of level 3 under its level 2 coordinate, with the square of its value."""

    def __init__(self, rng, vtype, dims, density, empty_share, lead_empty=False):
        self.vtype = vtype
        self.kernel = KERNEL_INNER
        self.segs = []
        self.crds = []
        fibers = 1
        # with lead_empty, every level-0 element after the first leads down its first children
        # to an empty level-3 fiber, so that S2 is followed by S0 at the level-3 scanner
        lead = [False]
        for level, dim in enumerate(dims):
            seg = [0]
            crd = []
            child_lead = []
            for f in range(fibers):
                forced = lead_empty and level > 0 and lead[f]
                if forced and level == 3:
                    count = 0
                elif level > 0 and not forced and rng.random() < empty_share:
                    count = 0
                else:
                    count = max(2 if lead_empty and level == 0 else 1, int(rng.binomial(dim, density)))
                picks = sorted(rng.choice(dim, min(count, dim), replace=False).tolist())
                crd += picks
                seg.append(len(crd))
                child_lead += [(e >= 1) if level == 0 else (lead[f] and e == 0) for e in range(len(picks))]
            self.segs.append(np.array(seg, dtype=np.int64))
            self.crds.append(np.array(crd, dtype=np.int64))
            fibers = len(crd)
            lead = child_lead
        if vtype == VT_BF16:
            self.vals = draw_values(rng, fibers, vtype)
        else:
            self.vals = rng.integers(-180, 181, fibers).astype(np.float64)
            self.vals[self.vals == 0] = 1

    def write(self, out, index):
        arrays = {
            "b_i_seg": self.segs[0], "b_i_crd": self.crds[0],
            "b_k_seg": self.segs[1], "b_k_crd": self.crds[1], "b_val": np.zeros(0, dtype=np.int64),
            "c_j_seg": self.segs[2], "c_j_crd": self.crds[2],
            "c_k_seg": self.segs[3], "c_k_crd": self.crds[3],
            "c_val": value_bits(self.vals, self.vtype),
        }
        prefix = os.path.join(out, "j%d_" % index)
        for name in ARRAYS:
            write_words(prefix + name + ".hex", arrays[name], 4 if name.endswith("val") else 8)
        words = []
        seg3 = self.segs[3]
        for p, k in enumerate(self.crds[2]):
            for q in range(seg3[p], seg3[p + 1]):
                v = self.vals[q] * self.vals[q]
                if self.vtype == VT_BF16:
                    vbits = np.array([v], dtype=np.float64).view(np.int64)[0]
                else:
                    vbits = int(v)
                mbits = np.array([abs(v)], dtype=np.float64).view(np.int64)[0]
                words += [int(k), int(self.crds[3][q]), vbits, mbits, 1]
        write_words(prefix + "ref.hex", words, 16)
        return [self.vtype] + [len(arrays[n]) for n in ARRAYS] + [len(words) // 5, len(self.crds[0]),
                                                                 len(self.crds[1]), len(self.crds[2]),
                                                                 KERNEL_INNER]


class CrowdJob:
    """INT16 arrays for a graph that keeps every client of one tile busy: B has many stored rows,
    every fourth holding three columns below cols, C's j level is one long fiber, C's k level a
    long fiber that no scanner reads, and C's values a long dense run."""

    def __init__(self, rng, rows, length, values, ballast, cols):
        self.vtype = VT_INT16
        self.kernel = KERNEL_INNER
        self.rows = rows
        self.length = length
        self.cols = cols
        b_k_seg = [0]
        b_k_crd = []
        for r in range(rows):
            if r % 4 == 3:
                b_k_crd += sorted(rng.choice(cols, 3, replace=False).tolist())
            b_k_seg.append(len(b_k_crd))
        b_val = rng.integers(-100, 101, len(b_k_crd))
        c_val = rng.integers(-100, 101, values)
        self.arrays = {
            "b_i_seg": np.array([0, rows]), "b_i_crd": np.arange(rows),
            "b_k_seg": np.array(b_k_seg), "b_k_crd": np.array(b_k_crd),
            "b_val": value_bits(b_val, VT_INT16),
            "c_j_seg": np.array([0, length]), "c_j_crd": np.arange(length),
            "c_k_seg": np.array([0, ballast]), "c_k_crd": np.arange(ballast),
            "c_val": value_bits(c_val, VT_INT16),
        }

    def write(self, out, index):
        prefix = os.path.join(out, "j%d_" % index)
        for name in ARRAYS:
            write_words(prefix + name + ".hex", self.arrays[name], 4 if name.endswith("val") else 8)
        write_words(prefix + "ref.hex", [], 16)
        return [self.vtype] + [len(self.arrays[n]) for n in ARRAYS] + [0, self.rows, self.length, self.cols,
                                                                        KERNEL_INNER]


def fp32_special_job():
    """BF16 operands whose inner products are the FP32 special results, one output per row:
    the largest subnormal, +0 by exact cancellation, -0, +inf and -inf by overflow, NaN from
    inf x 0 and from a NaN operand."""
    pairs = [
        [(1.0, 2.0 ** -126), (2.0 ** -75, -2.0 ** -74)],
        [(1.5, 2.0), (-1.5, 2.0)],
        [(-1.0, 0.0)],
        [(2.0 ** 100, 2.0 ** 100)],
        [(-2.0 ** 100, 2.0 ** 100)],
        [(np.inf, 0.0)],
        [(np.nan, 1.0)],
    ]
    rows = len(pairs)
    inner = sum(len(p) for p in pairs)
    b_data, b_ind, b_ptr = [], [], [0]
    c_data, c_row, c_col = [], [], []
    k = 0
    for i, products in enumerate(pairs):
        for a, c in products:
            b_data.append(a)
            b_ind.append(k)
            c_data.append(c)
            c_row.append(k)
            c_col.append(i)
            k += 1
        b_ptr.append(len(b_data))
    b = sp.csr_matrix((np.array(b_data), np.array(b_ind), np.array(b_ptr)), shape=(rows, inner))
    order = np.argsort(np.array(c_col) * inner + np.array(c_row), kind="stable")
    c_ptr = np.zeros(rows + 1, dtype=np.int64)
    for col in c_col:
        c_ptr[col + 1] += 1
    c = sp.csc_matrix((np.array(c_data)[order], np.array(c_row)[order], np.cumsum(c_ptr)),
                      shape=(inner, rows))
    return Job(VT_BF16, b, c, True, True)


def parse_case_file(path):
    vtype = VT_BF16
    keep_rows = keep_cols = False
    mats = {}
    cur = None
    with open(path) as f:
        for line in f:
            line = line.split("#")[0].split()
            if not line:
                continue
            if line[0] == "vtype":
                vtype = VT_BF16 if line[1] == "bf16" else VT_INT16
            elif line[0] == "keep_rows":
                keep_rows = line[1] == "1"
            elif line[0] == "keep_cols":
                keep_cols = line[1] == "1"
            elif line[0] in ("B", "C"):
                cur = line[0]
                mats[cur] = [int(line[1]), int(line[2]), [], [], []]
            else:
                mats[cur][2].append(int(line[0]))
                mats[cur][3].append(int(line[1]))
                mats[cur][4].append(float(line[2]))
    built = {}
    for name, (r, c, ri, ci, v) in mats.items():
        v = np.array(v, dtype=np.float64)
        if vtype == VT_BF16:
            v = v.astype(bfloat16).astype(np.float64)
        built[name] = sp.csr_matrix((v, (ri, ci)), shape=(r, c))
    return [Job(vtype, built["B"], built["C"], keep_rows, keep_cols)]


def random_job(rng, vtype=None, size=None, density=None, skew=None, keep=None, wide_int=False):
    vtype = rng.integers(2) if vtype is None else vtype
    m, k, n = size if size is not None else (int(rng.integers(1, 48)), int(rng.integers(1, 160)),
                                             int(rng.integers(1, 48)))
    if density is None:
        density = 10.0 ** rng.uniform(-4, np.log10(0.4))
    db, dc = (density, density) if np.isscalar(density) else density
    skew = bool(rng.integers(2)) if skew is None else skew
    keep = bool(rng.integers(2)) if keep is None else keep
    b = draw_matrix(rng, m, k, db, vtype, skew, wide_int)
    c = draw_matrix(rng, n, k, dc, vtype, skew, wide_int).T
    return Job(vtype, b, c, keep, keep)


def build_case(name, rng):
    import gen_bv
    import gen_mttkrp
    if name in gen_bv.CASES:
        return gen_bv.build_case(name, rng)
    if name in gen_mttkrp.CASES:
        return gen_mttkrp.build_case(name, rng)
    path = os.path.join(CASE_DIR, name + ".txt")
    if os.path.exists(path):
        return parse_case_file(path)
    if name in ("spmm_measure", "spmm_measure_gather"):
        # B at 0.01 %, 0.1 % and 1 % with about 205 nonzeros, N = 64; C in half a tile (K = 128)
        # or gathered from memory (K = 4096)
        k = 4096 if name.endswith("gather") else 128
        return [measure_spmm(rng, int(round(205 / (d * k))), k, 64, d, k == 4096)
                for d in (0.0001, 0.001, 0.01)]
    if name.split("_")[0] in ("gspmm", "gsddmm", "gmix", "gmeasure", "gmask"):
        import gen_gather
        return gen_gather.build_case(name, rng)
    if name == "random":
        jobs = [random_job(rng, vtype=0, size=(16, 64, 16), density=0.2)]
        jobs += [random_job(rng, vtype=1, size=(24, 96, 20), density=0.1, wide_int=True)]
        jobs += [random_job(rng, density=d) for d in (0.0001, 0.001, 0.01, 0.05, 0.3)]
        jobs += [random_job(rng) for _ in range(3)]
        jobs += [random_job(rng, size=(64, 256, 48), density=0.02, skew=True)]
        return jobs
    if name == "closure":
        # four-level tensors, element-wise and inner-product operands for the stream error cases,
        # FP32 special results, and a row-wise job
        import warnings
        warnings.simplefilter("ignore")
        jobs = [DeepJob(rng, VT_BF16, (6, 5, 6, 12), 0.4, 0.25),
                DeepJob(rng, VT_INT16, (4, 6, 5, 9), 0.5, 0.4),
                elementwise_job(rng, KERNEL_ADD, VT_BF16, (16, 40), 0.04, False),
                fp32_special_job(),
                random_job(rng, vtype=0, size=(16, 60, 14), density=0.2),
                elementwise_job(rng, KERNEL_MUL, VT_INT16, (16, 40), 0.3, False, wide_int=True),
                rowwise_job(rng, VT_BF16, (10, 40, 24), 0.15, False, False)]
        return jobs
    if name == "deep_lead":
        # four-level tensors whose later level-0 elements each open with an empty level-3 fiber
        return [DeepJob(rng, VT_BF16, (5, 5, 6, 12), 0.4, 0.2, lead_empty=True),
                DeepJob(rng, VT_INT16, (4, 6, 5, 9), 0.5, 0.3, lead_empty=True)]
    if name == "tile_nine":
        return [CrowdJob(rng, 800, 1200, 2400, 1200, 64)]
    if name == "single":
        return [random_job(rng, vtype=0, size=(20, 80, 18), density=0.15)]
    if name == "fork_big":
        # an output of about 3,500 elements made quickly, so that a write hold fills the output
        # region and the class's staging buffers well within the hold; then a small job
        return [random_job(rng, vtype=0, size=(64, 3, 64), density=0.7),
                random_job(rng, vtype=0, size=(20, 80, 18), density=0.15)]
    if name == "pair":
        return [random_job(rng, vtype=0, size=(20, 80, 18), density=0.15),
                random_job(rng, vtype=1, size=(18, 70, 22), density=0.12)]
    if name == "multi":
        return [random_job(rng, size=(int(rng.integers(8, 40)), int(rng.integers(32, 200)),
                                      int(rng.integers(8, 40))), density=0.08) for _ in range(6)]
    if name == "zero":
        z = random_job(rng, vtype=0, size=(12, 40, 10), density=0.2, keep=True)
        jobs = [Job(0, sp.csr_matrix((12, 40)), z.c, True, True),
                Job(0, z.b, sp.csr_matrix((40, 10)), True, True),
                Job(1, sp.csr_matrix((12, 40)), sp.csr_matrix((40, 10)), False, False),
                Job(0, sp.csr_matrix((12, 40)), z.c, False, False)]
        return jobs
    if name == "empty_fibers":
        jobs = []
        for vt in (0, 1):
            j = random_job(rng, vtype=vt, size=(40, 60, 40), density=0.01, keep=True)
            jobs.append(j)
        return jobs
    if name == "max_coord":
        jobs = []
        for vt in (0, 1):
            j = random_job(rng, vtype=vt, size=(10, 50, 12), density=0.3, keep=True)
            j.map_i = coord_map(rng, 10, True)
            j.map_j = coord_map(rng, 12, True)
            j.map_k = coord_map(rng, 50, True)
            jobs.append(j)
        return jobs
    if name == "region_edge":
        # every level's coordinate array fills whole 32-byte lines (8 entries)
        jobs = []
        for vt in (0, 1):
            m, k, n = 8, 64, 8
            b = sp.csr_matrix((draw_values(rng, 64, vt), (np.repeat(np.arange(8), 8),
                               np.tile(np.arange(0, 64, 8), 8) + np.repeat(np.arange(8), 8) % 8)),
                              shape=(m, k))
            c = sp.csr_matrix((draw_values(rng, 128, vt), (np.tile(np.arange(0, 64, 4), 8),
                               np.repeat(np.arange(8), 16))), shape=(k, n))
            jobs.append(Job(vt, b, c, True, True))
        return jobs
    if name == "int_random":
        jobs = [random_job(rng, vtype=VT_INT16, size=(20, 120, 24), density=0.1, wide_int=True)]
        jobs += [random_job(rng, vtype=VT_INT16, density=d, wide_int=True) for d in (0.002, 0.05, 0.3)]
        jobs += [random_job(rng, vtype=VT_INT16, size=(32, 64, 32), density=0.15, skew=True)]
        return jobs
    if name in ("ew_add", "ew_mul"):
        kernel = KERNEL_ADD if name == "ew_add" else KERNEL_MUL
        return [elementwise_job(rng, kernel, VT_BF16, (24, 40), 0.2, False),
                elementwise_job(rng, kernel, VT_INT16, (30, 50), 0.15, True, wide_int=True),
                elementwise_job(rng, kernel, VT_BF16, (16, 300), 0.05, True),
                elementwise_job(rng, kernel, VT_INT16, (40, 20), 0.01, False)]
    if name in ("rw_bf16", "rw_int"):
        # some output rows sum more than 8 and more than 64 partial fibers
        vt = VT_BF16 if name == "rw_bf16" else VT_INT16
        jobs = [rowwise_job(rng, vt, (16, 160, 24), 0.02, True, True, heavy=((3, 12), (7, 100)),
                            c_density=0.25)]
        jobs += [rowwise_job(rng, vt, (12, 120, 32), d, bool(rng.integers(2)), bool(rng.integers(2)))
                 for d in (0.0005, 0.005, 0.05, 0.3)]
        jobs += [rowwise_job(rng, vt, (6, 96, 300), 0.02, True, False, heavy=((0, 70), (5, 9)))]
        return jobs
    if name == "rw_zero":
        z = rowwise_job(rng, VT_BF16, (12, 40, 10), 0.2, False, True)
        return [Job(VT_BF16, sp.csr_matrix((12, 40)), z.c, True, True, kernel=KERNEL_ROW),
                Job(VT_BF16, z.b, sp.csr_matrix((40, 10)), True, True, kernel=KERNEL_ROW),
                Job(VT_INT16, sp.csr_matrix((12, 40)), sp.csr_matrix((40, 10)), False, False,
                    kernel=KERNEL_ROW),
                Job(VT_BF16, sp.csr_matrix((12, 40)), z.c, False, False, kernel=KERNEL_ROW)]
    if name.startswith("spmm_"):
        # C in the level buffer: K x N BF16 values in half a tile
        n = int(name.split("_")[1])
        k = {64: 128, 128: 64, 512: 16}[n]
        return [rowwise_job(rng, VT_BF16, (20, k, n), 0.1, True, True, heavy=((2, k),),
                            kernel=KERNEL_SPMM),
                rowwise_job(rng, VT_INT16, (12, k, n), 0.05, False, False, kernel=KERNEL_SPMM)]
    if name == "wbw_512":
        # dense 512-column rows of C from several clusters at once, for the write path
        return [rowwise_job(rng, VT_BF16, (14, 16, 512), 0.15, False, True, kernel=KERNEL_SPMM),
                rowwise_job(rng, VT_BF16, (12, 16, 512), 0.2, True, True, heavy=((5, 16),),
                            kernel=KERNEL_SPMM),
                rowwise_job(rng, VT_INT16, (10, 16, 512), 0.15, False, False, kernel=KERNEL_SPMM),
                rowwise_job(rng, VT_BF16, (8, 16, 512), 0.1, False, True, kernel=KERNEL_SPMM)]
    if name == "subnormal":
        jobs = [random_job(rng, vtype=VT_BF16, size=(16, 64, 16), density=0.25, keep=False),
                random_job(rng, vtype=VT_BF16, size=(8, 200, 8), density=0.5, keep=True),
                elementwise_job(rng, KERNEL_ADD, VT_BF16, (24, 60), 0.25, False),
                elementwise_job(rng, KERNEL_MUL, VT_BF16, (24, 60), 0.3, True)]
        for job in jobs:
            job.b.data = draw_subnormal(rng, job.b.nnz, job.kernel)
            job.c.data = draw_subnormal(rng, job.c.nnz, job.kernel)
        return jobs
    if name == "drain_tile":
        # element-wise add with C zero, so that writer 1 gets exactly the rows of B, each of 4, 5, 6
        # or 7 elements
        m, n = 512, 64
        jobs = []
        for r in (4, 5, 6, 7):
            counts = np.full(m, r)
            rows = np.repeat(np.arange(m), counts)
            cols = np.concatenate([np.sort(rng.choice(n, k, replace=False)) for k in counts])
            b = sp.csr_matrix((draw_values(rng, len(rows), VT_BF16), (rows, cols)), shape=(m, n))
            jobs.append(Job(VT_BF16, b, sp.csr_matrix((m, n)), True, True, kernel=KERNEL_ADD))
        return jobs
    if name == "urgent":
        # long fills and short compute keep the read engine busy, then one small urgent job
        return [random_job(rng, vtype=0, size=(4, 7000, 4), density=0.15, skew=False, keep=True)
                for _ in range(3)] + [random_job(rng, vtype=0, size=(8, 32, 8), density=0.3)]
    if name == "isolation":
        # six normal jobs whose fills are long beside their compute, a small urgent job, and an
        # urgent job with four long fill streams
        return [random_job(rng, vtype=0, size=(1, 30000, 1), density=0.2, skew=False, keep=True)
                for _ in range(6)] + [random_job(rng, vtype=0, size=(8, 32, 8), density=0.3),
                                      random_job(rng, vtype=0, size=(1, 16000, 1), density=0.25,
                                                 skew=False, keep=True)]
    raise SystemExit("unknown case %s" % name)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--case", required=True)
    args = ap.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    jobs = build_case(args.case, rng)
    meta = [len(jobs)] + [0] * (META_WORDS - 1)
    for idx, job in enumerate(jobs):
        if hasattr(job, "write"):
            m = job.write(args.out, idx)
        elif job.kernel in (6, 7):
            import gen_gather
            m = gen_gather.write_job(args.out, idx, job, ARRAYS)
        elif job.kernel == KERNEL_INNER:
            m = write_job(args.out, idx, job)
        elif job.kernel in (KERNEL_ROW, KERNEL_SPMM):
            m = write_rowwise(args.out, idx, job)
        else:
            m = write_elementwise(args.out, idx, job)
        if hasattr(job, "bv_level"):
            import gen_bv
            m = gen_bv.finish_job(args.out, idx, job, m)
        meta += m + [0] * (META_WORDS - len(m))
    write_words(os.path.join(args.out, "meta.hex"), meta, 8)
    return 0


if __name__ == "__main__":
    sys.exit(main())
