"""ctypes binding of the reference model's shared library."""

import ctypes
import os

import numpy as np

DEFAULT_LIB = "build/model/liblm_model.so"

DIR_UL = 0
DIR_DL = 1
ALG_MMSE = 0
ALG_ZF = 1
ALG_RZF = 2


def tri_index(row, col):
    return row * 16 - ((row * (row - 1)) >> 1) + (col - row)


def _array(dtype, shape):
    return np.ctypeslib.ndpointer(dtype=dtype, shape=shape, flags="C_CONTIGUOUS")


def bits_to_f64(bits):
    """FP32 bit patterns to float64 values."""
    return np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float64)


def tri_to_matrix(tri, k):
    """Full Hermitian K x K matrix from 136 upper-triangle [re, im] bit patterns."""
    values = bits_to_f64(tri)
    out = np.zeros((k, k), dtype=complex)
    for row in range(k):
        for col in range(row, k):
            v = complex(values[tri_index(row, col), 0], values[tri_index(row, col), 1])
            out[row, col] = v
            out[col, row] = v.conjugate()
    return out


def random_h(rng, m, k, amplitude=20000):
    """Uniform random int16 H of M antennas by K layers, zero outside them."""
    h = np.zeros((64, 16, 2), dtype=np.int16)
    h[:m, :k, :] = rng.integers(-amplitude, amplitude + 1, size=(m, k, 2))
    return h


class Model:
    def __init__(self, path=None):
        path = path or os.environ.get("LM_MODEL_LIB", DEFAULT_LIB)
        if not os.path.isfile(path):
            raise FileNotFoundError(f"model library {path} is missing")
        lib = ctypes.CDLL(os.path.abspath(path))
        u32, c_int = ctypes.c_uint32, ctypes.c_int
        p_int = ctypes.POINTER(c_int)
        p_u32 = ctypes.POINTER(u32)

        lib.lm_fma.argtypes = [u32, u32, u32]
        lib.lm_fma.restype = u32
        for name in ("lm_recip", "lm_rsqrt"):
            getattr(lib, name).argtypes = [u32]
            getattr(lib, name).restype = u32

        h_t = _array(np.int16, (64, 16, 2))
        tri_t = _array(np.uint32, (136, 2))
        op_t = _array(np.int16, (16, 16, 2))
        lib.lm_model_gram.argtypes = [h_t, c_int, c_int, c_int, u32, u32, c_int, tri_t, p_int, p_u32]
        lib.lm_model_gram.restype = None
        lib.lm_model_chol.argtypes = [tri_t, c_int, u32, c_int, tri_t, p_int, p_int]
        lib.lm_model_chol.restype = None
        lib.lm_model_live_mask.argtypes = [c_int, u32, c_int, c_int]
        lib.lm_model_live_mask.restype = u32
        lib.lm_model_post.argtypes = [
            tri_t, c_int, c_int, c_int, c_int, c_int, u32, op_t, op_t, _array(np.int32, (16,)),
        ]
        lib.lm_model_post.restype = None
        acc_t = _array(np.int64, (2, 16, 32, 2))
        rows_t = _array(np.int16, (16, 64, 2))
        i32_16 = _array(np.int32, (16,))
        u32_16 = _array(np.uint32, (16,))
        wide_t = _array(np.uint64, (16, 2))
        store_t = [_array(np.int16, (32, 32, 2)), _array(np.uint8, (64,)), _array(np.int8, (16,))]
        lib.lm_model_block_acc.argtypes = [op_t, op_t, h_t, c_int, c_int, c_int, acc_t]
        lib.lm_model_block_acc.restype = None
        lib.lm_model_rows.argtypes = [acc_t, c_int, c_int, u32, rows_t, i32_16]
        lib.lm_model_rows.restype = None
        lib.lm_model_sums.argtypes = [
            rows_t, h_t, c_int, c_int, c_int, u32, _array(np.int64, (16,)), wide_t, wide_t,
            _array(np.uint64, (16,)),
        ]
        lib.lm_model_sums.restype = None
        lib.lm_model_factors.argtypes = [
            _array(np.int64, (16,)), wide_t, wide_t, _array(np.uint64, (16,)), c_int, c_int, u32, u32,
            i32_16, i32_16, c_int, u32_16, u32_16, p_u32, p_u32,
        ]
        lib.lm_model_factors.restype = None
        gain_t = _array(np.uint16, (16,))
        lib.lm_model_store.argtypes = [rows_t, u32_16, c_int, c_int, c_int] + store_t + [gain_t]
        lib.lm_model_store.restype = None
        lib.lm_model_column_bits.argtypes = [acc_t, c_int, c_int, u32, i32_16]
        lib.lm_model_column_bits.restype = None
        lib.lm_model_spread.argtypes = [tri_t, h_t, c_int, c_int, c_int, u32, u32_16]
        lib.lm_model_spread.restype = None
        lib.lm_model_column_tests.argtypes = [i32_16, u32_16, tri_t, c_int, u32, u32, u32_16, u32_16, p_u32]
        lib.lm_model_column_tests.restype = None
        lib.lm_model_build.argtypes = [
            tri_t, op_t, op_t, h_t, c_int, c_int, c_int, i32_16, c_int, u32, u32,
        ] + store_t + [u32_16, p_u32, p_u32, gain_t]
        lib.lm_model_build.restype = None
        lib.lm_model_filter_ul.argtypes = [
            _array(np.int16, (32, 32, 2)), _array(np.int32, (32,)), c_int, _array(np.int16, (64, 2)),
            _array(np.int64, (16, 2)), _array(np.int32, (16,)),
        ]
        lib.lm_model_filter_ul.restype = None
        lib.lm_model_egress.argtypes = [ctypes.c_int64, c_int, c_int, p_int]
        lib.lm_model_egress.restype = ctypes.c_int16
        self.lib = lib

    # FP32 primitives
    def fma(self, a, b, c):
        return self.lib.lm_fma(a, b, c)

    def recip(self, x):
        return self.lib.lm_recip(x)

    def rsqrt(self, x):
        return self.lib.lm_rsqrt(x)

    # Weight path
    def gram(self, h, m, k, alg, noise_var, reg_term, poison=0):
        a = np.zeros((136, 2), dtype=np.uint32)
        s = ctypes.c_int()
        dead = ctypes.c_uint32()
        self.lib.lm_model_gram(np.ascontiguousarray(h, dtype=np.int16), m, k, alg, noise_var, reg_term,
                               poison, a, ctypes.byref(s), ctypes.byref(dead))
        return a, s.value, dead.value

    def chol(self, a, k, dead_mask, poison=0):
        ginv = np.zeros((136, 2), dtype=np.uint32)
        retries = ctypes.c_int()
        failed = ctypes.c_int()
        self.lib.lm_model_chol(a, k, dead_mask, poison, ginv, ctypes.byref(retries), ctypes.byref(failed))
        return ginv, retries.value, failed.value

    def live_mask(self, k, dead_mask, failed=0, poison=0):
        return self.lib.lm_model_live_mask(k, dead_mask, failed, poison)

    def post(self, ginv, k, direction, s, failed, poison, dead_mask):
        hi = np.zeros((16, 16, 2), dtype=np.int16)
        lo = np.zeros((16, 16, 2), dtype=np.int16)
        e = np.zeros(16, dtype=np.int32)
        self.lib.lm_model_post(ginv, k, direction, s, failed, poison, dead_mask, hi, lo, e)
        return hi, lo, e

    def build(self, hi, lo, h, m, k, direction, e, s, noise_var, live_mask, ginv=None):
        """Store words, shifts, base exponents, record values, weak mask, the downlink layers found
        dead by their zero column power and the uplink gains, of one block. The downlink needs the
        block's G^-1 for its column tests."""
        if ginv is None:
            if direction == DIR_DL:
                raise ValueError("a downlink build needs the block's G^-1")
            ginv = np.zeros((136, 2), dtype=np.uint32)
        words = np.zeros((32, 32, 2), dtype=np.int16)
        shift = np.zeros(64, dtype=np.uint8)
        base_exp = np.zeros(16, dtype=np.int8)
        value = np.zeros(16, dtype=np.uint32)
        gain = np.zeros(16, dtype=np.uint16)
        weak = ctypes.c_uint32()
        dead = ctypes.c_uint32()
        self.lib.lm_model_build(np.ascontiguousarray(ginv, dtype=np.uint32), hi, lo,
                                np.ascontiguousarray(h, dtype=np.int16), m, k, direction,
                                np.ascontiguousarray(e, dtype=np.int32), s, noise_var, live_mask, words, shift,
                                base_exp, value, ctypes.byref(weak), ctypes.byref(dead), gain)
        return words, shift, base_exp, value, weak.value, dead.value, gain

    def block_acc(self, hi, lo, h, m, k, direction):
        acc = np.zeros((2, 16, 32, 2), dtype=np.int64)
        self.lib.lm_model_block_acc(hi, lo, np.ascontiguousarray(h, dtype=np.int16), m, k, direction, acc)
        return acc

    def rows(self, acc, m, k, live_mask):
        t = np.zeros((16, 64, 2), dtype=np.int16)
        z = np.zeros(16, dtype=np.int32)
        self.lib.lm_model_rows(np.ascontiguousarray(acc, dtype=np.int64), m, k, live_mask, t, z)
        return t, z

    def sums(self, t, h, m, k, direction, live_mask):
        """A_k, S_k, I_k and N_k (uplink) or Pw_k (downlink) as Python integers."""
        diag = np.zeros(16, dtype=np.int64)
        signal = np.zeros((16, 2), dtype=np.uint64)
        interference = np.zeros((16, 2), dtype=np.uint64)
        power = np.zeros(16, dtype=np.uint64)
        self.lib.lm_model_sums(np.ascontiguousarray(t, dtype=np.int16), np.ascontiguousarray(h, dtype=np.int16),
                               m, k, direction, live_mask, diag, signal, interference, power)
        return diag, signal, interference, power

    def factors(self, sums, k, direction, noise_var, live_mask, z, e, s):
        diag, signal, interference, power = sums
        factor = np.zeros(16, dtype=np.uint32)
        value = np.zeros(16, dtype=np.uint32)
        weak = ctypes.c_uint32()
        dead = ctypes.c_uint32()
        self.lib.lm_model_factors(diag, signal, interference, power, k, direction, noise_var, live_mask,
                                  np.ascontiguousarray(z, dtype=np.int32), np.ascontiguousarray(e, dtype=np.int32),
                                  s, factor, value, ctypes.byref(weak), ctypes.byref(dead))
        return factor, value, weak.value, dead.value

    def column_bits(self, acc, m, k, live_mask):
        """b_k, the significant bits of each live layer's largest raw accumulator component."""
        bits = np.zeros(16, dtype=np.int32)
        self.lib.lm_model_column_bits(np.ascontiguousarray(acc, dtype=np.int64), m, k, live_mask, bits)
        return bits

    def spread(self, ginv, h, m, k, s, live_mask):
        """S_k of each live downlink column as an FP32 bit pattern."""
        spread = np.zeros(16, dtype=np.uint32)
        self.lib.lm_model_spread(np.ascontiguousarray(ginv, dtype=np.uint32), np.ascontiguousarray(h, dtype=np.int16),
                                 m, k, s, live_mask, spread)
        return spread

    def column_tests(self, bits, spread, ginv, k, live_mask, dead_mask, factor, value):
        """Downlink column tests: the weak mask they set, and the factors and values with the
        excluded layers cleared."""
        factor = np.array(factor, dtype=np.uint32)
        value = np.array(value, dtype=np.uint32)
        weak = ctypes.c_uint32()
        self.lib.lm_model_column_tests(np.ascontiguousarray(bits, dtype=np.int32),
                                       np.ascontiguousarray(spread, dtype=np.uint32),
                                       np.ascontiguousarray(ginv, dtype=np.uint32), k, live_mask, dead_mask, factor,
                                       value, ctypes.byref(weak))
        return weak.value, factor, value

    def store(self, t, factor, m, k, direction):
        words = np.zeros((32, 32, 2), dtype=np.int16)
        shift = np.zeros(64, dtype=np.uint8)
        base_exp = np.zeros(16, dtype=np.int8)
        gain = np.zeros(16, dtype=np.uint16)
        self.lib.lm_model_store(np.ascontiguousarray(t, dtype=np.int16), np.ascontiguousarray(factor, dtype=np.uint32),
                                m, k, direction, words, shift, base_exp, gain)
        return words, shift, base_exp, gain

    def block(self, h, m, k, direction, alg, noise_var, reg_term, poison=0):
        """The whole weight path of one block, as a dict. dead is the record's dead mask, live the
        layers that went into the build."""
        a, s, dead = self.gram(h, m, k, alg, noise_var, reg_term, poison)
        ginv, retries, failed = self.chol(a, k, dead, poison)
        hi, lo, e = self.post(ginv, k, direction, s, failed, poison, dead)
        live = self.live_mask(k, dead, failed, poison)
        words, shift, base_exp, value, weak, unpowered, gain = self.build(hi, lo, h, m, k, direction, e, s,
                                                                          noise_var, live, ginv)
        return dict(a=a, s=s, dead=dead | unpowered, ginv=ginv, retries=retries, failed=failed, hi=hi, lo=lo, e=e,
                    live=live, words=words, shift=shift, base_exp=base_exp, value=value, weak=weak, gain=gain)

    # Stream path
    def filter_ul(self, words, f_exp, m, x):
        y = np.zeros((16, 2), dtype=np.int64)
        f_r = np.zeros(16, dtype=np.int32)
        self.lib.lm_model_filter_ul(words, np.ascontiguousarray(f_exp, dtype=np.int32), m,
                                    np.ascontiguousarray(x, dtype=np.int16), y, f_r)
        return y, f_r

    def egress(self, y, f_r, out_shift):
        """Egress of one component. On the uplink y is the filter sum times the layer's gain."""
        saturated = ctypes.c_int()
        out = self.lib.lm_model_egress(int(y), int(f_r), int(out_shift), ctypes.byref(saturated))
        return out, saturated.value


def rhu(value, shift):
    """RHU of the numerics chapter on a Python integer, with the shift clamped to 63."""
    if shift <= 0:
        return value
    shift = min(shift, 63)
    return (value + (1 << (shift - 1))) >> shift


def uplink_gain(mantissa, exponent):
    """g_k and x'_k of a factor significand m_k and exponent x_k, (0, 0) for a layer without one."""
    if mantissa == 0:
        return 0, 0
    gain = rhu(mantissa, 8)
    if gain == 1 << 16:
        return 1 << 15, exponent + 1
    return gain, exponent


def egress_recipe(u, d):
    """Output of one component u at d = F_r - out_shift, and whether it saturated."""
    v = rhu(u, d) if d > 0 else u << -d
    out = max(-32768, min(32767, v))
    return out, out != v


def uplink_exponents(shift, base_exp):
    """Word exponent F = base_exp[k] - shift[2k + h] of the 32 uplink words."""
    return np.array([int(base_exp[w // 2]) - int(shift[w]) for w in range(32)], dtype=np.int32)


def weights_ul(words, shift, base_exp, gain, m, k):
    """Uplink weights W[k][a] = word g_k 2^-F in true units, from the store words, exponents and gains."""
    f_exp = uplink_exponents(shift, base_exp)
    w = np.zeros((k, m), dtype=complex)
    for layer in range(k):
        for ant in range(m):
            word = 2 * layer + ant // 32
            lane = ant % 32
            value = complex(int(words[word, lane, 0]), int(words[word, lane, 1]))
            w[layer, ant] = value * int(gain[layer]) * 2.0 ** (-int(f_exp[word]))
    return w


def weights_dl(words, shift, base_exp, m, k):
    """Downlink precoder P[a][k] in true units, from the store words and their exponents."""
    p = np.zeros((m, k), dtype=complex)
    for ant in range(m):
        f = int(base_exp[0]) - int(shift[ant])
        for layer in range(k):
            lane = 16 * (ant % 2) + layer
            p[ant, layer] = complex(int(words[ant // 2, lane, 0]), int(words[ant // 2, lane, 1])) * 2.0**-f
    return p


def wide_int(words):
    """A [low, high] pair of uint64 as one Python integer."""
    return int(words[0]) | (int(words[1]) << 64)


def finish(tally, name, shown=None):
    """End of a script test: its errors, then the count or the pass line, and the exit status."""
    errors = getattr(tally, "errors", tally)
    for error in errors[:shown]:
        print(f"FAIL: {error}")
    if errors:
        print(f"{len(errors)} checks failed")
        return 1
    print(f"TEST PASSED {name}")
    return 0
