"""Memory experiments under phenomenological noise, as the readout controller plays them."""

from dataclasses import dataclass, field

import numpy as np

from dv.model.codes import gf2_mul

from .frontend import Round


@dataclass
class Truth:
    """The faults of one experiment, per type: data[t] and meas[t] are the flips of round t."""

    data: dict = field(default_factory=lambda: {"x": [], "z": []})
    meas: dict = field(default_factory=lambda: {"x": [], "z": []})

    def final_error(self, kind):
        total = np.zeros_like(self.data[kind][0])
        for flips in self.data[kind]:
            total ^= flips
        return total


def pack_rows(bits, z, rb):
    return [int(sum(int(bits[j * z + i]) << i for i in range(z))) for j in range(rb)]


def memory_experiment(hx, hz, rounds, p, rng, basis="z", q=None):
    """One experiment of `rounds` rounds.

    X checks (hx) see Z errors and Z checks (hz) see X errors, so the type-x truth holds Z flips
    and the type-z truth X flips. In basis "z" the Z checks start deterministic and the final
    round measures the data qubits, so the final Z outcomes have no measurement error, while the
    X outcomes are random in the first round and unknown in the final round (mask them with
    FIRST_MASK_X and FINAL_MASK_X). Basis "x" is the mirror image. Basis None starts both types
    at zero and gives both a final round without measurement error.
    """
    q = p if q is None else q
    n = hx.n
    h = {"x": hx.matrix(), "z": hz.matrix()}
    rb = {"x": hx.mb, "z": hz.mb}
    z = hx.z
    unfixed = {"z": "x", "x": "z", None: None}[basis]
    offset = {t: (rng.integers(0, 2, h[t].shape[0], dtype=np.uint8) if t == unfixed
                  else np.zeros(h[t].shape[0], dtype=np.uint8)) for t in ("x", "z")}
    error = {t: np.zeros(n, dtype=np.uint8) for t in ("x", "z")}
    truth = Truth()
    out = []
    for r in range(rounds):
        final = r == rounds - 1
        beats = []
        for t in ("x", "z"):
            flips = (rng.random(n) < p).astype(np.uint8)
            error[t] ^= flips
            m = h[t].shape[0]
            meas = np.zeros(m, dtype=np.uint8) if final else (rng.random(m) < q).astype(np.uint8)
            truth.data[t].append(flips)
            truth.meas[t].append(meas)
            s = gf2_mul(h[t], error[t][:, None])[:, 0] ^ meas ^ offset[t]
            if final and t == unfixed:
                s = rng.integers(0, 2, m, dtype=np.uint8)
            beats.append(pack_rows(s, z, rb[t]))
        tuser = (1 if r == 0 else 0) | (2 if final else 0)
        out.append(Round(beats[0] + beats[1], tuser))
    return out, truth


def modes_for(basis):
    """FIRST_MASK and FINAL_MASK per type for a basis of memory_experiment."""
    if basis is None:
        return {"x": 0, "z": 0}, {"x": 0, "z": 0}
    unfixed = "x" if basis == "z" else "z"
    first = {"x": 0, "z": 0}
    first[unfixed] = 1
    return first, dict(first)


def score(frame_words, truth, kind, h_checks, logicals, z, nb):
    """Whether the frame committed by one type leaves a logical error (or a nonzero syndrome)."""
    frame = np.zeros(nb * z, dtype=np.uint8)
    for c in range(nb):
        for i in range(z):
            frame[c * z + i] = (frame_words[c] >> i) & 1
    residual = frame ^ truth.final_error(kind)
    if gf2_mul(h_checks, residual[:, None]).any():
        return True
    return bool(gf2_mul(logicals, residual[:, None]).any())
