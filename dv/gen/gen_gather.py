"""Gathered SpMM and SDDMM cases: the dense operands stay in memory and are read by rows."""

import os

import numpy as np
import scipy.sparse as sp

from gen import VT_BF16, VT_INT16, draw_heavy, draw_matrix, draw_values, levels, value_bits, write_words

KERNEL_GSPMM = 6
KERNEL_GSDDMM = 7
KERNELS = (KERNEL_GSPMM, KERNEL_GSDDMM)


class GatherJob:
    def __init__(self, kernel, vtype, b, dense, keep):
        self.kernel = kernel
        self.vtype = vtype
        self.b = b.tocsr()
        self.b.sort_indices()
        self.dense = dense
        self.keep = keep


def spmm_job(rng, vtype, m, k, n, density, skew, keep, heavy=()):
    """B (m x k) sparse, C (k x n) dense; only the rows of C that B references are drawn."""
    b = draw_heavy(rng, m, k, density, vtype, skew, heavy)
    c = np.zeros((k, n))
    used = np.unique(b.indices)
    if len(used):
        c[used] = draw_values(rng, len(used) * n, vtype).reshape(len(used), n)
    return GatherJob(KERNEL_GSPMM, vtype, b, [c], keep)


def sddmm_job(rng, vtype, i, j, k, density, empty_rows=(), zero=False):
    """Mask M (i x j) sparse, A (i x k) and B (j x k) dense; mask rows in empty_rows are stored empty."""
    if zero:
        m = sp.csr_matrix((i, j))
    else:
        m = draw_matrix(rng, i, j, density, vtype, bool(rng.integers(2))).tolil()
        for r in empty_rows:
            m[r, :] = 0
        m = m.tocsr()
        m.eliminate_zeros()
    a = np.zeros((i, k))
    bt = np.zeros((j, k))
    rows_a = np.unique(np.nonzero(np.diff(m.indptr))[0])
    rows_b = np.unique(m.indices)
    if len(rows_a):
        a[rows_a] = draw_values(rng, len(rows_a) * k, vtype).reshape(len(rows_a), k)
    if len(rows_b):
        bt[rows_b] = draw_values(rng, len(rows_b) * k, vtype).reshape(len(rows_b), k)
    return GatherJob(KERNEL_GSDDMM, vtype, m, [a, bt], True)


def sddmm_even_job(rng, vtype, i, j, k, per_row):
    """As sddmm_job, with exactly per_row nonzeros in every mask row."""
    indices = np.concatenate([np.sort(rng.choice(j, per_row, replace=False)) for _ in range(i)])
    indptr = np.arange(i + 1) * per_row
    data = draw_values(rng, i * per_row, vtype)
    m = sp.csr_matrix((data, indices, indptr), shape=(i, j))
    a = draw_values(rng, i * k, vtype).reshape(i, k)
    bt = np.zeros((j, k))
    rows_b = np.unique(m.indices)
    bt[rows_b] = draw_values(rng, len(rows_b) * k, vtype).reshape(len(rows_b), k)
    return GatherJob(KERNEL_GSDDMM, vtype, m, [a, bt], True)


def build_case(name, rng):
    kind, size = name.split("_")
    size = int(size)
    if kind == "gspmm":
        if size == 64:
            return [spmm_job(rng, VT_BF16, 24, 4096, 64, 0.003, True, True, heavy=((3, 300),)),
                    spmm_job(rng, VT_INT16, 16, 4096, 64, 0.001, False, False),
                    spmm_job(rng, VT_BF16, 40, 4096, 64, 0.0002, True, True),
                    spmm_job(rng, VT_BF16, 8, 512, 64, 0.1, False, False)]
        if size == 128:
            return [spmm_job(rng, VT_BF16, 16, 2048, 128, 0.004, True, True, heavy=((5, 90),)),
                    spmm_job(rng, VT_INT16, 12, 1024, 128, 0.01, False, True)]
        if size == 512:
            return [spmm_job(rng, VT_BF16, 6, 4096, 512, 0.002, True, True, heavy=((1, 24),)),
                    spmm_job(rng, VT_INT16, 4, 8192, 512, 0.0008, False, False)]
    if kind == "gsddmm":
        jobs = [sddmm_job(rng, VT_BF16, 24 if size < 512 else 12, 40 if size < 512 else 20, size,
                          0.1, empty_rows=(1, 5)),
                sddmm_job(rng, VT_INT16, 12, 16, size, 0.15, empty_rows=(0,))]
        if size == 64:
            jobs += [sddmm_job(rng, VT_BF16, 8, 8, size, 0.0, zero=True),
                     sddmm_job(rng, VT_INT16, 6, 9, size, 0.0, zero=True)]
            jobs[-2].keep = False
        return jobs
    if kind == "gmix":
        # SpMM BF16 and INT16, SDDMM BF16 (its row 0 reaching past the mask's rows) and INT16
        return [spmm_job(rng, VT_BF16, 10, 4096, 64, 0.004, False, True),
                spmm_job(rng, VT_INT16, 8, 4096, 64, 0.003, False, False),
                sddmm_job(rng, VT_BF16, 8, 40, 64, 0.2, empty_rows=(2,)),
                sddmm_job(rng, VT_INT16, 6, 10, 64, 0.25)]
    if kind == "gmeasure":
        # long rows of B for the rate figures, N = 64 then N = 512; then SDDMM at K = 64 and 32,
        # the K = 32 mask twice as wide, so that both jobs run about as long
        return [spmm_job(rng, VT_BF16, 8, 4096, 64, 0.01, False, False),
                spmm_job(rng, VT_BF16, 4, 4096, 512, 0.003, False, False),
                sddmm_job(rng, VT_BF16, 48, 64, 64, 0.1),
                sddmm_job(rng, VT_BF16, 48, 128, 32, 0.1)]
    if kind == "gmask":
        # SDDMM at K = 32 with 4, 5 and 8 nonzeros in every mask row, about 600 row pairs each
        return [sddmm_even_job(rng, VT_BF16, 600 // n, 128, 32, n) for n in (4, 5, 8)]
    raise SystemExit("unknown gather case %s" % name)


def product_words(job):
    """SciPy's result, magnitude and rounding count for every output element."""
    b = job.b
    words = []
    stored = np.arange(b.shape[0]) if job.keep else np.nonzero(np.diff(b.indptr))[0]
    if job.kernel == KERNEL_GSPMM:
        c = job.dense[0]
        if job.vtype == VT_BF16:
            x = b @ c
        else:
            x = sp.csr_matrix(b, dtype=np.int64) @ c.astype(np.int64)
        mag = abs(b) @ abs(c)
        for i in stored:
            n = b.indptr[i + 1] - b.indptr[i]
            for j in range(c.shape[1]):
                words += [i, j, value_word(x[i, j], job.vtype), float_word(mag[i, j]), n]
        return words

    # SDDMM: the K products of a row pair, then the multiply by the mask value
    a, bt = job.dense
    k = a.shape[1]
    for i in stored:
        for p in range(b.indptr[i], b.indptr[i + 1]):
            j = b.indices[p]
            mv = b.data[p]
            if job.vtype == VT_BF16:
                v = mv * float(np.dot(a[i], bt[j]))
            else:
                v = int(mv) * int(np.dot(a[i].astype(np.int64), bt[j].astype(np.int64)))
            mag = abs(mv) * float(np.dot(abs(a[i]), abs(bt[j])))
            words += [i, j, value_word(v, job.vtype), float_word(mag), k + 1]
    return words


def value_word(v, vtype):
    if vtype == VT_BF16:
        return np.array([v], dtype=np.float64).view(np.int64)[0]
    return int(v)


def float_word(v):
    return np.array([v], dtype=np.float64).view(np.int64)[0]


def write_job(out, index, job, arrays_order):
    b_lv = levels(job.b, job.keep, None, None)
    empty = np.zeros(0, dtype=np.int64)
    arrays = {
        "b_i_seg": b_lv[0], "b_i_crd": b_lv[1], "b_k_seg": b_lv[2], "b_k_crd": b_lv[3],
        "b_val": value_bits(b_lv[4], job.vtype),
        "c_j_seg": empty, "c_j_crd": empty, "c_k_seg": empty, "c_k_crd": empty, "c_val": empty,
    }
    prefix = os.path.join(out, "j%d_" % index)
    for name in arrays_order:
        write_words(prefix + name + ".hex", arrays[name], 4 if name.endswith("val") else 8)

    # referenced rows of each gathered operand, then their values row by row
    gmeta = [len(job.dense)]
    for g, mat in enumerate(job.dense):
        if job.kernel == KERNEL_GSPMM:
            used = np.unique(job.b.indices)
        elif g == 0:
            used = np.nonzero(np.diff(job.b.indptr))[0]
        else:
            used = np.unique(job.b.indices)
        vals = value_bits(mat[used].reshape(-1), job.vtype) if len(used) else empty
        write_words(prefix + "g%d_rows.hex" % g, used, 8)
        write_words(prefix + "g%d_vals.hex" % g, vals, 4)
        gmeta += [len(used), mat.shape[1], mat.shape[0]]
    write_words(prefix + "gather.hex", gmeta, 8)

    words = product_words(job)
    write_words(prefix + "ref.hex", words, 16)
    inner = job.dense[0].shape[0] if job.kernel == KERNEL_GSPMM else job.dense[0].shape[1]
    cols = job.dense[0].shape[1] if job.kernel == KERNEL_GSPMM else job.b.shape[1]
    return [job.vtype] + [len(arrays[n]) for n in arrays_order] + [len(words) // 5, job.b.shape[0],
                                                                   inner, cols, job.kernel]
