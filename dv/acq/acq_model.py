"""Floating- and fixed-point models of the acquisition chain."""

import numpy as np

SAMPLE_RATE = 40.96e6
DECIMATION = 20
POINTS = 2048
STAGES = 11
BLOCKS = 4
CHIP_RATE = 1.023e6
CARRIER = 1575.42e6
CA_LENGTH = 1023
NOISE_SIGMA = 6.0

POINT_BITS = 16
POINT_MAX = (1 << (POINT_BITS - 1)) - 1
POINT_MIN = -(1 << (POINT_BITS - 1))

# Doppler mixer
MIXER_PHASE_BITS = 24
MIXER_TABLE_BITS = 6
MIXER_AMPLITUDE = 127

# Replica and code NCO
RATE_FRACTION_BITS = 32
REPLICA_SHIFT = 10
REPLICA_LIMIT = 20

# Scaling: mask bit b set shifts the b-th butterfly stage in data order right by one
SIGNAL_SCHEDULE = 0b00000001111
REPLICA_SCHEDULE = 0b00001111111
INVERSE_SCHEDULE = 0b00000111111
PRODUCT_SHIFT = 14
MAGNITUDE_SHIFT = 2

# GPS C/A G2 phase taps per PRN 1..32, from the code phase assignments table of the GPS
# interface specification (Navstar GPS Space Segment/Navigation User Interfaces)
CA_TAPS = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9),
           (3, 10), (2, 3), (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10),
           (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6),
           (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9)]


def ca_code(prn):
    """One period of C/A chips, each 0 or 1."""
    g1 = [1] * 10
    g2 = [1] * 10
    taps = CA_TAPS[prn - 1]
    chips = np.zeros(CA_LENGTH, dtype=np.int64)
    for i in range(CA_LENGTH):
        chips[i] = g1[9] ^ g2[taps[0] - 1] ^ g2[taps[1] - 1]
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return chips


def bit_reverse(count=POINTS):
    bits = count.bit_length() - 1
    index = np.arange(count)
    result = np.zeros(count, dtype=np.int64)
    for b in range(bits):
        result |= ((index >> b) & 1) << (bits - 1 - b)
    return result


def saturate(value, low=POINT_MIN, high=POINT_MAX):
    return np.clip(value, low, high)


def round_shift(value, shift):
    """Add half an output LSB, then shift right arithmetically."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


# Front end

def front_end(rng, prn, cn0_dbhz, doppler_hz, code_phase_chips, carrier_phase=None,
              data=True, samples=BLOCKS * POINTS * DECIMATION, sigma=NOISE_SIGMA):
    """4-bit codes I and Q as the plant makes them: level 2c+1, c = floor(x/2) clamped."""
    code = ca_code(prn)
    n = np.arange(samples, dtype=np.float64)
    chip_rate = CHIP_RATE * (1.0 + doppler_hz / CARRIER)
    chips = code_phase_chips + n * chip_rate / SAMPLE_RATE
    sign = 1.0 - 2.0 * code[np.floor(chips).astype(np.int64) % CA_LENGTH]
    if data:
        bit = np.floor(chips / (20 * CA_LENGTH)).astype(np.int64)
        values = rng.integers(0, 2, size=bit.max() + 1)
        sign = sign * (1.0 - 2.0 * values[bit])
    if carrier_phase is None:
        carrier_phase = rng.random()
    amplitude = sigma * np.sqrt(2.0 * 10.0 ** (cn0_dbhz / 10.0) / SAMPLE_RATE)
    angle = 2.0 * np.pi * (carrier_phase + doppler_hz * n / SAMPLE_RATE)
    re = amplitude * sign * np.cos(angle) + sigma * rng.standard_normal(samples)
    im = amplitude * sign * np.sin(angle) + sigma * rng.standard_normal(samples)
    code_i = np.clip(np.floor(re / 2.0), -8, 7).astype(np.int64)
    code_q = np.clip(np.floor(im / 2.0), -8, 7).astype(np.int64)
    return code_i, code_q


def true_cell(code_phase_chips, doppler_hz, first_bin_hz=-10000.0, bin_hz=500.0):
    """Lag of the code epoch in decimated samples, and the nearest bin."""
    chips_per_point = DECIMATION * CHIP_RATE * (1.0 + doppler_hz / CARRIER) / SAMPLE_RATE
    lag = (-(code_phase_chips % CA_LENGTH) / chips_per_point) % POINTS
    return lag, int(round((doppler_hz - first_bin_hz) / bin_hz))


# Capture

def capture_fixed(code_i, code_q, shift, decimation=DECIMATION):
    """Boxcar sums of levels, requantized to 4-bit codes by floor(S / 2^(shift+1))."""
    sum_i = (2 * code_i + 1).reshape(-1, decimation).sum(axis=1)
    sum_q = (2 * code_q + 1).reshape(-1, decimation).sum(axis=1)
    out_i = np.clip(sum_i >> (shift + 1), -8, 7)
    out_q = np.clip(sum_q >> (shift + 1), -8, 7)
    return out_i, out_q


def capture_float(code_i, code_q, decimation=DECIMATION):
    level = (2 * code_i + 1) + 1j * (2 * code_q + 1)
    return level.reshape(-1, decimation).mean(axis=1)


# Doppler mixer

def mixer_table():
    steps = 1 << MIXER_TABLE_BITS
    angle = 2.0 * np.pi * (np.arange(steps) + 0.5) / steps
    sine = np.round(MIXER_AMPLITUDE * np.sin(angle)).astype(np.int64)
    cosine = np.round(MIXER_AMPLITUDE * np.cos(angle)).astype(np.int64)
    return sine, cosine


def mix_fixed(snap_i, snap_q, frequency_words):
    """Frames (bins x blocks x 2048) of mixed points; the phase restarts at every block."""
    sine, cosine = mixer_table()
    level_i = (2 * snap_i + 1).reshape(BLOCKS, POINTS)
    level_q = (2 * snap_q + 1).reshape(BLOCKS, POINTS)
    n = np.arange(POINTS, dtype=np.int64)
    mask = (1 << MIXER_PHASE_BITS) - 1
    words = np.asarray(frequency_words, dtype=np.int64)
    phase = (n[None, :] * words[:, None]) & mask
    index = phase >> (MIXER_PHASE_BITS - MIXER_TABLE_BITS)
    sin_n = sine[index][:, None, :]
    cos_n = cosine[index][:, None, :]
    out_i = level_i[None] * cos_n + level_q[None] * sin_n
    out_q = level_q[None] * cos_n - level_i[None] * sin_n
    return out_i, out_q


def mix_float(snapshot, frequencies_hz, rate=SAMPLE_RATE / DECIMATION):
    block = snapshot.reshape(BLOCKS, POINTS)
    n = np.arange(POINTS)
    rotation = np.exp(-2j * np.pi * np.outer(frequencies_hz, n) / rate)
    return block[None] * rotation[:, None, :]


# Replica

def code_rate_word(chip_rate=CHIP_RATE, sample_rate=SAMPLE_RATE):
    return int(round(chip_rate / sample_rate * (1 << RATE_FRACTION_BITS)))


def replica_points(code, start_phase, rate, count=POINTS, decimation=DECIMATION):
    """Sum of the chip signs of the D full-rate samples of each point, in -D..D.

    start_phase and rate are integers in units of 2^-32 chip and 2^-32 chip per sample.
    Chip indices wrap at the code length.
    """
    length = len(code) << RATE_FRACTION_BITS
    m = np.arange(count, dtype=np.int64)[:, None]
    n = np.arange(decimation, dtype=np.int64)[None, :]
    phase = (start_phase + (m * decimation + n) * rate) % length
    sign = 1 - 2 * code[phase >> RATE_FRACTION_BITS]
    return sign.sum(axis=1)


# FFT: radix-2^2 steps, Q14 twiddles from a quarter table

FORWARD_STEPS = [("butterfly", 1024, False), ("butterfly", 512, True), ("twiddle", 1024, None),
                 ("butterfly", 256, False), ("butterfly", 128, True), ("twiddle", 256, None),
                 ("butterfly", 64, False), ("butterfly", 32, True), ("twiddle", 64, None),
                 ("butterfly", 16, False), ("butterfly", 8, True), ("twiddle", 16, None),
                 ("butterfly", 4, False), ("butterfly", 2, True), ("twiddle", 4, None),
                 ("butterfly", 1, False)]
INVERSE_STEPS = [("butterfly", 1, False), ("twiddle", 4, None), ("butterfly", 2, False),
                 ("butterfly", 4, True), ("twiddle", 16, None), ("butterfly", 8, False),
                 ("butterfly", 16, True), ("twiddle", 64, None), ("butterfly", 32, False),
                 ("butterfly", 64, True), ("twiddle", 256, None), ("butterfly", 128, False),
                 ("butterfly", 256, True), ("twiddle", 1024, None), ("butterfly", 512, False),
                 ("butterfly", 1024, True)]


def twiddle_table(inverse=False):
    """W[k] for k below 1,536 from the 512-entry quarter table."""
    n = np.arange(512)
    c = np.array([round(16384 * np.cos(2 * np.pi * v / 2048)) for v in n], dtype=np.int64)
    s = np.array([round(-16384 * np.sin(2 * np.pi * v / 2048)) for v in n], dtype=np.int64)
    re = np.concatenate([c, s, -c])
    im = np.concatenate([s, -c, -s])
    return re, (-im if inverse else im)


def fft_steps(re, im, schedule, inverse, probe=None):
    """Runs the stage table of one direction on frames along the last axis.

    probe, when a dict, gets "max" (largest magnitude before saturation per step) and
    "overflow" (per frame, whether any saturation clipped).
    """
    steps = INVERSE_STEPS if inverse else FORWARD_STEPS
    w_re, w_im = twiddle_table(inverse)
    frames = re.shape[:-1]
    x_re = np.array(re, dtype=np.int64)
    x_im = np.array(im, dtype=np.int64)
    clipped = np.zeros(frames, dtype=bool)
    largest = []
    position = np.arange(POINTS)
    bit = 0

    def clip(value):
        nonlocal clipped
        outside = (value < POINT_MIN) | (value > POINT_MAX)
        clipped |= outside.reshape(frames + (-1,)).any(axis=-1)
        return saturate(value)

    for kind, span, rotated in steps:
        if kind == "twiddle":
            u = position % (2 * span)
            half = span // 2
            k = (u % half) * np.array([0, 2, 1, 3])[u // half] * (1024 // span)
            p_re = x_re * w_re[k] - x_im * w_im[k]
            p_im = x_re * w_im[k] + x_im * w_re[k]
            v_re = (p_re + 8192) >> 14
            v_im = (p_im + 8192) >> 14
            largest.append(max(np.abs(v_re).max(), np.abs(v_im).max()))
            x_re, x_im = clip(v_re), clip(v_im)
            continue
        shift = (schedule >> bit) & 1
        bit += 1
        b_re = x_re.reshape(frames + (-1, 2, span))[..., 1, :]
        b_im = x_im.reshape(frames + (-1, 2, span))[..., 1, :]
        if rotated:
            pair = span if inverse else 2 * span
            turn = (position.reshape(-1, 2, span)[:, 1, :] % (2 * pair)) >= (3 * pair // 2)
            sign = -1 if inverse else 1
            b_re, b_im = np.where(turn, sign * b_im, b_re), np.where(turn, -sign * b_re, b_im)
        a_re = x_re.reshape(frames + (-1, 2, span))[..., 0, :]
        a_im = x_im.reshape(frames + (-1, 2, span))[..., 0, :]
        values = [a_re + b_re, a_im + b_im, a_re - b_re, a_im - b_im]
        if shift:
            values = [(v + 1) >> 1 for v in values]
        largest.append(max(np.abs(v).max() for v in values))
        top_re, top_im, bottom_re, bottom_im = (clip(v) for v in values)
        x_re = np.stack([top_re, bottom_re], axis=-2).reshape(frames + (POINTS,))
        x_im = np.stack([top_im, bottom_im], axis=-2).reshape(frames + (POINTS,))
    if probe is not None:
        probe["max"] = largest
        probe["overflow"] = clipped
    return x_re, x_im


def fft_forward(re, im, schedule, probe=None):
    return fft_steps(re, im, schedule, False, probe)


def fft_inverse(re, im, schedule, probe=None):
    return fft_steps(re, im, schedule, True, probe)


# Code spectrum, product, magnitude and sums

def replica_gain(decimation):
    """Largest e with D 2^e at most REPLICA_LIMIT, and 0 above it."""
    gain = 0
    while gain < 4 and decimation << (gain + 1) <= REPLICA_LIMIT:
        gain += 1
    return gain


def code_spectrum_fixed(replica, probe=None, decimation=DECIMATION):
    """Forward FFT of the replica points, entered as r[m] 2^(10 + e)."""
    re = np.asarray(replica, dtype=np.int64) << (REPLICA_SHIFT + replica_gain(decimation))
    return fft_forward(re, np.zeros_like(re), REPLICA_SCHEDULE, probe)


def product_fixed(x_re, x_im, c_re, c_im):
    """X times the conjugate of C, rounded by PRODUCT_SHIFT and saturated to 16 bits."""
    p_re = x_re * c_re + x_im * c_im
    p_im = x_im * c_re - x_re * c_im
    return saturate(round_shift(p_re, PRODUCT_SHIFT)), saturate(round_shift(p_im, PRODUCT_SHIFT))


def magnitude_fixed(re, im):
    return (re * re + im * im) >> MAGNITUDE_SHIFT


# Peak tracker

class PeakTracker:
    """Streaming top-four list, one cell at a time in stream order."""

    DEPTH = 4
    LAG_REACH = 2

    def __init__(self, wrap=POINTS):
        self.wrap = wrap
        self.entries = []  # (value, cell, bin), largest first, earlier first among equals
        self.total = 0
        self.count = 0

    def neighbour(self, entry, cell, bin_index):
        distance = abs(entry[1] - cell)
        if self.wrap:
            distance = min(distance, self.wrap - distance)
        return distance <= self.LAG_REACH and abs(entry[2] - bin_index) <= 1

    def push(self, value, cell, bin_index):
        near = [e for e in self.entries if self.neighbour(e, cell, bin_index)]
        if any(e[0] >= value for e in near):
            return
        kept = [e for e in self.entries if e not in near]
        if len(kept) == self.DEPTH:
            if value <= kept[-1][0]:
                self.entries = kept
                return
            kept = kept[:-1]
        place = len(kept)
        while place > 0 and kept[place - 1][0] < value:
            place -= 1
        kept.insert(place, (value, cell, bin_index))
        self.entries = kept

    def push_line(self, values, cells, bin_index):
        """Same result as push() for every cell of one line, skipping cells that cannot enter.

        bin_index is the line's bin or an array of one bin per cell.
        """
        bins = np.broadcast_to(bin_index, np.shape(values))
        total = values.sum()
        self.total += int(total) if values.dtype.kind in "iu" else float(total)
        self.count += len(values)
        start = 0
        while start < len(values):
            if len(self.entries) < self.DEPTH:
                self.push(values[start], cells[start], bins[start])
                start += 1
                continue
            floor_value = self.entries[-1][0]
            above = np.nonzero(values[start:] > floor_value)[0]
            if len(above) == 0:
                return
            position = start + above[0]
            self.push(values[position], cells[position], bins[position])
            start = position + 1

    def noise_floor(self):
        return self.total // self.count if isinstance(self.total, int) else self.total / self.count


# Chains

def search_fixed(code_i, code_q, code, shift, frequency_words, rate=None):
    """Returns the cell grid (bins x 2048) of noncoherent sums and the intermediate frames."""
    snap_i, snap_q = capture_fixed(code_i, code_q, shift)
    rate = code_rate_word() if rate is None else rate
    replica = replica_points(code, 0, rate)
    replica_probe, signal_probe, inverse_probe = {}, {}, {}
    c_re, c_im = code_spectrum_fixed(replica, replica_probe)
    m_re, m_im = mix_fixed(snap_i, snap_q, frequency_words)
    x_re, x_im = fft_forward(m_re, m_im, SIGNAL_SCHEDULE, signal_probe)
    p_re, p_im = product_fixed(x_re, x_im, c_re, c_im)
    z_re, z_im = fft_inverse(p_re, p_im, INVERSE_SCHEDULE, inverse_probe)
    grid = magnitude_fixed(z_re, z_im).sum(axis=1)
    clipped = dict(replica=int(replica_probe["overflow"].sum()),
                   signal=int(signal_probe["overflow"].sum()),
                   product=int(((np.abs(p_re) >= POINT_MAX) | (np.abs(p_im) >= POINT_MAX)).sum()),
                   inverse=int(inverse_probe["overflow"].sum()))
    return grid, dict(x=(x_re, x_im), p=(p_re, p_im), z=(z_re, z_im), c=(c_re, c_im),
                      snap=(snap_i, snap_q), clipped=clipped)


def search_float(code_i, code_q, code, frequencies_hz, requantize=None):
    """Floating-point chain; with requantize set it starts from the requantized snapshot."""
    if requantize is None:
        snapshot = capture_float(code_i, code_q)
    else:
        snap_i, snap_q = capture_fixed(code_i, code_q, requantize)
        snapshot = (2 * snap_i + 1) + 1j * (2 * snap_q + 1)
    rate = code_rate_word()
    replica = replica_points(code, 0, rate) / DECIMATION
    c = np.fft.fft(replica)
    x = np.fft.fft(mix_float(snapshot, frequencies_hz), axis=-1)
    z = np.fft.ifft(x * np.conj(c), axis=-1) * POINTS
    return (np.abs(z) ** 2).sum(axis=1)


SEGMENT_POINTS = 1024
SEGMENT_LAGS = SEGMENT_POINTS + 1


def search_segments_fixed(code_i, code_q, code, shift, frequency_words, start_phase, segments,
                          rate=None):
    """Segment search of a long code; returns the tracker over hypotheses h.

    Hypothesis h says that the code phase at snapshot point 0 is start_phase + h*D*R. Slice
    (s, j) starts at start_phase + (1025 s + 1024 + 2048 j)*D*R, and lag t of segment s is
    hypothesis 1025 s + 1024 - t, for t = 0..1024.
    """
    rate = code_rate_word() if rate is None else rate
    step = DECIMATION * rate
    snap_i, snap_q = capture_fixed(code_i, code_q, shift)
    m_re, m_im = mix_fixed(snap_i, snap_q, frequency_words)
    x_re, x_im = fft_forward(m_re, m_im, SIGNAL_SCHEDULE)
    tracker = PeakTracker(wrap=0)
    lags = np.arange(SEGMENT_LAGS)
    for segment in range(segments):
        spectra = []
        for block in range(BLOCKS):
            first = start_phase + (SEGMENT_LAGS * segment + SEGMENT_POINTS + POINTS * block) * step
            points = replica_points(code, first, rate, SEGMENT_POINTS)
            spectra.append(code_spectrum_fixed(np.concatenate([points, np.zeros(POINTS - SEGMENT_POINTS,
                                                                                dtype=np.int64)])))
        c_re = np.stack([c[0] for c in spectra])[None]
        c_im = np.stack([c[1] for c in spectra])[None]
        p_re, p_im = product_fixed(x_re, x_im, c_re, c_im)
        z_re, z_im = fft_inverse(p_re, p_im, INVERSE_SCHEDULE)
        grid = magnitude_fixed(z_re, z_im).sum(axis=1)[:, :SEGMENT_LAGS]
        for b in range(grid.shape[0]):
            tracker.push_line(grid[b], SEGMENT_LAGS * segment + SEGMENT_POINTS - lags, b)
    return tracker


def track_peaks(grid, wrap=POINTS):
    """The tracker over one code's grid of cells, lines in bin order, lags 0 to 2,047."""
    tracker = PeakTracker(wrap)
    cells = np.arange(grid.shape[1])
    for b in range(grid.shape[0]):
        tracker.push_line(grid[b], cells, b)
    return tracker


def standard_bins(first_hz=-10000.0, step_hz=500.0, count=41):
    frequencies = first_hz + step_hz * np.arange(count)
    words = np.round(frequencies / (SAMPLE_RATE / DECIMATION) * (1 << MIXER_PHASE_BITS))
    return frequencies, words.astype(np.int64)
