from dataclasses import dataclass

import numpy as np
from scipy.stats import unitary_group

# (b_psi, b_phi) of the MU codebooks
CODEBOOKS = ((5, 7), (7, 9))

FIELD_PHI = 0
FIELD_PSI = 1
FIELD_SKIP = 2

# SNR modes of a layout
SNR_NONE = 0
SNR_USER = 1
SNR_STREAM = 2
SNR_CODE_BITS = 8
SNR_OFFSET_DB = 22.0
SNR_STEP_DB = 0.25

CORRELATION = 0.7


# CHANNELS


def rayleigh(rng, groups, rx, nt):
    shape = (groups, rx, nt)
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def correlation_root(nt, rho=CORRELATION):
    index = np.arange(nt)
    corr = rho ** np.abs(index[:, None] - index[None, :])
    values, vectors = np.linalg.eigh(corr)
    return (vectors * np.sqrt(values)) @ vectors.conj().T


def correlated(rng, groups, rx, nt, rho=CORRELATION):
    return rayleigh(rng, groups, rx, nt) @ correlation_root(nt, rho)


def steering(channel, nc):
    """First nc right singular vectors of each channel, as (groups, nt, nc)."""
    _, _, vh = np.linalg.svd(channel)
    return vh[:, :nc, :].conj().transpose(0, 2, 1)


def random_unitary(rng, groups, nt, nc):
    if nt == 1:
        return np.ones((groups, 1, 1), dtype=complex)
    u = unitary_group(dim=nt, seed=rng).rvs(size=groups)
    u = u.reshape(groups, nt, nt)
    return u[:, :, :nc]


# GIVENS DECOMPOSITION


def angle_count(nt, nc):
    m = min(nc, nt - 1)
    return sum(2 * (nt - 1 - i) for i in range(m))


def angle_order(nt, nc):
    """(kind, row, col) of every angle in report order, indices from 0."""
    order = []
    for i in range(min(nc, nt - 1)):
        order += [(FIELD_PHI, k, i) for k in range(i, nt - 1)]
        order += [(FIELD_PSI, l, i) for l in range(i + 1, nt)]
    return order


def decompose(v):
    """Angles of V up to a phase per column: phi[:, k, i] and psi[:, l, i] in radians."""
    v = np.array(v, dtype=complex)
    groups, nt, nc = v.shape
    m = min(nc, nt - 1)
    phi = np.zeros((groups, max(nt - 1, 1), max(m, 1)))
    psi = np.zeros((groups, nt, max(m, 1)))

    # last row real and non-negative
    v = v * np.exp(-1j * np.angle(v[:, nt - 1, :]))[:, None, :]

    for i in range(m):
        angles = np.mod(np.angle(v[:, i:nt - 1, i]), 2 * np.pi)
        phi[:, i:nt - 1, i] = angles
        v[:, i:nt - 1, :] *= np.exp(-1j * angles)[:, :, None]
        for l in range(i + 1, nt):
            theta = np.arctan2(v[:, l, i].real, v[:, i, i].real)
            psi[:, l, i] = theta
            c = np.cos(theta)[:, None]
            s = np.sin(theta)[:, None]
            row_i = v[:, i, :].copy()
            row_l = v[:, l, :].copy()
            v[:, i, :] = c * row_i + s * row_l
            v[:, l, :] = -s * row_i + c * row_l
    return phi, psi


def rebuild(phi, psi, nt, nc):
    """Float64 V from angles, in the order of the specification."""
    groups = phi.shape[0]
    v = np.zeros((groups, nt, nc), dtype=complex)
    v[:, np.arange(nc), np.arange(nc)] = 1.0
    for i in reversed(range(min(nc, nt - 1))):
        for l in range(nt - 1, i, -1):
            c = np.cos(psi[:, l, i])[:, None]
            s = np.sin(psi[:, l, i])[:, None]
            row_i = v[:, i, :].copy()
            row_l = v[:, l, :].copy()
            v[:, i, :] = c * row_i - s * row_l
            v[:, l, :] = s * row_i + c * row_l
        for k in range(i, nt - 1):
            v[:, k, :] *= np.exp(1j * phi[:, k, i])[:, None]
    return v


def phase_normalised(v):
    v = np.asarray(v)
    return v * np.exp(-1j * np.angle(v[:, -1, :]))[:, None, :]


# QUANTISATION


def quantise_phi(phi, bits):
    code = np.round(phi * 2 ** bits / (2 * np.pi) - 0.5).astype(np.int64)
    return np.mod(code, 2 ** bits)


def quantise_psi(psi, bits):
    code = np.round(psi * 2 ** (bits + 1) / np.pi - 0.5).astype(np.int64)
    return np.clip(code, 0, 2 ** bits - 1)


def phi_angle(code, bits):
    return np.pi * (2 * np.asarray(code) + 1) / 2 ** bits


def psi_angle(code, bits):
    return np.pi * (2 * np.asarray(code) + 1) / 2 ** (bits + 2)


def quantise(phi, psi, codebook):
    b_psi, b_phi = codebook
    return quantise_phi(phi, b_phi), quantise_psi(psi, b_psi)


def dequantise(phi_code, psi_code, codebook):
    b_psi, b_phi = codebook
    return phi_angle(phi_code, b_phi), psi_angle(psi_code, b_psi)


# REPORT LAYOUTS


@dataclass
class Field:
    kind: int
    width: int
    row: int = 0
    col: int = 0

    def entry(self):
        # row bits 2:0 in 9:7 and row bit 3 in bit 3
        return ((self.kind << 14) | ((self.width - 1) << 10) | ((self.row & 7) << 7) | ((self.row >> 3) << 3)
                | (self.col << 4))


@dataclass
class Layout:
    fields: list
    header_bits: int
    group_bits: int
    snr_pos: int = 0
    snr_mode: int = SNR_NONE

    def entries(self):
        return [f.entry() for f in self.fields]


def make_layout(nt, nc, codebook, header_bits=0, skip_before=(), skip_after=(), pad_bits=0, snr_pos=0,
                snr_mode=SNR_NONE):
    """802.11 angle order with optional skip fields around it and padding after."""
    b_psi, b_phi = codebook
    fields = [Field(FIELD_SKIP, w) for w in skip_before]
    for kind, row, col in angle_order(nt, nc):
        fields.append(Field(kind, b_phi if kind == FIELD_PHI else b_psi, row, col))
    fields += [Field(FIELD_SKIP, w) for w in skip_after]
    bits = sum(f.width for f in fields) + pad_bits
    return Layout(fields, header_bits, bits, snr_pos, snr_mode)


def report_bytes(layout, groups):
    return -(-(layout.header_bits + groups * layout.group_bits) // 8)


def snr_code(snr_db):
    """Nearest SNR code of an SNR in dB, clipped to the 8-bit range."""
    code = np.round((np.asarray(snr_db, dtype=np.float64) - SNR_OFFSET_DB) / SNR_STEP_DB)
    return np.clip(code, -128, 127).astype(np.int64)


def snr_db(code):
    return SNR_OFFSET_DB + SNR_STEP_DB * np.asarray(code, dtype=np.float64)


def place_snr_codes(bits, position, codes):
    """Write 8-bit two's complement codes, LSB first, from report bit `position` on."""
    for n, code in enumerate(codes):
        value = int(code) & ((1 << SNR_CODE_BITS) - 1)
        for b in range(SNR_CODE_BITS):
            bits[position + SNR_CODE_BITS * n + b] = (value >> b) & 1


def pack_report(rng, layout, phi_code, psi_code, extra_bytes=0, snr_codes=None):
    """Bytes of one user's report, with random header, skip and padding bits.

    snr_codes: codes written into the header at the layout's SNR position, one for the user in mode 1
    or one per stream in mode 2. The header bits are drawn first in either case, so a report with
    codes takes the same numbers from rng as one without.
    """
    groups = phi_code.shape[0]
    length = report_bytes(layout, groups) + extra_bytes
    bits = rng.integers(0, 2, size=8 * length, dtype=np.uint8)
    if snr_codes is not None:
        codes = list(np.atleast_1d(snr_codes))
        assert layout.snr_pos + SNR_CODE_BITS * len(codes) <= layout.header_bits, "codes outside the header"
        place_snr_codes(bits, layout.snr_pos, codes)
    offset = 0
    starts = layout.header_bits + np.arange(groups) * layout.group_bits
    for f in layout.fields:
        if f.kind == FIELD_PHI:
            values = phi_code[:, f.row, f.col]
        elif f.kind == FIELD_PSI:
            values = psi_code[:, f.row, f.col]
        else:
            offset += f.width
            continue
        for b in range(f.width):
            bits[starts + offset + b] = (values >> b) & 1
        offset += f.width
    return np.packbits(bits, bitorder="little").tobytes()


# CONDITION NUMBERS


def condition(h):
    s = np.linalg.svd(h, compute_uv=False)
    return s[:, 0] / s[:, -1]
