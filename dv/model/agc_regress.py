XC_W = 18
NORM_W = 20
QUOTIENT_BITS = 12
STAGE_LIMIT = 1 << (QUOTIENT_BITS - 1)   # half a sample in 2^-12 sample
LATENCY = 17                             # close to frac_valid, cycles


def fit_terms(xc3):
    """P and Q of one report, xc3 = ((I, Q) at n-1, (I, Q) at n, (I, Q) at n+1)."""
    (i_m, q_m), (i_0, q_0), (i_p, q_p) = xc3
    y_minus = i_m * i_0 + q_m * q_0
    y_zero = i_0 * i_0 + q_0 * q_0
    y_plus = i_p * i_0 + q_p * q_0
    return y_plus - y_minus, 2 * y_zero - y_minus - y_plus


def filter_step(state, value, weight, first):
    """One loop-filter update, weight W in UQ0.8 (0 to 255)."""
    if first:
        return value
    return state + (((value - state) * (256 - weight)) >> 8)


def leading_one(value):
    return value.bit_length() - 1


def stage_value(p_bar, q_bar):
    """Fractional timing of one stage, signed, 2^-12 sample, within +-2048."""
    if q_bar <= 0:
        return 0
    magnitude = abs(p_bar)
    negative = p_bar < 0
    if magnitude >= q_bar:
        value = STAGE_LIMIT
    else:
        shift = leading_one(q_bar) - (NORM_W - 1)
        if shift >= 0:
            p, q = magnitude >> shift, q_bar >> shift
        else:
            p, q = magnitude << -shift, q_bar << -shift
        quotient = (p << QUOTIENT_BITS) // q
        value = (quotient + 1) >> 1
    return -value if negative else value


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def split_xc3(word):
    """{XA[n+1], XA[n], XA[n-1]} of 108 bits, each {Q, I} of 18 bits, to xc3."""
    parts = []
    for k in range(3):
        sample = (word >> (36 * k)) & ((1 << 36) - 1)
        parts.append((to_signed(sample, XC_W), to_signed(sample >> XC_W, XC_W)))
    return tuple(parts)


def join_xc3(xc3):
    word = 0
    for k, (i, q) in enumerate(xc3):
        word |= (((q & 0x3FFFF) << XC_W) | (i & 0x3FFFF)) << (36 * k)
    return word


class TimingRegress:
    """Filter states and results of every chain, updated report by report."""

    def __init__(self, num_chains, w1, w2):
        self.num_chains = num_chains
        self.w1 = w1
        self.w2 = w2
        self.clear()

    def clear(self):
        self.p_bar = [[0, 0] for _ in range(self.num_chains)]
        self.q_bar = [[0, 0] for _ in range(self.num_chains)]
        self.first = [[True, True] for _ in range(self.num_chains)]
        self.stage1 = [0] * self.num_chains
        self.frac = [0] * self.num_chains

    def report(self, stage, chain, xc3):
        p, q = fit_terms(xc3)
        first = self.first[chain][stage]
        self.p_bar[chain][stage] = filter_step(self.p_bar[chain][stage], p, self.w1, first)
        self.q_bar[chain][stage] = filter_step(self.q_bar[chain][stage], q, self.w2, first)
        self.first[chain][stage] = False

    def close(self, stage):
        for chain in range(self.num_chains):
            value = stage_value(self.p_bar[chain][stage], self.q_bar[chain][stage])
            if stage == 0:
                self.stage1[chain] = value
                self.frac[chain] = value
            else:
                self.frac[chain] = self.stage1[chain] + value
        return list(self.frac)
