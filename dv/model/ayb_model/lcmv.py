import numpy as np
import scipy.linalg

from . import cov

LOADING_FRAC = 24


def loaded_matrix(r_re, r_im, loading):
    """R + rho (trace / 64) I in double precision, rho = LOADING / 2^24."""
    r = np.asarray(r_re, dtype=float) + 1j * np.asarray(r_im, dtype=float)
    rho = loading / 2.0**LOADING_FRAC
    diag = rho * cov.trace(r_re) / cov.NUM_DOF
    return r + diag * np.eye(cov.NUM_DOF)


def weights(r_loaded, c, f):
    """w = R^-1 C (C^H R^-1 C)^-1 f, or None where R is not positive definite."""
    try:
        factor = scipy.linalg.cho_factor(r_loaded, lower=True, check_finite=True)
    except np.linalg.LinAlgError:
        return None
    r_inv_c = scipy.linalg.cho_solve(factor, c)
    gram = c.conj().T @ r_inv_c
    try:
        gram_factor = scipy.linalg.cho_factor(gram, lower=True)
    except np.linalg.LinAlgError:
        return None
    return r_inv_c @ scipy.linalg.cho_solve(gram_factor, f)


def sinr(w, r_s, r_in):
    """Output SINR of the combiner output w^H v, in dB."""
    num = np.real(w.conj() @ r_s @ w)
    den = np.real(w.conj() @ r_in @ w)
    if den <= 0 or num <= 0:
        return float("-inf")
    return 10.0 * np.log10(num / den)


def constraint_errors(c, f, w):
    """|c_j^H w - f_j| for every constraint."""
    return np.abs(c.conj().T @ w - f)


def constraint_tolerance(exponent):
    return 2.0**(exponent - 8)
