import numpy as np

NUM_ELEM = 16
NUM_TAP = 4
NUM_DOF = 64
SNAP_PERIOD = 64  # valid beats
SNAP_STRIDE = 2 * SNAP_PERIOD  # positions
WIN_SNAPS = 256
NUM_MAC = 33
ACC_W = 48
NUM_UNIQUE = 2080


def snapshot_positions(start_position):
    """Lane 0 positions of the 256 snapshots of a window starting at that beat."""
    if start_position % 2:
        raise ValueError("a window starts on lane 0 (even position)")
    return start_position + SNAP_STRIDE * np.arange(WIN_SNAPS, dtype=np.int64)


def snapshot(x_re, x_im, position):
    """z[4e + k] = x_e[p - k], zero before position 0."""
    z_re = np.zeros(NUM_DOF, dtype=np.int64)
    z_im = np.zeros(NUM_DOF, dtype=np.int64)
    for k in range(NUM_TAP):
        q = position - k
        if q < 0:
            continue
        z_re[k::NUM_TAP] = x_re[:, q]
        z_im[k::NUM_TAP] = x_im[:, q]
    return z_re, z_im


def window_snapshots(x_re, x_im, start_position):
    """Snapshot matrix (256 x 64) of real and imaginary parts."""
    positions = snapshot_positions(start_position)
    if positions[-1] >= x_re.shape[1]:
        raise ValueError("stream ends before the window does")
    z_re = np.zeros((WIN_SNAPS, NUM_DOF), dtype=np.int64)
    z_im = np.zeros((WIN_SNAPS, NUM_DOF), dtype=np.int64)
    for m, p in enumerate(positions):
        z_re[m], z_im[m] = snapshot(x_re, x_im, int(p))
    return z_re, z_im


def covariance(z_re, z_im):
    """R = sum z z^H as exact int64 parts, R[i][j] = sum z_i conj(z_j)."""
    z_re = np.asarray(z_re, dtype=np.int64)
    z_im = np.asarray(z_im, dtype=np.int64)
    r_re = z_re.T @ z_re + z_im.T @ z_im
    r_im = z_im.T @ z_re - z_re.T @ z_im
    limit = 1 << (ACC_W - 1)
    if np.any(np.abs(r_re) >= limit) or np.any(np.abs(r_im) >= limit):
        raise OverflowError("window sum outside 48 bits")
    return r_re, r_im


def window_covariance(x_re, x_im, start_position):
    return covariance(*window_snapshots(x_re, x_im, start_position))


# STORED ENTRIES


def unique_index():
    """(row, column) of the 2,080 stored entries in row and MAC order."""
    pairs = []
    for t in range(NUM_DOF):
        for s in range(NUM_MAC):
            if s == NUM_MAC - 1 and t >= NUM_DOF // 2:
                continue
            pairs.append((t, (t + s) % NUM_DOF))
    return pairs


def row_entries(r_re, r_im, row):
    """MAC s of accumulator row t holds R[t][t + s mod 64]; None where MAC 32 idles."""
    entries = []
    for s in range(NUM_MAC):
        if s == NUM_MAC - 1 and row >= NUM_DOF // 2:
            entries.append(None)
            continue
        col = (row + s) % NUM_DOF
        entries.append((int(r_re[row, col]), int(r_im[row, col])))
    return entries


def pack_row(r_re, r_im, row):
    """Read-out word of one row, MAC s at bit 96 s as {im, re}.

    An idle MAC slot is packed as zero, and readers must not rely on it.
    """
    mask = (1 << ACC_W) - 1
    word = 0
    for s, entry in enumerate(row_entries(r_re, r_im, row)):
        if entry is None:
            continue
        re, im = entry
        word |= ((re & mask) | ((im & mask) << ACC_W)) << (2 * ACC_W * s)
    return word


def hermitian_from_entries(entries):
    """Full matrix from {(i, j): (re, im)} over the stored entries."""
    r_re = np.zeros((NUM_DOF, NUM_DOF), dtype=np.int64)
    r_im = np.zeros((NUM_DOF, NUM_DOF), dtype=np.int64)
    for (i, j), (re, im) in entries.items():
        r_re[i, j] = re
        r_im[i, j] = im
        r_re[j, i] = re
        r_im[j, i] = -im
    if np.any(np.diag(r_im) != 0):
        raise ValueError("diagonal entry with an imaginary part")
    return r_re, r_im


def trace(r_re):
    return int(sum(int(r_re[i, i]) for i in range(NUM_DOF)))
