import numpy as np

from .fixed import mask, signed

M32 = mask(32)
M48 = mask(48)
M64 = mask(64)

TAPS = 128
HALF_CHIPS = 2046
MS_SAMPLES = 2046
DECIM = 8
CHIPS = 1023
BIN_STEP = 131200
CODE_RECIP = 2788940
CODE_NOMINAL = 0x10000000
HO_LEAD = 1024
TICKS_PER_SAMPLE = 5
TICKS_PER_CHIP = 80
HOLD_SHIFT = 6
MAX_CHANNEL = 11

# engine clock counts past the passes: last capture sample to the peak decision (two more with
# fewer than 16 groups) and to the dwell decision
CLOCKS_PER_SAMPLE = 5
PEAK_DECISION_CLOCKS = 148
SHORT_SEARCH_CLOCKS = 2
DWELL_PASSES = 3
DWELL_DECISION_CLOCKS = 172
# a spacing known not to be five clocks, its exact value unknown
OFF_CADENCE = -1

COS = np.array([6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1, 1, 3, 5, 6], dtype=np.int64)
SIN = np.array([1, 3, 5, 6, 6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1], dtype=np.int64)


class Sizes:
    def __init__(self, groups=16, bins=21, ms=4):
        if not (1 <= groups <= 16 and 1 <= bins <= 21 and bins % 2 == 1 and 1 <= ms <= 4):
            raise ValueError("acquisition sizes out of range")
        self.groups = groups
        self.bins = bins
        self.ms = ms
        self.phases = HALF_CHIPS if groups == 16 else TAPS * groups
        self.samples = MS_SAMPLES * ms
        self.words = (self.samples + 7) // 8
        self.cells = self.phases * bins


def pass_clocks(sizes):
    return TAPS + sizes.samples


def peak_decision_clocks(sizes):
    """Clocks from the last sample of a main capture to its peak decision."""
    short = SHORT_SEARCH_CLOCKS if sizes.groups < 16 else 0
    return sizes.groups * sizes.bins * pass_clocks(sizes) + PEAK_DECISION_CLOCKS + short


def dwell_decision_clocks(sizes):
    """Clocks from the last sample of a dwell capture to the dwell decision."""
    return DWELL_PASSES * pass_clocks(sizes) + DWELL_DECISION_CLOCKS


def nominal_offsets(sizes):
    """Samples from the first sample of a main capture to the first of its dwell capture, and
    from there to the handover sample, when every sample comes five clocks after the one before."""
    length = DECIM * sizes.samples
    dwell = length + (peak_decision_clocks(sizes) + 1) // CLOCKS_PER_SAMPLE
    handover = length + dwell_decision_clocks(sizes) // CLOCKS_PER_SAMPLE
    return dwell, handover


class Stream:
    """The clock of every sample sent and its spacing from the sample before, where known.

    A clock is None where it is not known. A spacing is None where it is not known and
    OFF_CADENCE where it is known not to be five clocks.
    """

    def __init__(self):
        self.clocks = []
        self.spacings = []

    def add(self, clock, spacing):
        self.clocks.append(clock)
        self.spacings.append(spacing)

    def clock(self, index):
        return self.clocks[index] if index < len(self.clocks) else None

    def slipped(self, first, last, decision):
        """Whether a sample after sample first is off cadence, up to sample last and every later
        sample whose clock is at or before the decision clock (none when decision is None)."""
        for index in range(first + 1, len(self.clocks)):
            if index > last:
                clock = self.clocks[index]
                if decision is None:
                    break
                if clock is None:
                    raise ValueError(f"sample {index}: clock unknown at a decision")
                if clock > decision:
                    break
            spacing = self.spacings[index]
            if spacing is None:
                raise ValueError(f"sample {index}: spacing unknown in an attempt")
            if spacing != CLOCKS_PER_SAMPLE:
                return True
        return False


# front end

def sample_values(codes):
    codes = np.asarray(codes, dtype=np.int64)
    magnitude = np.where(codes & 1, 3, 1)
    return np.where(codes & 2, -magnitude, magnitude)


def quantize(x, shift):
    if shift > 0:
        x = (x + (1 << (shift - 1))) >> shift
    return np.clip(x, -7, 7)


def front_end(codes, if_word, shift):
    """Captured samples (I, Q) of 8 S live samples, the NCO at phase 0 on the first."""
    s = sample_values(codes)
    index = np.arange(len(s), dtype=np.int64)
    phase = (index * int(if_word)) & M32
    p = phase >> 28
    i_rot = s * COS[p]
    q_rot = -s * SIN[p]
    x = i_rot.reshape(-1, DECIM).sum(axis=1)
    y = q_rot.reshape(-1, DECIM).sum(axis=1)
    return quantize(x, shift), quantize(y, shift)


def capture_words(i_smp, q_smp):
    count = len(i_smp)
    words = []
    for word in range((count + 7) // 8):
        value = 0
        for byte in range(8):
            n = 8 * word + byte
            if n < count:
                value |= ((int(i_smp[n]) & 0xF) | ((int(q_smp[n]) & 0xF) << 4)) << (8 * byte)
        words.append(value)
    return words


# code

def code_chips(words):
    chips = np.zeros(CHIPS, dtype=np.int64)
    for chip in range(CHIPS):
        chips[chip] = (words[chip // 32] >> (chip % 32)) & 1
    return chips


def replica(chips):
    half = np.arange(HALF_CHIPS)
    return 1 - 2 * chips[(half // 2) % CHIPS]


# search

def bin_doppler(cfg_dopp, bin_index, bins):
    return signed(cfg_dopp + (bin_index - (bins - 1) // 2) * BIN_STEP, 32)


def wipe_word(doppler):
    return (8 * doppler) & M32


def wipe(i_smp, q_smp, word):
    n = np.arange(len(i_smp), dtype=np.int64)
    p = ((n * int(word)) & M32) >> 28
    return i_smp * COS[p] + q_smp * SIN[p], q_smp * COS[p] - i_smp * SIN[p]


def tap_matrix(rep, k0):
    j = np.arange(TAPS)[:, None]
    t = np.arange(MS_SAMPLES)[None, :]
    return rep[(k0 + j + t) % HALF_CHIPS]


def correlate(i_wiped, q_wiped, rep, k0, ms):
    taps = tap_matrix(rep, k0)
    a = i_wiped.reshape(ms, MS_SAMPLES) @ taps.T
    b = q_wiped.reshape(ms, MS_SAMPLES) @ taps.T
    return a, b


def hold(value):
    return (value + (1 << (HOLD_SHIFT - 1))) >> HOLD_SHIFT


def cells(a, b):
    ha = hold(a)
    hb = hold(b)
    return (ha * ha + hb * hb).sum(axis=0)


class Pass:
    def __init__(self, k0, tag, doppler, first, last, main, capture, rep, ms):
        self.k0 = k0
        self.tag = tag
        self.doppler = doppler
        self.word = wipe_word(doppler)
        self.first = first
        self.last = last
        self.main = main
        i_wiped, q_wiped = wipe(capture[0], capture[1], self.word)
        self.a, self.b = correlate(i_wiped, q_wiped, rep, k0, ms)
        self.cells = cells(self.a, self.b)

    def dumps(self):
        out = []
        for m in range(self.a.shape[0]):
            out.append(dict(k0=self.k0, tag=self.tag, first=int(self.first), last=int(self.last),
                            main=int(self.main), ms_first=int(m == 0),
                            ms_last=int(m == self.a.shape[0] - 1),
                            a=[int(v) for v in self.a[m]], b=[int(v) for v in self.b[m]]))
        return out


def bin_maxima(passes):
    """Entries of the bin-maximum bank after the last pass of a group, in correlator order."""
    value = passes[0].cells.copy()
    tag = np.full(TAPS, passes[0].tag, dtype=np.int64)
    for item in passes[1:]:
        larger = item.cells > value
        value = np.where(larger, item.cells, value)
        tag = np.where(larger, item.tag, tag)
    k0 = passes[0].k0
    main = int(passes[0].main)
    return [dict(tap=j, phase=k0 + j, value=int(value[j]), tag=int(tag[j]), main=main,
                 end=int(j == TAPS - 1)) for j in range(TAPS)]


def peak_search(values, tags):
    count = len(values)
    peak = 0
    for k in range(1, count):
        if values[k] > values[peak]:
            peak = k
    second = 0
    for k in range(count):
        distance = abs(k - peak)
        if min(distance, count - distance) > 2 and values[k] > second:
            second = values[k]
    return dict(value=int(values[peak]), phase=peak, bin=int(tags[peak]), second=int(second))


# phase propagation

def code_doppler(doppler):
    return (signed(doppler, 32) * CODE_RECIP + (1 << 31)) >> 32


def code_rate(doppler):
    return (CODE_NOMINAL + code_doppler(doppler)) & M32


def propagate(k, count, doppler):
    return (k * (1 << 31) + (count & M32) * code_rate(doppler)) & M64


def chip_of(ph):
    return (ph >> 32) % CHIPS, ph & M32


def nearest_half(ph):
    rounded = (ph + (1 << 30)) & M64
    return 2 * ((rounded >> 32) % CHIPS) + ((rounded >> 31) & 1)


class Config:
    FIELDS = ("ch", "scale", "attempts", "handover", "if_word", "dopp", "ratio", "dwell")

    def __init__(self, ch=0, scale=3, attempts=4, handover=1, if_word=0x40000000, dopp=0,
                 ratio=0x0180, dwell=0x0300):
        self.ch = ch
        self.scale = scale
        self.attempts = attempts
        self.handover = handover
        self.if_word = if_word & M32
        self.dopp = dopp & M32
        self.ratio = ratio
        self.dwell = dwell

    def copy(self):
        return Config(**{name: getattr(self, name) for name in self.FIELDS})


class Search:
    """One accepted search, step by step as its captures become known.

    The generator places the captures: main(start, codes, aids) for the main
    capture of a new attempt, then dwell(...) if the peak test passed, then
    handover(...) if the dwell passed and the handover is enabled. Given the
    Stream of sample clocks, each decision also fails when a sample after the
    first of the main capture, up to the decision clock or the handover sample,
    came other than five clocks after the one before.
    """

    def __init__(self, sizes, cfg, code_words):
        self.sizes = sizes
        self.cfg = cfg.copy()
        self.rep = replica(code_chips(code_words))
        self.attempt_limit = cfg.attempts if cfg.attempts else 1
        self.attempts = 0
        self.captures = []
        self.passes = []
        self.maxima = []
        self.peaks = []
        self.handovers = []
        self.result = dict(peak=0, second=0, peak_phase=0, peak_bin=0, noise=0, dwell_peak=0,
                           dwell_phase=0, dwell_bin=0, capt_tick=0)
        self.detected = 0
        self.ended_at_handover = False
        self.decision = None
        # kind, outcome of the test itself, and whether the attempt had slipped
        self.decisions = []
        self.touched = False
        self.next = "main"
        self.done = False

    def _capture(self, start, codes, tick, aids):
        i_smp, q_smp = front_end(codes, self.cfg.if_word, self.cfg.scale)
        words = capture_words(i_smp, q_smp)
        record = dict(start=start, tick=tick & M48, carr_aid=aids[0] & M32, code_aid=aids[1] & M32,
                      words=words, smp=(i_smp, q_smp), attempt=self.attempts)
        self.captures.append(record)
        self.result["capt_tick"] = tick & M48
        return record

    def _decision(self, stream, last, clocks):
        """Clock of a decision after capture sample last, and whether the attempt has slipped by
        then. Without a stream every sample is taken to come at the nominal cadence."""
        if stream is None:
            return None, False
        clock = stream.clock(last)
        decision = None if clock is None else clock + clocks
        return decision, stream.slipped(self.main_capture["start"], last, decision)

    def main(self, start, codes, tick, aids, stream=None):
        """stream: the sample clocks (Stream), placed at least up to the decision."""
        assert self.next == "main"
        self.attempts += 1
        self.result.update(peak=0, second=0, peak_phase=0, peak_bin=0, noise=0, dwell_peak=0,
                           dwell_phase=0, dwell_bin=0)
        capture = self._capture(start, codes, tick, aids)
        self.main_capture = capture
        sizes = self.sizes
        values = []
        tags = []
        noise = 0
        for group in range(sizes.groups):
            k0 = TAPS * group
            passes = []
            for b in range(sizes.bins):
                doppler = bin_doppler(self.cfg.dopp, b, sizes.bins)
                item = Pass(k0, b, doppler, b == 0, b == sizes.bins - 1, True, capture["smp"], self.rep,
                            sizes.ms)
                passes.append(item)
                self.passes.append(item)
                for j in range(TAPS):
                    if k0 + j < sizes.phases:
                        noise += int(item.cells[j])
            entries = bin_maxima(passes)
            self.maxima.extend(entries)
            for entry in entries:
                if entry["phase"] < sizes.phases:
                    values.append(entry["value"])
                    tags.append(entry["tag"])
        noise &= mask(48)
        peak = peak_search(values, tags)
        peak["noise"] = noise
        self.peaks.append(peak)
        self.last_peak = peak
        self.noise = noise
        self.result.update(peak=peak["value"], second=peak["second"], peak_phase=peak["phase"],
                           peak_bin=peak["bin"], noise=noise)
        self.decision, slipped = self._decision(stream, start + DECIM * sizes.samples - 1,
                                                peak_decision_clocks(sizes))
        test = peak["value"] * 256 >= self.cfg.ratio * peak["second"]
        passed = test and not slipped
        peak["passed"] = passed
        self.decisions.append(("peak", test, slipped))
        if passed:
            self.next = "dwell"
        else:
            self._fail()
        return passed

    def _fail(self):
        if self.attempts >= self.attempt_limit:
            self.next = None
            self.done = True
        else:
            self.next = "main"

    def dwell(self, start, codes, tick, aids, stream=None):
        assert self.next == "dwell"
        sizes = self.sizes
        capture = self._capture(start, codes, tick, aids)
        self.dwell_capture = capture
        peak = self.last_peak
        count = (start - self.main_capture["start"]) & M32
        centre_doppler = bin_doppler(self.cfg.dopp, peak["bin"], sizes.bins)
        ph = propagate(peak["phase"], count, centre_doppler)
        centre = nearest_half(ph)
        k0 = (centre - 64) % HALF_CHIPS
        self.dwell_centre = dict(count=count, ph=ph, centre=centre, k0=k0)
        passes = []
        for tag in range(3):
            b = peak["bin"] - 1 + tag
            doppler = bin_doppler(self.cfg.dopp, b, sizes.bins)
            item = Pass(k0, tag, doppler, tag == 0, tag == 2, False, capture["smp"], self.rep, sizes.ms)
            passes.append(item)
            self.passes.append(item)
        entries = bin_maxima(passes)
        self.maxima.extend(entries)
        best = None
        for j in (63, 64, 65):
            if best is None or entries[j]["value"] > entries[best]["value"]:
                best = j
        value = entries[best]["value"]
        phase = (k0 + best) % HALF_CHIPS
        dwell_bin = peak["bin"] - 1 + entries[best]["tag"]
        self.result.update(dwell_peak=value, dwell_phase=phase, dwell_bin=dwell_bin)
        self.dwell_doppler = bin_doppler(self.cfg.dopp, dwell_bin, sizes.bins)
        self.decision, slipped = self._decision(stream, start + DECIM * sizes.samples - 1,
                                                dwell_decision_clocks(sizes))
        test = value * sizes.cells * 256 > self.cfg.dwell * self.noise
        passed = test and not slipped
        self.decisions.append(("dwell", test, slipped))
        if passed:
            self.detected = 1
            if self.cfg.handover:
                self.next = "handover"
            else:
                self.next = None
                self.done = True
        else:
            self._fail()
        return passed

    def handover(self, index, tick, steps=0, stream=None):
        """steps: the sum of the time steps from the handover sample to the clock before the
        record, which move the start tick but not the transmit-epoch tick. A handover sample of
        a slipped attempt fails the attempt instead, and None is returned."""
        assert self.next == "handover"
        slipped = stream is not None and stream.slipped(self.main_capture["start"], index, None)
        self.decisions.append(("handover", True, slipped))
        if slipped:
            self.detected = 0
            self._fail()
            self.ended_at_handover = self.done
            return None
        capture = self.dwell_capture
        count_h = (index - capture["start"]) & M32
        count = (count_h + HO_LEAD) & M32
        doppler = self.dwell_doppler
        ph = propagate(self.result["dwell_phase"], count, doppler)
        chip, frac = chip_of(ph)
        start_tick = (tick + TICKS_PER_SAMPLE * HO_LEAD) & M48
        record = dict(ch=self.cfg.ch,
                      carr=(self.cfg.if_word + doppler - capture["carr_aid"]) & M32,
                      code=(CODE_NOMINAL + code_doppler(doppler) - capture["code_aid"]) & M32,
                      chip=chip, frac=frac, tick=(start_tick + steps) & M48,
                      tx_tick=(start_tick - TICKS_PER_CHIP * chip) & M48,
                      ph=ph, count=count, dropped=int(self.touched))
        self.handovers.append(record)
        self.next = None
        self.done = True
        return record

    def status(self):
        issued = [record for record in self.handovers if not record["dropped"]]
        return dict(detected=self.detected, handover=int(bool(issued)),
                    ho_drop=int(len(issued) < len(self.handovers)), attempts=self.attempts,
                    ho_failed=int(self.ended_at_handover))
