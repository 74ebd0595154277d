import dataclasses
import os
import re
from functools import lru_cache

import numpy as np

from . import cov

SAMPLE_RATE = 720e6
BANDWIDTH = 500e6
CARRIER = 20e9  # Ka-band downlink, sets the half-wavelength spacing
SPEED_OF_LIGHT = 299792458.0
SPACING = SPEED_OF_LIGHT / CARRIER / 2
TILE_SIDE = 4
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
QUANT_POWER = 1.0 / 6.0  # rounding noise of one complex sample, in LSB^2

# Register formats
CONS_FRAC = 15  # C, Q1.15
RESP_FRAC = 14  # f, Q2.14
WEIGHT_FRAC = 15
LOADING_FRAC = 24


@dataclasses.dataclass
class Source:
    theta: float  # degrees from broadside
    phi: float  # degrees, azimuth in the tile plane
    power: float  # complex power per element sample, LSB^2


@dataclasses.dataclass
class BeamSetup:
    theta: float
    phi: float
    num_cons: int
    ttd: int  # common delay of every element, samples
    shift: int = 15
    gain: float = 0.5  # c_0^H w, with c_0 the look vector scaled to fit Q1.15
    delay: float = 1.5  # group delay of the constrained response, samples
    quiescent_exp: int = -3
    zero_column: int = -1  # a constraint column written as zeros, so its Gram pivot fails


@dataclasses.dataclass
class Scenario:
    name: str
    seed: int
    length: int  # positions in one period of the stimulus
    noise_power: float
    interferers: list
    configs: dict  # variant name -> [beam 0 setup, beam 1 setup]
    loading_ratio: float = 3.0  # loading over the noise power
    dead_element: int = -1
    full_scale: bool = False  # the interferer must saturate the samples

    def loading_register(self):
        if self.loading_ratio == 0.0:
            return 0
        mean_diag = self.noise_power + sum(s.power for s in self.interferers)
        value = round(self.loading_ratio * self.noise_power / mean_diag * 2**LOADING_FRAC)
        return max(1, min(value, 2**32 - 1))


# GEOMETRY


def element_positions():
    """Element e = 4 row + column, in metres."""
    pos = np.zeros((cov.NUM_ELEM, 2))
    for e in range(cov.NUM_ELEM):
        pos[e] = ((e % TILE_SIDE) * SPACING, (e // TILE_SIDE) * SPACING)
    return pos


def element_delays(theta, phi):
    """Arrival delay of a plane wave at every element, seconds."""
    th = np.deg2rad(theta)
    ph = np.deg2rad(phi)
    u = np.array([np.sin(th) * np.cos(ph), np.sin(th) * np.sin(ph)])
    return -(element_positions() @ u) / SPEED_OF_LIGHT


def band_frequencies(length):
    """Baseband tone frequencies of a period of the stimulus inside the band."""
    bins = np.fft.fftfreq(length, d=1.0 / SAMPLE_RATE)
    keep = np.abs(bins) <= BANDWIDTH / 2
    return np.nonzero(keep)[0], bins[keep]


def space_time_vectors(theta, phi, freqs, ttd):
    """Response of the steered taps v[4e + k] = x_e[p - T_e - k] to tones."""
    tau = element_delays(theta, phi)
    ttd = np.broadcast_to(np.asarray(ttd, dtype=float), (cov.NUM_ELEM,))
    k = np.arange(cov.NUM_TAP)
    lag = (ttd[:, None] + k[None, :]).reshape(-1) / SAMPLE_RATE
    tau_dof = np.repeat(tau, cov.NUM_TAP)
    phase = -2j * np.pi * (
        np.outer(tau_dof, CARRIER + freqs) + np.outer(lag, freqs))
    return np.exp(phase)


# STIMULUS


def generate(scn):
    """Lane samples of one period, int64 (16, length) real and imaginary parts."""
    rng = np.random.default_rng(scn.seed)
    bins, freqs = band_frequencies(scn.length)
    x = np.zeros((cov.NUM_ELEM, scn.length), dtype=complex)
    for src in scn.interferers:
        tau = element_delays(src.theta, src.phi)
        amp = np.sqrt(src.power / len(bins))
        tone = amp * np.exp(2j * np.pi * rng.random(len(bins)))
        spec = np.zeros((cov.NUM_ELEM, scn.length), dtype=complex)
        spec[:, bins] = tone[None, :] * np.exp(
            -2j * np.pi * np.outer(tau, CARRIER + freqs))
        x += np.fft.ifft(spec, axis=1) * scn.length
    sigma = np.sqrt(scn.noise_power / 2)
    x += sigma * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))
    x_re = np.clip(np.rint(x.real), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    x_im = np.clip(np.rint(x.imag), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    if scn.dead_element >= 0:
        x_re[scn.dead_element] = 0
        x_im[scn.dead_element] = 0
    return x_re, x_im


def saturated_fraction(x_re, x_im):
    full = (np.abs(x_re) >= SAMPLE_MAX) | (np.abs(x_im) >= SAMPLE_MAX)
    return float(np.mean(full))


# TRUE COVARIANCES ON THE STEERED TAPS


def model_covariances(scn, setup, ttd):
    """Signal and interference-plus-noise covariance of the taps a beam combines.

    The desired signal is a flat band from the look direction with the noise
    power, so SINR values read as array gain over a 0 dB element SNR. The
    matrices are kept for later solves, and callers must not modify them.
    """
    ttd = tuple(np.broadcast_to(np.asarray(ttd, dtype=float), (cov.NUM_ELEM,)).tolist())
    interferers = tuple((src.theta, src.phi, src.power) for src in scn.interferers)
    r_in = interference_covariance(scn.length, scn.noise_power, scn.dead_element, interferers,
                                   ttd)
    r_s = signal_covariance(scn.length, scn.noise_power, scn.dead_element, setup.theta,
                            setup.phi, ttd)
    return r_s, r_in


def live_taps(dead_element):
    live = np.ones(cov.NUM_DOF)
    if dead_element >= 0:
        live[cov.NUM_TAP * dead_element:cov.NUM_TAP * (dead_element + 1)] = 0
    return live


@lru_cache(maxsize=16)
def interference_covariance(length, noise_power, dead_element, interferers, ttd):
    _, freqs = band_frequencies(length)
    live = live_taps(dead_element)
    mask = np.outer(live, live)
    r_in = np.eye(cov.NUM_DOF) * (noise_power + QUANT_POWER) * live
    for theta, phi, power in interferers:
        d = space_time_vectors(theta, phi, freqs, ttd)
        r_in = r_in + (power / len(freqs)) * (d @ d.conj().T) * mask
    r_in.flags.writeable = False
    return r_in


@lru_cache(maxsize=16)
def signal_covariance(length, noise_power, dead_element, theta, phi, ttd):
    _, freqs = band_frequencies(length)
    live = live_taps(dead_element)
    mask = np.outer(live, live)
    d = space_time_vectors(theta, phi, freqs, ttd)
    r_s = (noise_power / len(freqs)) * (d @ d.conj().T) * mask
    r_s.flags.writeable = False
    return r_s


# CONSTRAINTS AND QUIESCENT SET


def constraint_set(setup):
    """C (64 x K, Q1.15 integers) and f (K, Q2.14 integers) of a beam.

    Column j is the j-th derivative over normalized frequency of the look
    vector, referenced to the array centre and the response delay, so f is the
    gain followed by zeros (a flat response near the band centre).
    """
    tau = element_delays(setup.theta, setup.phi)
    tau_rel = (tau - tau.mean()) * SAMPLE_RATE
    k = np.arange(cov.NUM_TAP)
    lag = (tau_rel[:, None] + k[None, :] - setup.delay).reshape(-1)
    look = np.repeat(np.exp(-2j * np.pi * CARRIER * tau), cov.NUM_TAP)
    c_int = np.zeros((cov.NUM_DOF, setup.num_cons), dtype=complex)
    for j in range(setup.num_cons):
        col = look * (-2j * np.pi * lag) ** j
        peak = np.max(np.maximum(np.abs(col.real), np.abs(col.imag)))
        scale = 0.5 if j == 0 else 0.9 / peak
        c_int[:, j] = np.rint(col * scale * 2**CONS_FRAC)
    f_int = np.zeros(setup.num_cons, dtype=complex)
    f_int[0] = round(setup.gain * 2**RESP_FRAC)
    cap = 2**CONS_FRAC - 1
    c_int = np.clip(c_int.real, -cap, cap) + 1j * np.clip(c_int.imag, -cap, cap)
    if 0 <= setup.zero_column < setup.num_cons:
        c_int[:, setup.zero_column] = 0
    return c_int, f_int


def quiescent_set(setup):
    """Delay-and-sum on tap 0 toward the look direction, in bank format."""
    tau = element_delays(setup.theta, setup.phi)
    w = np.zeros(cov.NUM_DOF, dtype=complex)
    w[::cov.NUM_TAP] = np.exp(-2j * np.pi * CARRIER * tau) / cov.NUM_ELEM
    w_int = np.rint(w * 2.0**(WEIGHT_FRAC - setup.quiescent_exp))
    cap = 2**WEIGHT_FRAC - 1
    return np.clip(w_int.real, -cap, cap) + 1j * np.clip(w_int.imag, -cap, cap)


def c_real(c_int):
    return np.asarray(c_int, dtype=complex) / 2**CONS_FRAC


def f_real(f_int):
    return np.asarray(f_int, dtype=complex) / 2**RESP_FRAC


# FILES FOR THE TESTBENCH

REGMAP_PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                           "rtl", "include", "ayb_regmap.vh")


def regmap(path=REGMAP_PATH):
    """Offsets and field positions from the register map include file."""
    values = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?(AYB_\w+)\s*=\s*([^;]+);")
    with open(path) as fh:
        for line in fh:
            found = pattern.search(line)
            if not found:
                continue
            text = found.group(2).strip().replace("_", "")
            based = re.fullmatch(r"\d*'([hdb])([0-9a-fA-F]+)", text)
            if based:
                radix = {"h": 16, "d": 10, "b": 2}[based.group(1)]
                values[found.group(1)] = int(based.group(2), radix)
            elif re.fullmatch(r"\d+", text):
                values[found.group(1)] = int(text)
    return values


def pack_word(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def config_writes(setup, beam):
    """Pending configuration of one beam as (byte address, data) APB writes."""
    reg = regmap()
    base = reg["AYB_REG_BEAM_BASE"] * (beam + 1)
    c_int, f_int = constraint_set(setup)
    q_int = quiescent_set(setup)
    writes = [(base + reg["AYB_BEAM_CFG_K"], setup.num_cons)]
    scale = ((setup.shift & 0x3F) << 8) | (setup.quiescent_exp & 0x3F)
    writes.append((base + reg["AYB_BEAM_CFG_SCALE"], scale))
    ttd_word = 0
    for e in range(8):
        ttd_word |= (setup.ttd & 0xF) << (4 * e)
    writes.append((base + reg["AYB_BEAM_CFG_TTD_LO"], ttd_word))
    writes.append((base + reg["AYB_BEAM_CFG_TTD_HI"], ttd_word))
    for j in range(cov.NUM_TAP):
        value = f_int[j] if j < setup.num_cons else 0
        writes.append((base + reg["AYB_BEAM_CFG_F"] + 4 * j, pack_word(value.real, value.imag)))
    for i in range(cov.NUM_DOF):
        writes.append((base + reg["AYB_BEAM_CFG_QW"] + 4 * i,
                       pack_word(q_int[i].real, q_int[i].imag)))
    for j in range(setup.num_cons):
        for i in range(cov.NUM_DOF):
            value = c_int[i, j]
            writes.append((base + reg["AYB_BEAM_CFG_C"] + 0x100 * j + 4 * i,
                           pack_word(value.real, value.imag)))
    return writes


def write_files(scn, folder):
    """Stimulus (one beat per line), per-variant configuration writes, length and loading."""
    os.makedirs(folder, exist_ok=True)
    x_re, x_im = generate(scn)
    stim = os.path.join(folder, scn.name + ".stim")
    words = ((x_im & 0xFFFF) << 16 | (x_re & 0xFFFF)).astype(np.uint32)
    beats = scn.length // 2
    with open(stim, "w") as fh:
        for beat in range(beats):
            # element 15 lane 1 first, so the line reads as elem_data
            fields = words[::-1, 2 * beat:2 * beat + 2][:, ::-1].reshape(-1)
            fh.write("".join("%08x" % w for w in fields.tolist()) + "\n")
    for variant, setups in scn.configs.items():
        for beam, setup in enumerate(setups):
            path = os.path.join(folder, "%s_%s_b%d.cfg" % (scn.name, variant, beam))
            with open(path, "w") as fh:
                for addr, data in config_writes(setup, beam):
                    fh.write("%04x %08x\n" % (addr, data))
    meta = {"beats": scn.length // 2, "loading": scn.loading_register()}
    with open(os.path.join(folder, scn.name + ".info"), "w") as fh:
        fh.write("%d %d\n" % (meta["beats"], meta["loading"]))
    return meta


# CASES

NOISE = 4096.0  # 64 LSB rms, complex
INR30 = 1000.0 * NOISE
FULL_SCALE = 1.2e9  # rms near 35,000 LSB, so most peaks clip


def _beams(k0, k1, ttd0=3, ttd1=11):
    return [
        BeamSetup(theta=10.0, phi=30.0, num_cons=k0, ttd=ttd0),
        BeamSetup(theta=35.0, phi=200.0, num_cons=k1, ttd=ttd1),
    ]


CASES = {
    "adapt_i1": Scenario(
        name="adapt_i1", seed=101, length=1 << 16, noise_power=NOISE,
        interferers=[Source(40.0, 80.0, INR30)],
        configs={"main": _beams(1, 2)}),
    "adapt_i2": Scenario(
        name="adapt_i2", seed=102, length=1 << 16, noise_power=NOISE,
        interferers=[Source(40.0, 80.0, INR30), Source(55.0, 300.0, INR30)],
        configs={
            "main": _beams(3, 2, ttd0=5, ttd1=2),
            "zero1": [_beams(3, 2, ttd0=5, ttd1=2)[0],
                      dataclasses.replace(_beams(3, 2, ttd0=5, ttd1=2)[1], zero_column=1)],
            "k1": _beams(2, 1, ttd0=5, ttd1=2),
        }),
    "adapt_i3": Scenario(
        name="adapt_i3", seed=103, length=1 << 17, noise_power=NOISE,
        interferers=[Source(40.0, 80.0, INR30), Source(55.0, 300.0, INR30),
                     Source(25.0, 150.0, INR30)],
        configs={
            "main": _beams(4, 4, ttd0=7, ttd1=1),
            "k1": _beams(1, 3, ttd0=7, ttd1=1),
            "k2": _beams(2, 1, ttd0=7, ttd1=1),
            "k3": _beams(3, 2, ttd0=7, ttd1=1),
            "moved": [
                BeamSetup(theta=20.0, phi=120.0, num_cons=2, ttd=4),
                BeamSetup(theta=50.0, phi=20.0, num_cons=3, ttd=9),
            ],
        }),
    "adapt_dead": Scenario(
        name="adapt_dead", seed=104, length=1 << 16, noise_power=NOISE,
        interferers=[Source(40.0, 80.0, INR30), Source(55.0, 300.0, INR30)],
        configs={"main": _beams(2, 1)}, dead_element=6),
    "adapt_dead0": Scenario(
        name="adapt_dead0", seed=106, length=1 << 16, noise_power=NOISE,
        interferers=[Source(40.0, 80.0, INR30), Source(55.0, 300.0, INR30)],
        configs={"main": _beams(3, 2)}, dead_element=0),
    "adapt_dead15": Scenario(
        name="adapt_dead15", seed=107, length=1 << 16, noise_power=NOISE,
        interferers=[Source(40.0, 80.0, INR30), Source(25.0, 150.0, INR30)],
        configs={"main": _beams(4, 1)}, dead_element=15),
    "adapt_full": Scenario(
        name="adapt_full", seed=105, length=1 << 16, noise_power=NOISE,
        interferers=[Source(30.0, 250.0, FULL_SCALE)],
        configs={"main": _beams(1, 2)}, full_scale=True),
}


# A later seed keeps the beams and powers of a case, draws new noise and tone
# phases, and moves every interferer a few degrees.
SEED_THETA_SPREAD = 3.0
SEED_PHI_SPREAD = 6.0


def get(name, seed=1):
    if name not in CASES:
        raise KeyError("unknown adaptive case %s" % name)
    scn = CASES[name]
    if seed == 1:
        return scn
    rng = np.random.default_rng([scn.seed, seed])
    moved = []
    for src in scn.interferers:
        theta = src.theta + rng.uniform(-SEED_THETA_SPREAD, SEED_THETA_SPREAD)
        phi = src.phi + rng.uniform(-SEED_PHI_SPREAD, SEED_PHI_SPREAD)
        moved.append(dataclasses.replace(src, theta=theta, phi=phi))
    return dataclasses.replace(scn, seed=1000 * scn.seed + seed, interferers=moved)
