# Error and syndrome generation

import numpy as np


def iid_errors(n, p, rng):
    return (rng.random(n) < p).astype(np.uint8)


def measurement_errors(m, q, rng):
    return (rng.random(m) < q).astype(np.uint8)


def syndrome(h, vector):
    rows = np.packbits(np.asarray(h, dtype=np.uint8), axis=1, bitorder="little")
    packed = np.packbits(np.asarray(vector, dtype=np.uint8), bitorder="little")
    counts = np.bitwise_count(rows & packed).sum(axis=1, dtype=np.int64)
    return (counts & 1).astype(np.uint8)


def measured_syndromes(code, error_x, error_z, flips_x=None, flips_z=None):
    # X errors show on the Z checks (X lane), Z errors on the X checks (Z lane)
    syn_x = syndrome(code.hz, error_x)
    syn_z = syndrome(code.hx, error_z)
    if flips_x is not None:
        syn_x ^= np.asarray(flips_x, dtype=np.uint8)
    if flips_z is not None:
        syn_z ^= np.asarray(flips_z, dtype=np.uint8)
    return syn_x, syn_z
