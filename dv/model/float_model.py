"""Float64 counterpart of the decode core: same schedule, caps, legs and selection."""

import numpy as np

from .cbp_model import Core

# c2v magnitude of a check with a single edge, standing in for the fixed-point 31
SINGLE_EDGE = 1.0e6


class FloatCore(Core):
    """Min-sum with alpha = ALPHA/16 and gamma = (g - 4)/16, no saturation and no rounding."""

    def __init__(self, table, prior=None, relay=True):
        super().__init__(table, relay)
        self.prior = self.g.prior.astype(float) if prior is None else np.asarray(prior, float)
        self.gamma = (self.g.strength - 4) / 16.0

    def edge_zeros(self):
        return np.zeros(self.g.e)

    def check_pass(self, total, c2v, zero, syn, hd_checked, alpha):
        g = self.g
        v2c = total[g.e_var] if zero else total[g.e_var] - c2v
        sign = (v2c < 0).astype(np.int64)
        dense = np.append(np.abs(v2c), np.inf)[g.chk_edges]
        pos1 = np.argmin(dense, axis=1)
        min1 = dense[np.arange(g.m), pos1]
        min2 = np.partition(dense, 1, axis=1)[:, 1] if g.dmax > 1 else np.full(g.m, np.inf)
        min2 = np.where(np.isinf(min2), SINGLE_EDGE, min2)
        parity = (syn + np.append(sign, 0)[g.chk_edges].sum(axis=1)) & 1
        scale = alpha / 16.0
        row_state = (scale * min1, scale * min2, pos1, parity)
        hd_sum = np.append(hd_checked[g.e_var], 0)[g.chk_edges].sum(axis=1)
        unsat = np.where(g.chk_has_edges, (syn + hd_sum) & 1, syn)
        return row_state, sign, int(unsat.sum())

    def variable_pass(self, row_state, sign, mu, strength_next, switch):
        g = self.g
        m1, m2, pos1, parity = row_state
        chk = g.e_chk
        mag = np.where(g.e_pos == pos1[chk], m2[chk], m1[chk])
        c2v = np.where((parity[chk] ^ sign) == 1, -mag, mag)
        col_sum = np.append(c2v, 0.0)[g.var_edges].sum(axis=1)
        post = mu + col_sum
        hd = (post < 0).astype(np.int64)
        mu_next = self.blend(post, strength_next) if self.relay else self.prior.copy()
        total = mu_next.copy() if switch else mu_next + col_sum
        return c2v, post, hd, mu_next, total

    def blend(self, post, strength):
        return self.prior + (strength - 4) / 16.0 * (post - self.prior)
