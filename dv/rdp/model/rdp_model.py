import math
import sys

import numpy as np

MAX_FFT = 1024
MIN_FFT = 16
MAX_CHANNELS = 256
MAX_GUARD = 4
MAX_TRAIN_DOPPLER = 16
MAX_TRAIN_RANGE = 8
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767
WORD_MAX = 2**32 - 1
DESC_BYTES = 64
RECORD_BYTES = 16

STATUS_OK = 0
STATUS_MALFORMED = 1
STATUS_WINDOW = 2
STATUS_READ_ERROR = 3
STATUS_WRITE_ERROR = 4
STATUS_ABORTED = 5

PHASE_FETCH = 0
PHASE_RANGE = 1
PHASE_DOPPLER = 2

CELL_AVERAGE = 0
GREATEST_OF = 1
SMALLEST_OF = 2

CHECK_PASSES = 1
CHECK_N = 2
CHECK_NS = 3
CHECK_C = 4
CHECK_NC = 5
CHECK_CHANNELS = 6
CHECK_R = 7
CHECK_ALIGNMENT = 8
CHECK_DOPPLER_WINDOW = 9
CHECK_RANGE_WINDOW = 10
CHECK_CFAR_MODE = 11
CHECK_RANGE_LIMITS = 12

BUFFER_DESCRIPTOR = 0
BUFFER_ADC = 1
BUFFER_RANGE_CUBE = 2
BUFFER_DOPPLER_CUBE = 3
BUFFER_POWER_MAP = 4
BUFFER_DETECTIONS = 5

FLAG_DOPPLER_TEST = 1
FLAG_RANGE_TEST = 2
FLAG_PEAK_TEST = 4
FLAG_RANGE_LOWER_ONLY = 8
FLAG_RANGE_UPPER_ONLY = 16


# DESCRIPTOR LAYOUT
# field: (word, low bit, width)
DESC_FIELDS = {
    "adc_addr": (0, 0, 40),
    "n": (0, 40, 11),
    "ns": (0, 52, 11),
    "chirp_stride": (1, 0, 32),
    "chan_stride": (1, 32, 32),
    "range_cube_addr": (2, 0, 40),
    "c": (2, 40, 9),
    "nc": (2, 52, 9),
    "doppler_cube_addr": (3, 0, 40),
    "channels": (3, 40, 9),
    "r_bins": (3, 52, 11),
    "power_map_addr": (4, 0, 40),
    "range_scale": (4, 40, 10),
    "doppler_scale": (4, 52, 8),
    "det_list_addr": (5, 0, 40),
    "capacity": (5, 40, 16),
    "power_shift": (5, 56, 5),
    "range_pass": (6, 0, 1),
    "doppler_pass": (6, 1, 1),
    "write_doppler_cube": (6, 2, 1),
    "write_power_map": (6, 3, 1),
    "cfar": (6, 4, 1),
    "doppler_test": (6, 5, 1),
    "range_test": (6, 6, 1),
    "peak_test": (6, 7, 1),
    "doppler_mode": (6, 8, 2),
    "range_mode": (6, 10, 2),
    "doppler_guard": (6, 12, 3),
    "doppler_train": (6, 16, 5),
    "range_guard": (6, 24, 3),
    "range_train": (6, 28, 4),
    "doppler_alpha": (6, 32, 16),
    "range_alpha": (6, 48, 16),
    "min_range": (7, 0, 11),
    "max_range": (7, 16, 11),
    "tag": (7, 32, 32),
}


def _named_bits(word):
    mask = 0
    for w, low, width in DESC_FIELDS.values():
        if w == word:
            mask |= ((1 << width) - 1) << low
    return mask


def encode_desc(fields, reserved=0):
    """Pack a descriptor into its 64 bytes.

    fields maps the names of the descriptor table (see DESC_FIELDS) to
    non-negative integers; a missing field is 0, here and in every function
    that takes a descriptor dict. A value wider than its
    field or an unknown name raises ValueError. reserved is a 64-bit pattern
    placed in the reserved bits of every word, to check that they are
    ignored.
    """
    words = [0] * 8
    for name, value in fields.items():
        if name not in DESC_FIELDS:
            raise ValueError(f"unknown descriptor field {name}")
        word, low, width = DESC_FIELDS[name]
        value = int(value)
        if value < 0 or value >> width:
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        words[word] |= value << low
    for word in range(8):
        words[word] |= reserved & ~_named_bits(word) & (2**64 - 1)
    return b"".join(w.to_bytes(8, "little") for w in words)


def decode_desc(data):
    """Unpack 64 descriptor bytes into a dict of every field of the table."""
    data = bytes(data)
    if len(data) != DESC_BYTES:
        raise ValueError("a descriptor is 64 bytes")
    words = [int.from_bytes(data[8 * w:8 * w + 8], "little") for w in range(8)]
    return {name: (words[w] >> low) & ((1 << width) - 1)
            for name, (w, low, width) in DESC_FIELDS.items()}


def _complete(desc):
    # Fields left out of a dict read as zero
    full = dict.fromkeys(DESC_FIELDS, 0)
    full.update(desc)
    return full


# CHECKS
def _power_of_two_in(value, low, high):
    return low <= value <= high and value & (value - 1) == 0


def _test_enabled(desc, name):
    return bool(desc[name]) and bool(desc["cfar"])


def buffer_extents(desc):
    """Buffers that a frame uses, in the order of the window check.

    Returns a list of (buffer number, first byte address, length in bytes)
    for the buffers whose check applies to this descriptor.
    """
    d = _complete(desc)
    extents = []
    if d["range_pass"]:
        length = ((d["nc"] - 1) * d["chirp_stride"] + (d["channels"] - 1) * d["chan_stride"]
                  + 8 * ((d["ns"] + 1) // 2))
        extents.append((BUFFER_ADC, d["adc_addr"], length))
    extents.append((BUFFER_RANGE_CUBE, d["range_cube_addr"], 4 * d["n"] * d["c"] * d["channels"]))
    if d["doppler_pass"] and d["write_doppler_cube"]:
        extents.append((BUFFER_DOPPLER_CUBE, d["doppler_cube_addr"],
                        4 * d["c"] * d["channels"] * d["r_bins"]))
    if d["doppler_pass"] and d["write_power_map"]:
        extents.append((BUFFER_POWER_MAP, d["power_map_addr"], 4 * d["c"] * d["r_bins"]))
    if d["cfar"] and d["capacity"] > 0:
        extents.append((BUFFER_DETECTIONS, d["det_list_addr"], 16 * d["capacity"]))
    return extents


def inside_window(window, first, length):
    """True when bytes first .. first+length-1 lie in window = (base, limit)."""
    base, limit = window
    return base <= first and first + length - 1 <= limit


def _malformed(d, max_n, max_c):
    range_pass = bool(d["range_pass"])
    doppler_pass = bool(d["doppler_pass"])
    if not (range_pass or doppler_pass) or (d["cfar"] and not doppler_pass):
        return CHECK_PASSES
    if not _power_of_two_in(d["n"], MIN_FFT, max_n):
        return CHECK_N
    if range_pass and (d["ns"] == 0 or d["ns"] > d["n"]):
        return CHECK_NS
    if not _power_of_two_in(d["c"], MIN_FFT, max_c):
        return CHECK_C
    if d["nc"] == 0 or d["nc"] > d["c"]:
        return CHECK_NC
    if d["channels"] == 0 or d["channels"] > MAX_CHANNELS:
        return CHECK_CHANNELS
    if doppler_pass and (d["r_bins"] < 8 or d["r_bins"] > d["n"] or d["r_bins"] % 8):
        return CHECK_R
    used = [d["range_cube_addr"]]
    if range_pass:
        used += [d["adc_addr"], d["chirp_stride"], d["chan_stride"]]
    if doppler_pass and d["write_doppler_cube"]:
        used.append(d["doppler_cube_addr"])
    if doppler_pass and d["write_power_map"]:
        used.append(d["power_map_addr"])
    if d["cfar"] and d["capacity"] > 0:
        used.append(d["det_list_addr"])
    if any(value % 8 for value in used):
        return CHECK_ALIGNMENT
    doppler_test = _test_enabled(d, "doppler_test")
    range_test = _test_enabled(d, "range_test")
    if doppler_test:
        guard, train = d["doppler_guard"], d["doppler_train"]
        if (guard > MAX_GUARD or not _power_of_two_in(train, 1, MAX_TRAIN_DOPPLER)
                or 2 * (guard + train) + 1 > d["c"]):
            return CHECK_DOPPLER_WINDOW
    if range_test:
        guard, train = d["range_guard"], d["range_train"]
        if (guard > MAX_GUARD or not _power_of_two_in(train, 1, MAX_TRAIN_RANGE)
                or 2 * (guard + train) + 1 > d["r_bins"]):
            return CHECK_RANGE_WINDOW
    if (doppler_test and d["doppler_mode"] == 3) or (range_test and d["range_mode"] == 3):
        return CHECK_CFAR_MODE
    if d["cfar"] and (d["min_range"] > d["max_range"] or d["max_range"] >= d["r_bins"]):
        return CHECK_RANGE_LIMITS
    return 0


def check(desc, window, max_n, max_c, desc_addr=None):
    """Checks of a fetched descriptor, in the order of the specification.

    desc is a dict as from decode_desc, window is (base, limit) with limit
    the last byte inside, max_n and max_c are MaxRangeFft and MaxDopplerFft
    of the build. Returns (status, detail): (STATUS_OK, 0), (STATUS_MALFORMED,
    check number) or (STATUS_WINDOW, buffer number). With desc_addr given, the
    64-byte descriptor is checked against the window first (detail 0).
    """
    if desc_addr is not None and not inside_window(window, desc_addr, DESC_BYTES):
        return STATUS_WINDOW, BUFFER_DESCRIPTOR
    number = _malformed(_complete(desc), max_n, max_c)
    if number:
        return STATUS_MALFORMED, number
    for buffer, first, length in buffer_extents(desc):
        if not inside_window(window, first, length):
            return STATUS_WINDOW, buffer
    return STATUS_OK, 0


# FIXED-POINT STEPS
def sat16(value):
    """Clamp to int16. Returns (clamped int64 array, number of clamped values)."""
    value = np.asarray(value, dtype=np.int64)
    clamped = np.clip(value, SAMPLE_MIN, SAMPLE_MAX)
    return clamped, int(np.count_nonzero(clamped != value))


def window_fixed(re, im, table, size=None):
    """Window of one pass on int arrays whose last axis holds the real samples.

    Sample k becomes sat16((x * table[k] + 2^14) >> 15) per component; the
    output is zero-padded to size entries (default: no padding). Returns
    (re, im, saturations) with int64 arrays and the count of clamped
    components.
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    samples = re.shape[-1]
    size = samples if size is None else size
    coef = np.asarray(table, dtype=np.int64)[:samples]
    out_re, sat_re = sat16((re * coef + (1 << 14)) >> 15)
    out_im, sat_im = sat16((im * coef + (1 << 14)) >> 15)
    pad = [(0, 0)] * (re.ndim - 1) + [(0, size - samples)]
    return np.pad(out_re, pad), np.pad(out_im, pad), sat_re + sat_im


def _round_half_away(value):
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


_TWIDDLES = None


def twiddle_table():
    """The 1024-entry twiddle table W(k) as two int64 arrays (re, im)."""
    global _TWIDDLES
    if _TWIDDLES is None:
        angle = 2.0 * np.pi * np.arange(MAX_FFT) / MAX_FFT
        _TWIDDLES = (_round_half_away(32768.0 * np.cos(angle)).astype(np.int64),
                     _round_half_away(-32768.0 * np.sin(angle)).astype(np.int64))
    return _TWIDDLES


def _step_output(value, scaled, counts):
    # A scaled output is clamped as well: v = 65535 gives 32768, which a
    # sample cannot hold. It counts as a saturation like any other clamp.
    if scaled:
        value = (value + 1) >> 1
    clamped = np.clip(value, SAMPLE_MIN, SAMPLE_MAX)
    counts += np.count_nonzero(clamped != value, axis=tuple(range(counts.ndim, value.ndim)))
    return clamped


def _butterfly(a_re, a_im, b_re, b_im, scaled, counts):
    return (_step_output(a_re + b_re, scaled, counts), _step_output(a_im + b_im, scaled, counts),
            _step_output(a_re - b_re, scaled, counts), _step_output(a_im - b_im, scaled, counts))


def _twiddle_multiply(x_re, x_im, index, counts):
    table_re, table_im = twiddle_table()
    w_re = table_re[index]
    w_im = table_im[index]
    re = (x_re * w_re - x_im * w_im + (1 << 14)) >> 15
    im = (x_re * w_im + x_im * w_re + (1 << 14)) >> 15
    return _step_output(re, False, counts), _step_output(im, False, counts)


def bitrev(value, bits):
    """value with its low bits reversed."""
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def fft_fixed(re, im, scale_mask, per_vector=False):
    """Bit-exact FFT of int arrays whose last axis is the vector (length M).

    Decimation in frequency as specified: a radix-2 first step with twiddles
    for odd log2 M, then pairs of steps with -j inside the second butterfly
    and twiddles W_L^(i*e_q) after each pair. Bit s of scale_mask scales
    radix-2 step s. Returns (re, im, saturations) in natural bin order;
    saturations is the total of clamped components as an int, or an int64
    array over the leading axes with per_vector=True.
    """
    x_re = np.array(re, dtype=np.int64)
    x_im = np.array(im, dtype=np.int64)
    size = x_re.shape[-1]
    log = size.bit_length() - 1
    if size != 1 << log or not 4 <= size <= MAX_FFT:
        raise ValueError(f"FFT size {size} is not a power of two from 4 to {MAX_FFT}")
    lead = x_re.shape[:-1]
    counts = np.zeros(lead, dtype=np.int64)
    step = 0

    # Radix-2 first step
    if log % 2:
        half = size // 2
        top_re, top_im, bot_re, bot_im = _butterfly(
            x_re[..., :half], x_im[..., :half], x_re[..., half:], x_im[..., half:],
            (scale_mask >> step) & 1, counts)
        bot_re, bot_im = _twiddle_multiply(bot_re, bot_im, np.arange(half) * (MAX_FFT // size),
                                           counts)
        x_re = np.concatenate([top_re, bot_re], axis=-1)
        x_im = np.concatenate([top_im, bot_im], axis=-1)
        step += 1
        length = half
    else:
        length = size

    # Pairs of steps
    while length >= 4:
        blocks = size // length
        quarter = length // 4
        b_re = x_re.reshape(lead + (blocks, 2, 2, quarter))
        b_im = x_im.reshape(lead + (blocks, 2, 2, quarter))

        first = _butterfly(b_re[..., 0, :, :], b_im[..., 0, :, :],
                           b_re[..., 1, :, :], b_im[..., 1, :, :],
                           (scale_mask >> step) & 1, counts)
        step += 1
        # halves of each block: [..., half, quarter index, i]
        h_re = np.stack([first[0], first[2]], axis=-3)
        h_im = np.stack([first[1], first[3]], axis=-3)

        a_re, a_im = h_re[..., 0, :], h_im[..., 0, :]
        c_re, c_im = h_re[..., 1, :], h_im[..., 1, :]
        rot_re = np.stack([c_re[..., 0, :], c_im[..., 1, :]], axis=-2)
        rot_im = np.stack([c_im[..., 0, :], -c_re[..., 1, :]], axis=-2)
        second = _butterfly(a_re, a_im, rot_re, rot_im, (scale_mask >> step) & 1, counts)
        step += 1
        # quarters q = 2*half + (0 top, 1 bottom)
        q_re = np.stack([second[0], second[2]], axis=-2).reshape(lead + (blocks, 4, quarter))
        q_im = np.stack([second[1], second[3]], axis=-2).reshape(lead + (blocks, 4, quarter))

        exponent = np.array([0, 2, 1, 3])[:, None] * np.arange(quarter)[None, :]
        q_re, q_im = _twiddle_multiply(q_re, q_im, exponent * (MAX_FFT // length), counts)
        x_re = q_re.reshape(lead + (size,))
        x_im = q_im.reshape(lead + (size,))
        length //= 4

    order = np.array([bitrev(k, log) for k in range(size)])
    saturations = counts if per_vector else int(counts.sum())
    return x_re[..., order], x_im[..., order], saturations


def fft_float(re, im):
    """float64 FFT of the same input divided by M, as a complex array."""
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    return np.fft.fft(x, axis=-1) / x.shape[-1]


def power_fixed(re, im, shift):
    """(i^2 + q^2) >> shift as int64."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    return (re * re + im * im) >> shift


def integrate(powers):
    """Sum over axis 0 (the channels, in order) with a clamp at 2^32-1.

    Returns (sums, saturations): one saturation per clamping addition.
    """
    powers = np.asarray(powers, dtype=np.int64)
    total = powers[0].copy()
    saturations = 0
    for channel in range(1, powers.shape[0]):
        total = total + powers[channel]
        over = total > WORD_MAX
        saturations += int(np.count_nonzero(over))
        total[over] = WORD_MAX
    return total, saturations


# CFAR
def _combine(mode, low, high, train):
    if mode == CELL_AVERAGE:
        return low + high, 2 * train
    if mode == GREATEST_OF:
        return np.maximum(low, high), train
    if mode == SMALLEST_OF:
        return np.minimum(low, high), train
    raise ValueError(f"CFAR mode {mode}")


def cfar_map(power_map, desc):
    """Cell-level CFAR result: (detect, flags, doppler_noise, range_noise).

    Every array has the shape of the map (R, C); detect is boolean.
    """
    desc = _complete(desc)
    power = np.asarray(power_map, dtype=np.int64)
    rows, cols = power.shape
    row = np.arange(rows)[:, None]
    detect = np.broadcast_to((row >= desc["min_range"]) & (row <= desc["max_range"]),
                             power.shape).copy()
    flags = np.zeros(power.shape, dtype=np.int64)
    doppler_noise = np.zeros(power.shape, dtype=np.int64)
    range_noise = np.zeros(power.shape, dtype=np.int64)

    # Doppler test, circular
    if desc["doppler_test"]:
        flags |= FLAG_DOPPLER_TEST
        guard, train = desc["doppler_guard"], desc["doppler_train"]
        low = sum(np.roll(power, k, axis=1) for k in range(guard + 1, guard + train + 1))
        high = sum(np.roll(power, -k, axis=1) for k in range(guard + 1, guard + train + 1))
        total, count = _combine(desc["doppler_mode"], low, high, train)
        detect &= power * count * 256 >= desc["doppler_alpha"] * total
        doppler_noise = total >> (count.bit_length() - 1)

    # Range test, one side stands in for a missing one
    if desc["range_test"]:
        flags |= FLAG_RANGE_TEST
        guard, train = desc["range_guard"], desc["range_train"]
        reach = guard + train
        padded = np.pad(power, ((reach, reach), (0, 0)))
        low = sum(padded[reach - k:reach - k + rows] for k in range(guard + 1, reach + 1))
        high = sum(padded[reach + k:reach + k + rows] for k in range(guard + 1, reach + 1))
        low_ok = np.broadcast_to(row - reach >= 0, power.shape)
        high_ok = np.broadcast_to(row + reach <= rows - 1, power.shape)
        low = np.where(low_ok, low, high)
        high = np.where(high_ok, high, low)
        flags |= np.where(low_ok & ~high_ok, FLAG_RANGE_LOWER_ONLY, 0)
        flags |= np.where(high_ok & ~low_ok, FLAG_RANGE_UPPER_ONLY, 0)
        total, count = _combine(desc["range_mode"], low, high, train)
        detect &= power * count * 256 >= desc["range_alpha"] * total
        range_noise = total >> (count.bit_length() - 1)

    # Peak test
    if desc["peak_test"]:
        flags |= FLAG_PEAK_TEST
        detect &= power >= np.roll(power, 1, axis=1)
        detect &= power >= np.roll(power, -1, axis=1)
        detect[1:] &= power[1:] >= power[:-1]
        detect[:-1] &= power[:-1] >= power[1:]

    return detect, flags, doppler_noise, range_noise


def cfar(power_map, desc, all_records=False):
    """CFAR over a power map P[r][d] (R x C, values below 2^32).

    Returns (records, count): records are dicts with range_bin, doppler_bin,
    flags (bits 4:0 of the record's flag field), power, doppler_noise and
    range_noise, in raster order; only the first desc["capacity"] unless
    all_records is set. count is every detection.
    """
    desc = _complete(desc)
    power = np.asarray(power_map, dtype=np.int64)
    detect, flags, doppler_noise, range_noise = cfar_map(power, desc)
    cells = list(zip(*np.nonzero(detect)))
    count = len(cells)
    if not all_records:
        cells = cells[:desc["capacity"]]
    records = [{"range_bin": int(r), "doppler_bin": int(d), "flags": int(flags[r, d]),
                "power": int(power[r, d]), "doppler_noise": int(doppler_noise[r, d]),
                "range_noise": int(range_noise[r, d])} for r, d in cells]
    return records, count


def encode_record(record):
    """16 bytes of a detection record dict."""
    word0 = (record["range_bin"] | record["doppler_bin"] << 16 | record["flags"] << 24
             | record["power"] << 32)
    word1 = record["doppler_noise"] | record["range_noise"] << 32
    return word0.to_bytes(8, "little") + word1.to_bytes(8, "little")


def decode_record(data):
    """Record dict of 16 bytes."""
    word0 = int.from_bytes(bytes(data[:8]), "little")
    word1 = int.from_bytes(bytes(data[8:16]), "little")
    return {"range_bin": word0 & 0xFFFF, "doppler_bin": (word0 >> 16) & 0xFF,
            "flags": (word0 >> 24) & 0x1F, "power": word0 >> 32,
            "doppler_noise": word1 & WORD_MAX, "range_noise": word1 >> 32}


def _float_sides(power, reach_low, reach_high, axis, circular):
    # Window sums from cumulative sums: cells at offsets reach_low..reach_high
    size = power.shape[axis]
    if circular:
        tiled = np.concatenate([power, power, power], axis=axis)
    else:
        pad = np.zeros_like(power)
        tiled = np.concatenate([pad, power, pad], axis=axis)
    cumulative = np.cumsum(tiled, axis=axis)
    cumulative = np.concatenate([np.zeros_like(np.take(cumulative, [0], axis=axis)), cumulative],
                                axis=axis)
    index = np.arange(size) + size
    upper = np.take(cumulative, index + reach_high + 1, axis=axis)
    lower = np.take(cumulative, index + reach_low, axis=axis)
    return upper - lower


def cfar_float(power_map, desc, margin=1e-3):
    """float64 CFAR on the same map, written independently of cfar_map.

    Returns (detect, near): boolean maps of the detections and of the cells
    within margin (relative) of a threshold of an enabled test.
    """
    desc = _complete(desc)
    power = np.asarray(power_map, dtype=np.float64)
    rows, cols = power.shape
    row = np.arange(rows)[:, None] * np.ones((1, cols))
    detect = (row >= desc["min_range"]) & (row <= desc["max_range"])
    near = np.zeros(power.shape, dtype=bool)

    def apply(low, high, mode, train, alpha):
        nonlocal detect, near
        if mode == CELL_AVERAGE:
            noise = (low + high) / (2 * train)
        elif mode == GREATEST_OF:
            noise = np.maximum(low, high) / train
        else:
            noise = np.minimum(low, high) / train
        threshold = alpha / 256.0 * noise
        detect &= power >= threshold
        near |= np.abs(power - threshold) <= margin * threshold

    if desc["doppler_test"]:
        guard, train = desc["doppler_guard"], desc["doppler_train"]
        low = _float_sides(power, -(guard + train), -(guard + 1), 1, True)
        high = _float_sides(power, guard + 1, guard + train, 1, True)
        apply(low, high, desc["doppler_mode"], train, desc["doppler_alpha"])
    if desc["range_test"]:
        guard, train = desc["range_guard"], desc["range_train"]
        low = _float_sides(power, -(guard + train), -(guard + 1), 0, False)
        high = _float_sides(power, guard + 1, guard + train, 0, False)
        low_ok = row >= guard + train
        high_ok = row + guard + train < rows
        apply(np.where(low_ok, low, high), np.where(high_ok, high, low),
              desc["range_mode"], train, desc["range_alpha"])
    if desc["peak_test"]:
        neighbours = [np.roll(power, 1, axis=1), np.roll(power, -1, axis=1)]
        above = np.vstack([np.full((1, cols), -np.inf), power[:-1]])
        below = np.vstack([power[1:], np.full((1, cols), -np.inf)])
        for other in neighbours + [above, below]:
            detect &= power >= other
    return detect, near


def cfar_compare(power_map, desc, margin=1e-3):
    """Fixed CFAR against the float64 CFAR on the same map.

    Returns (differ, near): lists of (r, d) cells where the two disagree,
    away from every threshold and within margin of one.
    """
    detect = cfar_map(power_map, desc)[0]
    float_detect, near = cfar_float(power_map, desc, margin)
    differ = detect != float_detect
    cells = lambda mask: [(int(r), int(d)) for r, d in zip(*np.nonzero(mask))]
    return cells(differ & ~near), cells(differ & near)


# MEMORY
class Memory:
    """Byte-addressed sparse memory of 4 KB pages, little-endian.

    Bytes never written read as fill. write(addr, data) stores the bytes of
    a numpy array or bytes object; read(addr, count, dtype) returns count
    elements of dtype. read_samples and write_samples move complex int16
    samples (I in the low half of each 32-bit word). pages maps a page
    number (address // PAGE) to its PAGE bytes as a uint8 array, for
    writing memory images.
    """

    PAGE = 4096

    def __init__(self, fill=0):
        self.fill = fill
        self.pages = {}

    def write_bytes(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        offset = 0
        while offset < len(data):
            page, start = divmod(addr + offset, self.PAGE)
            take = min(self.PAGE - start, len(data) - offset)
            if page not in self.pages:
                self.pages[page] = np.full(self.PAGE, self.fill, dtype=np.uint8)
            self.pages[page][start:start + take] = data[offset:offset + take]
            offset += take

    def read_bytes(self, addr, count):
        out = np.empty(count, dtype=np.uint8)
        offset = 0
        while offset < count:
            page, start = divmod(addr + offset, self.PAGE)
            take = min(self.PAGE - start, count - offset)
            stored = self.pages.get(page)
            out[offset:offset + take] = self.fill if stored is None else stored[start:start + take]
            offset += take
        return out.tobytes()

    def write(self, addr, data):
        if isinstance(data, (bytes, bytearray)):
            self.write_bytes(addr, data)
        else:
            array = np.ascontiguousarray(data)
            self.write_bytes(addr, array.astype(array.dtype.newbyteorder("<")).tobytes())

    def read(self, addr, count, dtype=np.uint8):
        dtype = np.dtype(dtype).newbyteorder("<")
        return np.frombuffer(self.read_bytes(addr, count * dtype.itemsize), dtype=dtype).copy()

    def read_samples(self, addr, count):
        pairs = self.read(addr, 2 * count, np.int16).reshape(count, 2).astype(np.int64)
        return pairs[:, 0], pairs[:, 1]

    def write_samples(self, addr, re, im):
        pairs = np.stack([np.asarray(re).ravel(), np.asarray(im).ravel()], axis=-1)
        self.write(addr, pairs.astype(np.int16))


# FRAME
def completion_words(result):
    """Words 0..5 of a completion from run_frame's fields."""
    return [result["status"] | result["detail"] << 4 | result["phase"] << 8
            | int(result["overflow"]) << 16,
            result["tag"],
            min(result["detections"], WORD_MAX),
            min(result["range_saturations"], WORD_MAX),
            min(result["doppler_saturations"], WORD_MAX),
            min(result["power_saturations"], WORD_MAX)]


def _range_pass(mem, d, range_table):
    n, ns = d["n"], d["ns"]
    chirps = np.arange(d["nc"])
    saturations = 0
    for channel in range(d["channels"]):
        re = np.empty((d["nc"], ns), dtype=np.int64)
        im = np.empty((d["nc"], ns), dtype=np.int64)
        for chirp in chirps:
            addr = d["adc_addr"] + chirp * d["chirp_stride"] + channel * d["chan_stride"]
            re[chirp], im[chirp] = mem.read_samples(addr, ns)
        w_re, w_im, window_sat = window_fixed(re, im, range_table, n)
        f_re, f_im, fft_sat = fft_fixed(w_re, w_im, d["range_scale"])
        saturations += window_sat + fft_sat
        mem.write_samples(d["range_cube_addr"] + 4 * channel * d["c"] * n, f_re, f_im)
    return saturations


def _doppler_pass(mem, d, doppler_table):
    n, c, nc, channels = d["n"], d["c"], d["nc"], d["channels"]
    doppler_saturations = 0
    power_saturations = 0
    power_map = np.zeros((d["r_bins"], c), dtype=np.int64)
    for tile in range(d["r_bins"] // 8):
        bins = slice(8 * tile, 8 * tile + 8)
        re = np.empty((channels, 8, nc), dtype=np.int64)
        im = np.empty((channels, 8, nc), dtype=np.int64)
        for channel in range(channels):
            for chirp in range(nc):
                addr = d["range_cube_addr"] + 4 * ((channel * c + chirp) * n + 8 * tile)
                re[channel, :, chirp], im[channel, :, chirp] = mem.read_samples(addr, 8)
        w_re, w_im, window_sat = window_fixed(re, im, doppler_table, c)
        f_re, f_im, fft_sat = fft_fixed(w_re, w_im, d["doppler_scale"])
        doppler_saturations += window_sat + fft_sat
        if d["write_doppler_cube"]:
            for channel in range(channels):
                for offset in range(8):
                    r = 8 * tile + offset
                    mem.write_samples(d["doppler_cube_addr"] + 4 * ((r * channels + channel) * c),
                                      f_re[channel, offset], f_im[channel, offset])
        powers = power_fixed(f_re, f_im, d["power_shift"])
        power_map[bins], saturations = integrate(powers)
        power_saturations += saturations
        if d["write_power_map"]:
            mem.write(d["power_map_addr"] + 4 * 8 * tile * c, power_map[bins].astype(np.uint32))
    return power_map, doppler_saturations, power_saturations


def run_frame(mem, desc_addr, window, range_table, doppler_table, max_n, max_c):
    """Run one frame on mem as the engine would, without bus errors or aborts.

    mem is a Memory, desc_addr the pushed address (multiple of 64), window
    (base, limit), range_table and doppler_table the window coefficients
    (at least Ns and Nc entries), max_n and max_c the build's MaxRangeFft
    and MaxDopplerFft. The buffers of the frame are written into mem.
    Returns a dict with status, detail, phase, overflow, tag, detections,
    range_saturations, doppler_saturations, power_saturations, words
    (completion words 0..5), desc (decoded, None if not fetched), records
    (the records written), power_map (R x C int64 array or None) and
    records_all (every detection).
    """
    if desc_addr % DESC_BYTES:
        raise ValueError("a descriptor address is a multiple of 64")
    result = {"status": STATUS_OK, "detail": 0, "phase": PHASE_FETCH, "overflow": False,
              "tag": 0, "detections": 0, "range_saturations": 0, "doppler_saturations": 0,
              "power_saturations": 0, "desc": None, "records": [], "records_all": [],
              "power_map": None}

    # Fetch and check
    if not inside_window(window, desc_addr, DESC_BYTES):
        result["status"], result["detail"] = STATUS_WINDOW, BUFFER_DESCRIPTOR
        result["words"] = completion_words(result)
        return result
    d = decode_desc(mem.read_bytes(desc_addr, DESC_BYTES))
    result["desc"] = d
    result["tag"] = d["tag"]
    result["status"], result["detail"] = check(d, window, max_n, max_c)
    if result["status"] != STATUS_OK:
        result["words"] = completion_words(result)
        return result

    # Passes
    if d["range_pass"]:
        result["phase"] = PHASE_RANGE
        result["range_saturations"] = _range_pass(mem, d, range_table)
    if d["doppler_pass"]:
        result["phase"] = PHASE_DOPPLER
        power_map, doppler_sat, power_sat = _doppler_pass(mem, d, doppler_table)
        result["power_map"] = power_map
        result["doppler_saturations"] = doppler_sat
        result["power_saturations"] = power_sat
        if d["cfar"]:
            records, count = cfar(power_map, d, all_records=True)
            result["records_all"] = records
            result["records"] = records[:d["capacity"]]
            result["detections"] = count
            result["overflow"] = count > d["capacity"]
            for index, record in enumerate(result["records"]):
                mem.write_bytes(d["det_list_addr"] + RECORD_BYTES * index, encode_record(record))
    result["words"] = completion_words(result)
    return result


# SELF-TEST
def accuracy_inputs(rng, size, vectors, level):
    """Test vectors for the accuracy target: random samples in the disc of
    radius level, a complex tone and a real cosine of amplitude level.
    Components outside the disc are avoided on purpose: a twiddle product
    of such a sample may clamp, which the target does not cover."""
    radius = level * np.sqrt(rng.uniform(0, 1, (vectors, size)))
    phase = rng.uniform(0, 2 * np.pi, (vectors, size))
    k = np.arange(size)
    tone = level * np.exp(2j * np.pi * rng.uniform(0, size) * k / size)
    cosine = level * np.cos(2 * np.pi * int(rng.integers(1, size // 2)) * k / size)
    re = np.vstack([radius * np.cos(phase), tone.real, cosine])
    im = np.vstack([radius * np.sin(phase), tone.imag, np.zeros(size)])
    return np.round(re).astype(np.int64), np.round(im).astype(np.int64)


def accuracy(re, im, f_re, f_im):
    """(worst rms, peak) error per component over a vector, in LSB, of an FFT
    result against fft_float of its input."""
    exact = fft_float(re, im)
    error = np.concatenate([f_re - exact.real, f_im - exact.imag], axis=0)
    return float(np.sqrt(np.mean(error ** 2, axis=-1)).max()), float(np.abs(error).max())


def _self_test():
    rng = np.random.default_rng(7)
    failures = 0

    # FFT accuracy with every step scaled
    for log in range(4, 11):
        for level in (32767, 20):
            re, im = accuracy_inputs(rng, 1 << log, 8, level)
            f_re, f_im, _ = fft_fixed(re, im, (1 << 10) - 1)
            rms, peak = accuracy(re, im, f_re, f_im)
            ok = rms <= 1.5 and peak <= 6.0
            failures += not ok
            print(f"fft {1 << log:5d} level {level:5d} rms {rms:.3f} LSB peak {peak:.3f} LSB "
                  f"{'ok' if ok else 'FAIL'}")

    # Components full scale on their own: outside the target, shown only
    for log in range(4, 11):
        re = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, (8, 1 << log))
        im = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, (8, 1 << log))
        f_re, f_im, saturations = fft_fixed(re, im, (1 << 10) - 1)
        rms, peak = accuracy(re, im, f_re, f_im)
        print(f"fft {1 << log:5d} square full scale rms {rms:.3f} LSB peak {peak:.3f} LSB "
              f"saturations {saturations} (not a target)")

    # Descriptor round trip, reserved bits ignored
    fields = {name: int(rng.integers(0, 1 << width)) for name, (_, _, width) in DESC_FIELDS.items()}
    if decode_desc(encode_desc(fields, reserved=2**64 - 1)) != fields:
        print("descriptor round trip FAIL")
        failures += 1

    # Each check fires on its own, in order
    good = {"range_pass": 1, "doppler_pass": 1, "cfar": 1, "n": 64, "ns": 64, "c": 32, "nc": 32,
            "channels": 2, "r_bins": 16, "chirp_stride": 256, "chan_stride": 8192,
            "doppler_test": 1, "range_test": 1, "doppler_train": 4, "range_train": 2,
            "max_range": 15, "capacity": 1, "det_list_addr": 0x100000, "adc_addr": 0x200000,
            "range_cube_addr": 0x300000}
    broken = [(CHECK_PASSES, {"range_pass": 0, "doppler_pass": 0}),
              (CHECK_PASSES, {"doppler_pass": 0}),
              (CHECK_N, {"n": 48}), (CHECK_N, {"n": 1024}), (CHECK_NS, {"ns": 65}),
              (CHECK_NS, {"ns": 0}), (CHECK_C, {"c": 8}), (CHECK_NC, {"nc": 33}),
              (CHECK_CHANNELS, {"channels": 257}), (CHECK_R, {"r_bins": 12}),
              (CHECK_R, {"r_bins": 72}), (CHECK_ALIGNMENT, {"chan_stride": 8196}),
              (CHECK_DOPPLER_WINDOW, {"doppler_train": 3}),
              (CHECK_DOPPLER_WINDOW, {"doppler_guard": 4, "doppler_train": 16}),
              (CHECK_RANGE_WINDOW, {"range_guard": 5}), (CHECK_CFAR_MODE, {"range_mode": 3}),
              (CHECK_RANGE_LIMITS, {"max_range": 16})]
    window = (0, 2**40 - 1)
    outcomes = [check(good, window, 512, 256) == (STATUS_OK, 0)]
    for number, change in broken:
        outcomes.append(check(dict(good, **change), window, 512, 256) == (STATUS_MALFORMED, number))
    outcomes.append(check(good, (0x100000, 0x100000 + 15), 512, 256) == (STATUS_WINDOW, BUFFER_ADC))
    outcomes.append(check(good, (0x100000, 2**40 - 1), 512, 256, desc_addr=0x1000)
                    == (STATUS_WINDOW, BUFFER_DESCRIPTOR))
    late = (0x200000, 2**40 - 1)
    outcomes.append(check(dict(good, capacity=0), late, 512, 256) == (STATUS_OK, 0))
    outcomes.append(check(good, late, 512, 256) == (STATUS_WINDOW, BUFFER_DETECTIONS))
    failures += outcomes.count(False)
    print(f"checks: {outcomes.count(True)} of {len(outcomes)} ok")

    # Fixed and float CFAR agree away from thresholds
    cases = 0
    for trial in range(60):
        rows = 8 * int(rng.integers(1, 9))
        cols = 1 << int(rng.integers(4, 8))
        desc = {"min_range": int(rng.integers(0, rows // 2)), "max_range": rows - 1,
                "doppler_test": int(rng.integers(0, 2)), "range_test": int(rng.integers(0, 2)),
                "peak_test": int(rng.integers(0, 2)),
                "doppler_mode": int(rng.integers(0, 3)), "range_mode": int(rng.integers(0, 3)),
                "doppler_guard": int(rng.integers(0, 5)),
                "doppler_train": 1 << int(rng.integers(0, 5)),
                "range_guard": int(rng.integers(0, 5)), "range_train": 1 << int(rng.integers(0, 4)),
                "doppler_alpha": int(rng.integers(0, 1 << 16)),
                "range_alpha": int(rng.integers(0, 1 << 16)),
                "capacity": 0}
        if 2 * (desc["doppler_guard"] + desc["doppler_train"]) + 1 > cols:
            desc["doppler_test"] = 0
        if 2 * (desc["range_guard"] + desc["range_train"]) + 1 > rows:
            desc["range_test"] = 0
        scale = int(rng.choice([16, 1 << 20, WORD_MAX]))
        power = rng.integers(0, scale, (rows, cols), endpoint=True)
        if trial % 10 == 0:
            power[:] = power[0, 0]
        differ, _ = cfar_compare(power, desc)
        cases += 1
        if differ:
            print(f"cfar trial {trial} FAIL: {len(differ)} cells differ")
            failures += 1
    print(f"cfar fixed against float: {cases} maps")

    # Small frame end to end
    mem = Memory()
    n, c, nc, ns, channels, rows = 64, 16, 12, 50, 3, 16
    desc = {"adc_addr": 0x10000, "n": n, "ns": ns, "chirp_stride": 256, "chan_stride": 256 * nc,
            "range_cube_addr": 0x40000, "c": c, "nc": nc, "doppler_cube_addr": 0x80000,
            "channels": channels, "r_bins": rows, "power_map_addr": 0x90000,
            "range_scale": 0x3FF, "doppler_scale": 0xFF, "det_list_addr": 0xA0000,
            "capacity": 4, "power_shift": 2, "range_pass": 1, "doppler_pass": 1,
            "write_doppler_cube": 1, "write_power_map": 1, "cfar": 1, "peak_test": 1,
            "min_range": 0, "max_range": rows - 1, "tag": 0x1234}
    samples = rng.integers(-2000, 2000, (channels * nc * 64 * 2,)).astype(np.int16)
    mem.write(0x10000, samples)
    mem.write_bytes(0x1000, encode_desc(desc))
    table = np.full(MAX_FFT, 0x8000)
    result = run_frame(mem, 0x1000, (0, 2**40 - 1), table, table, 512, 256)
    stored = mem.read(0x90000, rows * c, np.uint32).reshape(rows, c)
    ok = (result["status"] == STATUS_OK and result["phase"] == PHASE_DOPPLER
          and np.array_equal(stored, result["power_map"]) and result["detections"] > 4
          and result["overflow"]
          and decode_record(mem.read_bytes(0xA0000, 16)) == result["records"][0])
    failures += not ok
    print(f"frame: status {result['status']} detections {result['detections']} "
          f"{'ok' if ok else 'FAIL'}")

    print("TEST PASSED" if failures == 0 else f"TEST FAILED: {failures} failures")
    return failures


if __name__ == "__main__":
    sys.exit(1 if _self_test() else 0)
