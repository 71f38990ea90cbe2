import random
from dataclasses import dataclass

RW = "RW"
RO = "RO"
WO = "WO"
W1C = "W1C"
SH = "SH"

ID_VALUE = 0x4D57_0100
IRQ_BITS = 17
IRQ_CADENCE = 0
NCH = 12
CHANNEL_BASE = 0x1000
CHANNEL_STRIDE = 0x100
CODE_BASE = 0x4000
CODE_WORDS = 384
CODE_LAST_WORD_MASK = 0x7FFF_FFFF
PERIOD_MIN = 10
PERIOD_MAX = 1000
ACTIVE_PERIOD_RESET = 1000
ACQ_BASE = 0x0500
ACQ_LAST = 0x05FC
ACQ_CMD_START = 0x1
ACQ_CMD_ABORT = 0x2
ACQ_CFG_CH_MASK = 0xF
ACQ_STATUS_REFUSED = 5
ADDRESS_SPACE = 0x1_0000
# loop gains: 16-bit mantissa and 5-bit shift
GAIN_MASK = 0x1F_FFFF
STEER_NORMAL = 0
STEER_MEASURE = 2


@dataclass
class Register:
    name: str
    address: int
    access: str
    reset: int
    mask: int
    # a value the hardware may change on its own; reads are not compared
    volatile: bool = False
    # read-only low word: the high word it captures, and any other register
    high: int = None
    captures: list = None


def _global_registers():
    table = [
        ("ID", 0x0000, RO, ID_VALUE, 0xFFFF_FFFF),
        ("CTRL", 0x0004, RW, 0, 0x1),
        ("STATUS", 0x0008, RO, 0, 0x3_FF3F),
        ("IRQ_STATUS", 0x000C, W1C, 0, (1 << IRQ_BITS) - 1),
        ("IRQ_ENABLE", 0x0010, RW, 0, (1 << IRQ_BITS) - 1),
        ("TICK_LO", 0x0018, RO, 0, 0xFFFF_FFFF),
        ("TICK_HI", 0x001C, RO, 0, 0xFFFF),
        ("PERIOD", 0x0100, SH, 1000, 0x3FF),
        ("CABLE_PS", 0x0104, SH, 0, 0xFFFF_FFFF),
        ("USER_PS", 0x0108, SH, 0, 0xFFFF_FFFF),
        ("WIDTH", 0x010C, SH, 8184, 0xFF_FFFF),
        ("STEP", 0x0110, SH, 0, 0xFFFF_FFFF),
        ("STEP_CTRL", 0x0114, SH, 0, 0x1),
        ("START_LO", 0x0118, RW, 0, 0xFFFF_FFFF),
        ("START_HI", 0x011C, RW, 0, 0xFFFF),
        ("CORR_PS", 0x0120, RO, 0, 0xFFFF_FFFF),
        ("EDGE_LO", 0x0124, RO, 0, 0xFFFF_FFFF),
        ("EDGE_HI", 0x0128, RO, 0, 0xFFFF),
        ("PPS_COUNT", 0x012C, RO, 0, 0xFFFF_FFFF),
        ("EPOCH_COUNT", 0x0130, RO, 0, 0xFFFF_FFFF),
        ("TB_STATUS", 0x0134, RO, 0, 0x3_03FF),
        ("MODE", 0x0200, SH, 0, 0xF13),
        ("KP", 0x0204, SH, 0, 0xFFFF_FFFF),
        ("KI", 0x0208, SH, 0, 0xFFFF_FFFF),
        ("FILTER", 0x020C, SH, 0, 0x1F_1F1F),
        ("PRESET_LO", 0x0210, SH, 0, 0xFFFF_FFFF),
        ("PRESET_HI", 0x0214, SH, 0, 0xFFFF_FFFF),
        ("PRESET_CTRL", 0x0218, SH, 0, 0x1),
        ("DAC_CENTER", 0x021C, RW, 0x80000, 0xF_FFFF),
        ("DAC_MIN", 0x0220, RW, 0x00000, 0xF_FFFF),
        ("DAC_MAX", 0x0224, RW, 0xFFFFF, 0xF_FFFF),
        ("AID_GAIN", 0x0228, RW, 0, 0xFFFF_FFFF),
        ("AID_REF", 0x022C, RW, 0x80000, 0xF_FFFF),
        ("HOLD_N", 0x0230, RW, 10, 0xFFFF),
        ("SPI_CFG", 0x0234, RW, 0x102, 0xFFF),
        ("DAC_WORD", 0x0238, RO, 0, 0xF_FFFF),
        ("DISC_STATUS", 0x023C, RO, 0, 0x1F),
        ("INTEG_LO", 0x0240, RO, 0, 0xFFFF_FFFF),
        ("INTEG_HI", 0x0244, RO, 0, 0xFFFF_FFFF),
        ("DRIFT_LO", 0x0248, RO, 0, 0xFFFF_FFFF),
        ("DRIFT_HI", 0x024C, RO, 0, 0xFFFF_FFFF),
        ("BAVG_LO", 0x0250, RO, 0, 0xFFFF_FFFF),
        ("BAVG_HI", 0x0254, RO, 0, 0xFFFF_FFFF),
        ("RATE_LO", 0x0258, RO, 0, 0xFFFF_FFFF),
        ("RATE_HI", 0x025C, RO, 0, 0xFFFF_FFFF),
        ("CARR_AID", 0x0260, RO, 0, 0xFFFF_FFFF),
        ("CODE_AID", 0x0264, RO, 0, 0xFFFF_FFFF),
        ("MEDIAN_THRESH", 0x0300, RW, 0, 0xFFFF_FFFF),
        ("SLEW_LIMIT", 0x0304, RW, 0, 0xFFFF_FFFF),
        ("RAW_BIAS_LO", 0x0308, RO, 0, 0xFFFF_FFFF),
        ("RAW_BIAS_HI", 0x030C, RO, 0, 0xFFFF_FFFF),
        ("BIAS_LO", 0x0310, RO, 0, 0xFFFF_FFFF),
        ("BIAS_HI", 0x0314, RO, 0, 0xFFFF_FFFF),
        ("TOFFS_LO", 0x0318, RO, 0, 0xFFFF_FFFF),
        ("TOFFS_HI", 0x031C, RO, 0, 0xFFFF_FFFF),
        ("SOL_STATUS", 0x0320, RO, 0, 0x10F_0FFF),
        ("SOL_TICK_LO", 0x0324, RO, 0, 0xFFFF_FFFF),
        ("SOL_TICK_HI", 0x0328, RO, 0, 0xFFFF),
        ("SOL_COUNT", 0x032C, RO, 0, 0xFFFF_FFFF),
        ("PLL_K1", 0x0400, RW, 0, GAIN_MASK),
        ("PLL_K2", 0x0404, RW, 0, GAIN_MASK),
        ("PLL_K3", 0x0408, RW, 0, GAIN_MASK),
        ("FLL_K1", 0x040C, RW, 0, GAIN_MASK),
        ("FLL_K2", 0x0410, RW, 0, GAIN_MASK),
        ("DLL_K", 0x0414, RW, 0, GAIN_MASK),
        ("LOCK_CFG", 0x0418, RW, 0, 0x0FFF_FFFF),
        ("CN0_CFG", 0x041C, RW, 0, 0xFF07),
        ("NAV_RAW", 0x0420, RW, 0, 0xFFF),
        ("ACQ_CMD", 0x0500, WO, 0, 0x3),
        ("ACQ_CFG", 0x0504, RW, 0x1430, 0x177F),
        ("ACQ_IF", 0x0508, RW, 0x4000_0000, 0xFFFF_FFFF),
        ("ACQ_DOPP", 0x050C, RW, 0, 0xFFFF_FFFF),
        ("ACQ_RATIO", 0x0510, RW, 0x0100, 0xFFFF),
        ("ACQ_DWELL", 0x0514, RW, 0x03AB, 0xFFFF),
        ("ACQ_STATUS", 0x0518, RO, 0, 0x377F),
        ("ACQ_PEAK", 0x051C, RO, 0, 0x1FF_FFFF),
        ("ACQ_SECOND", 0x0520, RO, 0, 0x1FF_FFFF),
        ("ACQ_CELL", 0x0524, RO, 0, 0x1F_07FF),
        ("ACQ_NOISE_LO", 0x0528, RO, 0, 0xFFFF_FFFF),
        ("ACQ_NOISE_HI", 0x052C, RO, 0, 0xFFFF),
        ("ACQ_DWELL_PEAK", 0x0530, RO, 0, 0x1FF_FFFF),
        ("ACQ_DWELL_CELL", 0x0534, RO, 0, 0x3F_07FF),
        ("ACQ_CAPT_LO", 0x0538, RO, 0, 0xFFFF_FFFF),
        ("ACQ_CAPT_HI", 0x053C, RO, 0, 0xFFFF),
        ("ACQ_HO_CARR", 0x0540, RO, 0, 0xFFFF_FFFF),
        ("ACQ_HO_CODE", 0x0544, RO, 0, 0xFFFF_FFFF),
        ("ACQ_HO_CHIP", 0x0548, RO, 0, 0x3FF),
        ("ACQ_HO_FRAC", 0x054C, RO, 0, 0xFFFF_FFFF),
        ("ACQ_HO_START_LO", 0x0550, RO, 0, 0xFFFF_FFFF),
        ("ACQ_HO_START_HI", 0x0554, RO, 0, 0xFFFF),
        ("ACQ_HO_TX_LO", 0x0558, RO, 0, 0xFFFF_FFFF),
        ("ACQ_HO_TX_HI", 0x055C, RO, 0, 0xFFFF),
        ("ACQ_CLOCKS", 0x0560, RO, 0, 0xFFFF_FFFF),
        ("FIFO_DATA", 0x0600, RO, 0, 0xFFFF_FFFF),
        ("FIFO_LEVEL", 0x0604, RO, 0, 0x1FF),
        ("FIFO_DROPS", 0x0608, RO, 0, 0xFFFF_FFFF),
        ("FIFO_THRESH", 0x060C, RW, 1, 0x1FF),
    ]
    return [Register(*row) for row in table]


CHANNEL_OFFSETS = [
    ("CH_CTRL", 0x00, RW, 0, 0x1),
    ("CH_CMD", 0x04, WO, 0, 0xF7),
    ("INIT_CARR", 0x08, RW, 0, 0xFFFF_FFFF),
    ("INIT_CODE", 0x0C, RW, 0, 0xFFFF_FFFF),
    ("INIT_CHIP", 0x10, RW, 0, 0x3FF),
    ("INIT_FRAC", 0x14, RW, 0, 0xFFFF_FFFF),
    ("INIT_TX_LO", 0x18, RW, 0, 0xFFFF_FFFF),
    ("INIT_TX_HI", 0x1C, RW, 0, 0xFFFF),
    ("INIT_START_LO", 0x20, RW, 0, 0xFFFF_FFFF),
    ("INIT_START_HI", 0x24, RW, 0, 0xFFFF),
    ("CH_STATUS", 0x28, RO, 0, 0x7FFF),
    ("CH_CN0", 0x2C, RO, 0, 0xFFFF),
    ("PRED_C0_LO", 0x30, RW, 0, 0xFFFF_FFFF),
    ("PRED_C0_HI", 0x34, RW, 0, 0xFFFF_FFFF),
    ("PRED_C1", 0x38, RW, 0, 0xFFFF_FFFF),
    ("PRED_C2", 0x3C, RW, 0, 0xFFFF_FFFF),
    ("PRED_TREF_LO", 0x40, RW, 0, 0xFFFF_FFFF),
    ("PRED_TREF_HI", 0x44, RW, 0, 0xFFFF),
    ("WEIGHT", 0x48, RW, 1, 0xFFFF),
    ("RESID_LO", 0x4C, RO, 0, 0xFFFF_FFFF),
    ("RESID_HI", 0x50, RO, 0, 0xFFFF_FFFF),
    ("RESID_STATUS", 0x54, RO, 0, 0x7),
    ("TXCORR", 0x58, RW, 0, 0xFFFF_FFFF),
]

# read-only low word and the high word that its read captures
PAIRS = [
    ("TICK_LO", "TICK_HI"),
    ("EDGE_LO", "EDGE_HI"),
    ("INTEG_LO", "INTEG_HI"),
    ("DRIFT_LO", "DRIFT_HI"),
    ("BAVG_LO", "BAVG_HI"),
    ("RATE_LO", "RATE_HI"),
    ("RAW_BIAS_LO", "RAW_BIAS_HI"),
    ("BIAS_LO", "BIAS_HI"),
    ("TOFFS_LO", "TOFFS_HI"),
    ("SOL_TICK_LO", "SOL_TICK_HI"),
    ("ACQ_NOISE_LO", "ACQ_NOISE_HI"),
    ("ACQ_CAPT_LO", "ACQ_CAPT_HI"),
    ("ACQ_HO_START_LO", "ACQ_HO_START_HI"),
    ("ACQ_HO_TX_LO", "ACQ_HO_TX_HI"),
]
CHANNEL_PAIRS = [
    ("RESID_LO", "RESID_HI"),
]


def channel_address(channel, offset):
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + offset


def code_address(channel, word):
    return CODE_BASE + 4 * (32 * channel + word)


def register_map():
    registers = _global_registers()
    for channel in range(NCH):
        for name, offset, access, reset, mask in CHANNEL_OFFSETS:
            registers.append(Register(f"{name}[{channel}]", channel_address(channel, offset),
                                      access, reset, mask))
    by_name = {register.name: register for register in registers}
    for low, high in PAIRS:
        by_name[low].high = by_name[high].address
    # the edge snapshot also holds the correction
    by_name["EDGE_LO"].captures = [by_name["CORR_PS"].address]
    for channel in range(NCH):
        for low, high in CHANNEL_PAIRS:
            by_name[f"{low}[{channel}]"].high = by_name[f"{high}[{channel}]"].address
    # the tick counter runs from reset
    by_name["TICK_LO"].volatile = True
    # the generation field advances at an enable clear
    for channel in range(NCH):
        by_name[f"CH_STATUS[{channel}]"].volatile = True
    return registers


class RegisterModel:
    """Host view of the register block while the epoch chain is idle (no samples, no run).

    Acquisition stays idle as well: the only command modelled is a start that the engine
    refuses because ACQ_CFG.CH is above 11, and an abort while idle, which does nothing.
    """

    def __init__(self):
        self.registers = register_map()
        self.by_address = {register.address: register for register in self.registers}
        self.by_name = {register.name: register for register in self.registers}
        self.reset()

    def reset(self):
        self.values = {register.address: register.reset for register in self.registers}
        self.snapshots = {register.high for register in self.registers if register.high}
        for register in self.registers:
            self.snapshots.update(register.captures or [])
        # active copies hold the shadow reset values until the first edge
        self.values[self.address_of("STATUS")] |= ACTIVE_PERIOD_RESET << 8
        self.values[self.address_of("TB_STATUS")] |= ACTIVE_PERIOD_RESET
        self.code = {}
        self.snapshot = {}

    def mapped(self, address):
        return address in self.by_address or self.is_code(address)

    @staticmethod
    def is_code(address):
        return CODE_BASE <= address < CODE_BASE + 4 * CODE_WORDS

    def address_of(self, name):
        return self.by_name[name].address

    def write(self, address, data):
        """Returns pslverr."""
        address &= 0xFFFC
        data &= 0xFFFF_FFFF
        if self.is_code(address):
            if ((address - CODE_BASE) >> 2) % 32 == 31:
                data &= CODE_LAST_WORD_MASK
            self.code[address] = data
            return 0
        register = self.by_address.get(address)
        if register is None or register.access == RO:
            return 1
        if register.name == "PERIOD" and not PERIOD_MIN <= data <= PERIOD_MAX:
            return 1
        if register.access == W1C:
            self.values[address] &= ~data & register.mask
        elif register.name == "ACQ_CMD":
            self._acq_command(data)
        elif register.access == WO:
            pass
        else:
            self.values[address] = data & register.mask
        return 0

    def read(self, address):
        """Returns (data, mask of compared bits, pslverr)."""
        address &= 0xFFFC
        if self.is_code(address):
            # a word not written since reset reads as zero
            return self.code.get(address, 0), 0xFFFF_FFFF, 0
        register = self.by_address.get(address)
        if register is None or register.access == WO:
            return 0, 0, 1
        if address in self.snapshots:
            value = self.snapshot.get(address, 0)
        else:
            value = self.values[address]
        for captured in ([register.high] if register.high else []) + (register.captures or []):
            self.snapshot[captured] = self.values[captured]
        mask = 0 if register.volatile else 0xFFFF_FFFF
        return value, mask, 0

    def _acq_command(self, data):
        start = data & ACQ_CMD_START
        abort = data & ACQ_CMD_ABORT
        if start and abort:
            raise ValueError("start and abort in one write are not modelled")
        if start:
            if (self.values[self.address_of("ACQ_CFG")] & ACQ_CFG_CH_MASK) < NCH:
                raise ValueError("an accepted acquisition start is not modelled")
            self.values[self.address_of("ACQ_STATUS")] |= 1 << ACQ_STATUS_REFUSED

    def set_status(self, bit):
        self.values[self.address_of("IRQ_STATUS")] |= 1 << bit

    def irq(self):
        return int(self.values[self.address_of("IRQ_STATUS")]
                   & self.values[self.address_of("IRQ_ENABLE")] != 0)


def disc_status(loop, steer):
    """DISC_STATUS from the disciplining loop's status and the MODE.STEER copied at the last
    shadow strobe (an edge, or the CTRL.RUN write that starts the schedule)."""
    holdover = loop["holdover"]
    value = holdover | loop["sat_hi"] << 1 | loop["sat_lo"] << 2
    if holdover and steer == STEER_NORMAL:
        value |= 1 << 3
    if steer >= STEER_MEASURE:
        value |= 1 << 4
    return value


def writable(register):
    return register.access in (RW, SH, W1C)


def random_value(rng, register):
    if register.name == "PERIOD":
        return rng.randint(PERIOD_MIN, PERIOD_MAX)
    value = rng.getrandbits(32)
    if rng.random() < 0.5:
        value &= register.mask
    return value


def unmapped_addresses(rng, model, count):
    fixed = [0x0014, 0x0020, 0x00FC, 0x0138, 0x0268, 0x0330, 0x0424, 0x0610, 0x0FFC,
             ACQ_BASE, ACQ_BASE + 4, 0x0564, 0x0568, 0x0580, ACQ_LAST, 0x1000 + 0x5C, 0x10FC, 0x1B5C,
             0x1C00, 0x1FFC, 0x2000, 0x3FFC, 0x4600, 0xFFFC]
    chosen = [address for address in fixed if not model.mapped(address)]
    while len(chosen) < count:
        address = rng.randrange(0, ADDRESS_SPACE, 4)
        if not model.mapped(address):
            chosen.append(address)
    return chosen
