"""Fused MTTKRP jobs for the top-level tests: B, C and D as hex files, and NumPy's result."""

import os

import numpy as np

import gen

KERNEL_MTTKRP = 5
ARRAYS = ["b_i_seg", "b_i_crd", "b_k_seg", "b_k_crd", "b_val", "b_l_seg", "b_l_crd", "c_val",
          "d_val"]
CASES = ("mk_bf16", "mk_int", "mk_sparse", "mk_dense", "mk_empty", "mk_abort", "mk_stall")


class MttkrpJob:
    """A(i, j) = sum over k and l of B(i, k, l) C(k, j) D(l, j); B has (I * K) x L rows of l."""

    def __init__(self, vtype, shape, bkl, c, d, keep_i=False, keep_k=False):
        self.vtype = vtype
        self.shape = shape
        self.bkl = bkl.tocsr()
        self.bkl.sort_indices()
        self.c = c
        self.d = d
        self.keep_i = keep_i
        self.keep_k = keep_k

    def levels(self):
        n_i, n_k, _, _ = self.shape
        fiber = np.diff(self.bkl.indptr).reshape(n_i, n_k)
        i_crd, k_seg, k_crd, l_seg, l_crd, vals = [], [0], [], [0], [], []
        for i in range(n_i):
            ks = range(n_k) if self.keep_k else np.nonzero(fiber[i])[0]
            if not self.keep_i and fiber[i].sum() == 0:
                continue
            i_crd.append(i)
            for k in ks:
                r = i * n_k + k
                lo, hi = self.bkl.indptr[r], self.bkl.indptr[r + 1]
                k_crd.append(k)
                l_crd.extend(self.bkl.indices[lo:hi])
                vals.extend(self.bkl.data[lo:hi])
                l_seg.append(len(l_crd))
            k_seg.append(len(k_crd))
        as_int = lambda a: np.array(a, dtype=np.int64)
        return (as_int([0, len(i_crd)]), as_int(i_crd), as_int(k_seg), as_int(k_crd),
                np.array(vals, dtype=np.float64), as_int(l_seg), as_int(l_crd))

    def write(self, out, index):
        n_i, n_k, n_l, n_j = self.shape
        i_seg, i_crd, k_seg, k_crd, vals, l_seg, l_crd = self.levels()
        arrays = {
            "b_i_seg": i_seg, "b_i_crd": i_crd, "b_k_seg": k_seg, "b_k_crd": k_crd,
            "b_val": gen.value_bits(vals, self.vtype), "b_l_seg": l_seg, "b_l_crd": l_crd,
            "c_val": gen.value_bits(self.c.reshape(-1), self.vtype),
            "d_val": gen.value_bits(self.d.reshape(-1), self.vtype),
        }
        prefix = os.path.join(out, "j%d_" % index)
        for name in ARRAYS:
            gen.write_words(prefix + name + ".hex", arrays[name], 4 if name.endswith("val") else 8)

        # NumPy's result, the magnitude sum and the operation count of every value of A
        b = self.bkl.toarray().reshape(n_i, n_k, n_l)
        if self.vtype == gen.VT_BF16:
            a = np.einsum("ikl,kj,lj->ij", b, self.c, self.d)
        else:
            a = np.einsum("ikl,kj,lj->ij", b.astype(np.int64), self.c.astype(np.int64),
                          self.d.astype(np.int64))
        mag = np.einsum("ikl,kj,lj->ij", abs(b), abs(self.c), abs(self.d))

        # each row of cluster 0 that is not empty is rounded once more in its product with C
        fiber = np.diff(self.bkl.indptr).reshape(n_i, n_k)
        count = fiber.sum(axis=1) + (fiber > 0).sum(axis=1)
        words = []
        for i in i_crd:
            for j in range(n_j):
                if self.vtype == gen.VT_BF16:
                    vbits = np.array([a[i, j]], dtype=np.float64).view(np.int64)[0]
                else:
                    vbits = int(a[i, j])
                mbits = np.array([mag[i, j]], dtype=np.float64).view(np.int64)[0]
                words += [i, j, vbits, mbits, count[i]]
        gen.write_words(prefix + "ref.hex", words, 16)
        return ([self.vtype] + [len(arrays[n]) for n in ARRAYS] +
                [n_l, len(words) // 5, n_i, n_k, n_j, KERNEL_MTTKRP])


def mttkrp_job(rng, vtype, shape, density, skew=False, keep_i=False, keep_k=False, wide_int=False,
               empty=False):
    n_i, n_k, n_l, n_j = shape
    if empty:
        bkl = gen.sp.csr_matrix((n_i * n_k, n_l))
    elif skew:
        bkl = gen.draw_matrix(rng, n_i * n_k, n_l, density, vtype, skew, wide_int)
    else:
        # exactly the density's share of B, placed uniformly, so that 0.01 % keeps a few nonzeros
        size = n_i * n_k * n_l
        flat = np.sort(rng.choice(size, max(int(round(density * size)), 1), replace=False))
        vals = gen.draw_values(rng, len(flat), vtype, wide_int)
        bkl = gen.sp.csr_matrix((vals, (flat // n_l, flat % n_l)), shape=(n_i * n_k, n_l))
    c = gen.draw_values(rng, n_k * n_j, vtype, wide_int).reshape(n_k, n_j)
    d = gen.draw_values(rng, n_l * n_j, vtype, wide_int).reshape(n_l, n_j)
    return MttkrpJob(vtype, shape, bkl, c, d, keep_i, keep_k)


def build_case(name, rng):
    if name in ("mk_bf16", "mk_int"):
        vt = gen.VT_BF16 if name == "mk_bf16" else gen.VT_INT16
        return [mttkrp_job(rng, vt, (12, 10, 16, 16), 0.08, skew=True),
                mttkrp_job(rng, vt, (8, 6, 12, 32), 0.3, keep_i=True, keep_k=True,
                           wide_int=True),
                mttkrp_job(rng, vt, (24, 16, 24, 8), 0.01, keep_k=True),
                mttkrp_job(rng, vt, (6, 12, 20, 64), 0.05, skew=True, keep_i=True)]
    if name == "mk_sparse":
        return [mttkrp_job(rng, gen.VT_BF16, (64, 32, 32, 8), 0.0001, keep_i=True),
                mttkrp_job(rng, gen.VT_INT16, (48, 32, 48, 8), 0.0001),
                mttkrp_job(rng, gen.VT_BF16, (32, 24, 32, 16), 0.001, skew=True)]
    if name == "mk_dense":
        return [mttkrp_job(rng, gen.VT_BF16, (6, 6, 12, 16), 0.4),
                mttkrp_job(rng, gen.VT_INT16, (6, 8, 10, 16), 0.25, wide_int=True)]
    if name == "mk_empty":
        return [mttkrp_job(rng, gen.VT_BF16, (8, 6, 10, 16), 0, empty=True),
                mttkrp_job(rng, gen.VT_BF16, (8, 6, 10, 16), 0, empty=True, keep_i=True,
                           keep_k=True),
                mttkrp_job(rng, gen.VT_INT16, (8, 6, 10, 16), 0, empty=True, keep_i=True)]
    if name == "mk_abort":
        # two-cluster jobs on clusters 0 and 1, and an inner-product job for cluster 2
        return [mttkrp_job(rng, gen.VT_BF16, (16, 12, 16, 16), 0.06),
                mttkrp_job(rng, gen.VT_BF16, (10, 8, 12, 16), 0.1, keep_k=True),
                gen.random_job(rng, vtype=gen.VT_BF16, size=(24, 120, 24), density=0.1),
                mttkrp_job(rng, gen.VT_INT16, (16, 12, 16, 16), 0.06),
                mttkrp_job(rng, gen.VT_INT16, (10, 8, 12, 16), 0.1, keep_i=True),
                gen.random_job(rng, vtype=gen.VT_INT16, size=(24, 120, 24), density=0.1)]
    if name == "mk_stall":
        # many rows of i with little work each, so that the i coordinates outrun the values
        return [mttkrp_job(rng, gen.VT_BF16, (360, 4, 8, 8), 0.02, keep_i=True)]
    raise SystemExit("unknown case %s" % name)
