"""Dump-level model of the loop engine."""
import math

NCH = 12
M32 = (1 << 32) - 1
# one code period of the transmit-epoch tick, 81,840, modulo 2^8
EPOCH_TX_LOW = 81840 % 256

# carrier loop modes
WIDE, NARROW, TRIAL, LOCKED = 0, 1, 2, 3
HALF_CYCLE = 1 << 19
SETTLE_LIMIT = 1 << 17
SETTLE_N = 8
# readings in a row beyond a quarter cycle that return a channel to the wide mode
OUTSIDE_LIMIT = 1 << 18
OUTSIDE_N = 8

ATAN = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
        652, 326, 163, 81, 41, 20, 10, 5)


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


# constant tables recomputed from their definitions
EXP = [305 + round_half_away(100 * (p - 16) * math.log10(2)) for p in range(47)]
MANT = [round_half_away(100 * math.log10(1 + (2 * m + 1) / 64)) for m in range(32)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def cordic(x0, y0):
    """Two-quadrant vectoring CORDIC: (angle in 2^-20 cycle, magnitude with gain)."""
    if x0 == 0 and y0 == 0:
        return 0, 0
    if x0 < 0:
        x0, y0 = -x0, -y0
    x, y, z = x0, y0, 0
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return z, x


def gain(register, error, boost=0):
    mantissa = register & 0xFFFF
    shift = (register >> 16) & 0x1F
    return (error * mantissa * (256 << boost)) >> shift


def floor_div(a, b):
    return a // b


class ChannelState:
    def __init__(self):
        self.clear()
        self.valid = 0
        self.gen = 0

    def clear(self):
        self.init_carr = 0
        self.init_code = 0
        self.a = 0
        self.f = 0
        self.rem = 0
        self.dfrac = 0
        self.ip_prev = 0
        self.qp_prev = 0
        self.prev_valid = 0
        self.li = 0
        self.lq = 0
        self.lcount = 0
        self.mode = WIDE
        self.ocount = 0
        self.ms = 0
        self.hist = [0] * 20
        self.hmax = 0
        self.hbin = 0
        self.bitsync = 0
        self.nav_i = 0
        self.nav_q = 0
        self.nav_on = 0
        self.si = 0
        self.sq = 0
        self.w = 0
        self.blk_ok = 0
        self.nblk = 0
        self.nb = 0
        self.wb = 0
        self.cn0 = 0
        self.tx_low = 0

    def copy(self):
        other = ChannelState.__new__(ChannelState)
        other.__dict__ = {k: (list(v) if isinstance(v, list) else v) for k, v in self.__dict__.items()}
        return other


class Config:
    def __init__(self, pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=0, fll_k2=0, dll_k=0, lock=0, cn0=0,
                 nav_raw=0):
        self.pll_k1 = pll_k1
        self.pll_k2 = pll_k2
        self.pll_k3 = pll_k3
        self.fll_k1 = fll_k1
        self.fll_k2 = fll_k2
        self.dll_k = dll_k
        self.lock = lock
        self.cn0 = cn0
        self.nav_raw = nav_raw


def cn0_from(nb, wb):
    num = nb - wb
    den = 20 * wb - nb
    if num <= 0:
        return 0
    if den <= 0:
        return 65535
    q = (num << 16) // den
    if q == 0:
        return 0
    p = q.bit_length() - 1
    if p >= 5:
        m = (q >> (p - 5)) & 31
    else:
        m = (q << (5 - p)) & 31
    return max(0, EXP[p] + MANT[m])


def retire(state):
    """A generation change of the channel (a start or an enable clear): the stored state is no
    longer valid, so the status outputs read 0 and the next dump seeds."""
    state.valid = 0


def step(state, dump, ch, cfg):
    """Process one dump on a channel state in place.

    dump: dict with ie, qe, ip, qp, il, ql (18-bit signed), tx, gen, first,
    init_carr, init_code. Returns (carr, code, lock_lost, record words or None).
    """
    if dump["first"] or not state.valid or state.gen != dump["gen"]:
        state.clear()
        state.valid = 1
        state.gen = dump["gen"]
        state.init_carr = dump["init_carr"]
        state.init_code = dump["init_code"]
        state.blk_ok = 1

    # a dump that does not follow the last one by one code period is a gap: it has no previous
    # prompt, the bit synchronization starts again and the C/N0 block in progress is dropped
    if state.prev_valid and ((dump["tx"] - state.tx_low) & 0xFF) != EPOCH_TX_LOW:
        state.prev_valid = 0
        state.ip_prev = 0
        state.qp_prev = 0
        state.hist = [0] * 20
        state.hmax = 0
        state.hbin = 0
        state.bitsync = 0
        state.nav_i = 0
        state.nav_q = 0
        state.nav_on = 0
        state.blk_ok = 0

    ie, qe, ip, qp, il, ql = (dump[k] for k in ("ie", "qe", "ip", "qp", "il", "ql"))
    mode = state.mode
    locked = mode == LOCKED
    bitsync = state.bitsync

    # discriminators
    ep, _ = cordic(16 * ip, 16 * qp)
    if state.prev_valid:
        cross = state.ip_prev * qp - state.qp_prev * ip
        dot = state.ip_prev * ip + state.qp_prev * qp
        shift = 0
        while not (-(1 << 21) <= (cross >> shift) <= (1 << 21) - 1 and
                   -(1 << 21) <= (dot >> shift) <= (1 << 21) - 1):
            shift += 1
        ef, _ = cordic(dot >> shift, cross >> shift)
        # the four-quadrant reading drives the FLL only while it is wide
        ef_four = ef
        if dot < 0:
            ef_four = ef - HALF_CYCLE if ef >= 0 else ef + HALF_CYCLE
        if mode == WIDE:
            ef = ef_four
    else:
        ef = 0
        ef_four = 0
    _, early = cordic(16 * ie, 16 * qe)
    _, late = cordic(16 * il, 16 * ql)
    if early + late == 0:
        d = 0
    else:
        difference = early - late
        magnitude = (abs(difference) << 16) // (early + late)
        d = magnitude if difference >= 0 else -magnitude

    # phase-lock detector
    alpha = cfg.lock & 0xF
    ratio = (cfg.lock >> 4) & 0xFF
    n_lock = (cfg.lock >> 12) & 0xFF
    n_loss = (cfg.lock >> 20) & 0xFF
    state.li = state.li + ((abs(ip) * 256 - state.li) >> alpha)
    state.lq = state.lq + ((abs(qp) * 256 - state.lq) >> alpha)
    passing = (state.li >> 8) * 16 > ratio * (state.lq >> 8)
    lock_lost = 0
    declared_lock = 0
    hand_off = 0
    if mode == NARROW:
        if not passing:
            state.lcount = 0
        elif state.lcount + 1 >= n_lock >> 2:
            state.mode = TRIAL
            state.lcount = 0
            hand_off = 1
        else:
            state.lcount += 1
    elif mode == TRIAL:
        # one failing dump ends the trial, and the FLL takes over again
        if not passing:
            state.mode = NARROW
            state.lcount = 0
        elif state.lcount + 1 >= n_lock:
            state.mode = LOCKED
            state.lcount = 0
            declared_lock = 1
        else:
            state.lcount += 1
    elif mode == LOCKED:
        if passing:
            state.lcount = 0
        elif state.lcount + 1 >= n_loss:
            state.mode = WIDE
            state.lcount = 0
            state.ocount = 0
            lock_lost = 1
        else:
            state.lcount += 1

    # settle count of the wide FLL
    settled = -SETTLE_LIMIT < ef_four < SETTLE_LIMIT
    if mode == WIDE and state.prev_valid:
        if not settled:
            state.lcount = 0
        elif state.lcount + 1 >= SETTLE_N:
            state.mode = NARROW
            state.lcount = 0
        else:
            state.lcount += 1
    # in the other modes a run of readings beyond a quarter cycle returns the channel to the wide mode,
    # because the narrow FLL and the PLL both hold the alias 500 Hz away
    elif mode != WIDE and state.mode != WIDE and state.prev_valid:
        if -OUTSIDE_LIMIT < ef_four < OUTSIDE_LIMIT:
            state.ocount = 0
        elif state.ocount + 1 >= OUTSIDE_N:
            state.mode = WIDE
            state.lcount = 0
            state.ocount = 0
            declared_lock = 0
            lock_lost = int(mode == LOCKED)
        else:
            state.ocount += 1
    to_wide = mode != WIDE and state.mode == WIDE

    # carrier filter
    pf1 = pf2 = pk1 = pk2 = pk3 = 0
    if mode in (WIDE, NARROW):
        pf1 = gain(cfg.fll_k1, ef)
        pf2 = gain(cfg.fll_k2, ef)
    if mode == NARROW:
        pf1 >>= 1
        pf2 >>= 1
    if mode in (NARROW, LOCKED):
        pk1 = gain(cfg.pll_k1, ep)
        pk2 = gain(cfg.pll_k2, ep)
        pk3 = gain(cfg.pll_k3, ep)
    if mode == TRIAL:
        # a second-order PLL of twice the natural frequency pulls in the hand-off without ringing
        pk1 = gain(cfg.pll_k1, ep, 1)
        pk2 = gain(cfg.pll_k2, ep, 2)
    # at the hand-off the rate integrator holds the FLL's pull-in transient, not a Doppler rate, and
    # the wide FLL would add it to f at every dump
    state.a = 0 if hand_off or to_wide else sat(state.a + pk3 + pf2, 48)
    state.f = sat(state.f + pk2 + pf1 + state.a, 48)
    v = sat(state.f + pk1, 48)
    cw = v >> 24

    # carrier aiding
    n = cw + state.rem
    q = floor_div(n, 1540)
    state.rem = n - 1540 * q

    # code filter
    t = gain(cfg.dll_k, d) + state.dfrac
    di = t >> 24
    state.dfrac = t - (di << 24)

    carr = (state.init_carr + cw) & M32
    code = (state.init_code + q + di) & M32

    # bit synchronization
    bs_n = (cfg.cn0 >> 8) & 0xFF
    declared = 0
    if locked and state.prev_valid and not bitsync:
        if ((ip >> 17) & 1) != ((state.ip_prev >> 17) & 1):
            ms = state.ms
            state.hist[ms] += 1
            if state.hist[ms] > state.hmax:
                state.hmax = state.hist[ms]
                state.hbin = ms
            if state.hmax >= bs_n:
                state.bitsync = 1
                declared = 1

    # navigation-bit sums
    record = None
    if bitsync:
        if state.ms == state.hbin:
            state.nav_i = ip
            state.nav_q = qp
            state.nav_on = 1
        elif state.nav_on:
            state.nav_i += ip
            state.nav_q += qp
        if state.ms == (state.hbin + 19) % 20 and state.nav_on and not (cfg.nav_raw >> ch) & 1:
            header = (1 << 28) | (ch << 24) | (dump["gen"] << 20) | (4 << 16) | ((dump["tx"] >> 32) & 0xFFFF)
            record = [header, dump["tx"] & M32, state.nav_i & M32, state.nav_q & M32]
    if (cfg.nav_raw >> ch) & 1:
        header = (2 << 28) | (ch << 24) | (dump["gen"] << 20) | (8 << 16) | ((dump["tx"] >> 32) & 0xFFFF)
        record = [header, dump["tx"] & M32] + [value & M32 for value in (ie, qe, ip, qp, il, ql)]

    # C/N0 estimator
    win = cfg.cn0 & 0x7
    i = ip >> 7
    qv = qp >> 7
    if ip < 0:
        i, qv = -i - 1, -qv - 1
    state.si += i
    state.sq += qv
    state.w += i * i + qv * qv
    block_end = (state.hbin + 19) % 20 if bitsync else 19
    if state.ms == block_end:
        if state.blk_ok:
            state.nb += (state.si * state.si + state.sq * state.sq) >> win
            state.wb += state.w >> win
            state.nblk += 1
        state.si = 0
        state.sq = 0
        state.w = 0
        state.blk_ok = 1
        # a smaller window written meanwhile ends the window at this block end
        if state.nblk >= (1 << win):
            state.cn0 = cn0_from(state.nb, state.wb)
            state.nb = 0
            state.wb = 0
            state.nblk = 0
    if declared or declared_lock:
        state.si = 0
        state.sq = 0
        state.w = 0
        state.blk_ok = 0
    if declared_lock:
        state.nb = 0
        state.wb = 0
        state.nblk = 0

    # end of the dump
    state.ip_prev = ip
    state.qp_prev = qp
    state.prev_valid = 1
    state.tx_low = dump["tx"] & 0xFF
    state.ms = (state.ms + 1) % 20
    return carr, code, lock_lost, record


def status(state):
    """ch_lock, ch_fll, ch_bitsync, ch_cn0 as registered after a commit."""
    if not state.valid:
        return 0, 0, 0, 0
    return int(state.mode == LOCKED), int(state.mode in (WIDE, NARROW)), state.bitsync, state.cn0
