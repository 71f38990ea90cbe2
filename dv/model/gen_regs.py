#!/usr/bin/env python3
"""Writes the host operation lists of the top-level register tests, one NAME.ops each.

Each line holds six hex fields: op, address, data, mask, pslverr and wait.
"""
import argparse
import os
import random
import sys

from mwmodel import discipline
from mwmodel import regs

OP_WRITE = 0
OP_READ = 1
OP_IDLE = 2
OP_SAMPLES = 3
OP_IRQ = 4
OP_RESET = 5
OP_RESET_IN_TRANSFER = 6
OP_GLITCH = 7
OP_READ_TICK = 8
OP_SETUP_IN_RESET = 9
OP_WRITE_START = 10
OP_WAIT_IRQ = 11
OP_ADD_STEP = 12
OP_READ_SAVE = 13
OP_READ_SAME = 14
OP_READ_DIFFERENT = 15
OP_W1C_MEET = 16
OP_WAIT_PPS = 17

NO_WAIT = 1
CODE_READ_WAIT = 16


class Script:
    def __init__(self, model):
        self.model = model
        self.lines = []

    def add(self, op, address=0, data=0, mask=0, error=0, wait=0):
        self.lines.append((op, address, data, mask, error, wait))

    def write(self, address, data):
        error = self.model.write(address, data)
        self.add(OP_WRITE, address, data, 0, error, NO_WAIT)

    def read(self, address):
        data, mask, error = self.model.read(address)
        # a code word not written since reset answers without a wait state
        wait = CODE_READ_WAIT if address in self.model.code else NO_WAIT
        self.add(OP_READ, address, data, mask, error, wait)

    def read_pair(self, register):
        self.read(register.address)
        self.read(register.high)

    def idle(self, clocks):
        self.add(OP_IDLE, data=clocks)

    def samples(self, on):
        self.add(OP_SAMPLES, data=int(on))

    def glitch(self, gap):
        self.add(OP_GLITCH, data=gap)

    def irq(self):
        self.add(OP_IRQ, data=self.model.irq())

    def reset(self, clocks):
        self.model.reset()
        self.add(OP_RESET, data=clocks)

    def read_expect(self, address, value, mask):
        """A read whose value the hardware sets, compared under mask."""
        self.add(OP_READ, address, value, mask, 0, NO_WAIT)

    def write_start(self, ahead):
        # the testbench adds the tick of the write
        self.add(OP_WRITE_START, self.model.address_of("START_LO"), ahead, 0, 0, NO_WAIT)

    def wait_irq(self, bits, clocks):
        self.add(OP_WAIT_IRQ, self.model.address_of("IRQ_STATUS"), bits, clocks, 0, NO_WAIT)

    def wait_pps(self, clocks):
        self.add(OP_WAIT_PPS, 0, 0, clocks, 0, NO_WAIT)

    def read_save(self, address, slot):
        self.add(OP_READ_SAVE, address, slot, 0, 0, NO_WAIT)

    def read_same(self, address, slot):
        self.add(OP_READ_SAME, address, slot, 0, 0, NO_WAIT)

    def read_different(self, address, slot):
        self.add(OP_READ_DIFFERENT, address, slot, 0, 0, NO_WAIT)

    def w1c_meet(self, bit, offset):
        """A clearing write of an IRQ_STATUS bit whose event falls offset clocks after the
        write's completing clock. An event in that clock leaves the bit set."""
        status = self.model.address_of("IRQ_STATUS")
        if offset >= 0:
            self.model.write(status, 1 << bit)
            self.model.set_status(bit)
        else:
            self.model.set_status(bit)
            self.model.write(status, 1 << bit)
        self.add(OP_W1C_MEET, status, 1 << bit, offset, 0, NO_WAIT)

    def add_step(self, ticks):
        self.add(OP_ADD_STEP, data=ticks)

    def read_tick(self):
        # TICK_LO, then TICK_HI from its snapshot, both against the testbench's tick
        self.model.read(self.model.address_of("TICK_LO"))
        self.add(OP_READ_TICK, self.model.address_of("TICK_LO"), 0, 0xFFFF_FFFF, 0, NO_WAIT)

    def setup_in_reset(self, address, data, write, clocks):
        """Setup clock in the last reset clock; the transfer completes after reset."""
        self.model.reset()
        if write:
            error = self.model.write(address, data)
            self.add(OP_SETUP_IN_RESET, address, data, (clocks << 1) | 1, error, 0)
        else:
            value, mask, error = self.model.read(address)
            self.lines.append((OP_SETUP_IN_RESET, address, value, clocks << 1, error, mask))

    def reset_in_transfer(self, address, data, write, clocks):
        self.model.reset()
        self.add(OP_RESET_IN_TRANSFER, address, data, int(write), 0, clocks)

    def save(self, path):
        with open(path, "w") as handle:
            for fields in self.lines:
                handle.write(" ".join(f"{value & 0xFFFF_FFFF:x}" for value in fields) + "\n")


def high_words(model):
    return {register.high for register in model.registers if register.high is not None}


def read_all(script):
    highs = high_words(script.model)
    for register in script.model.registers:
        if register.address in highs:
            continue
        if register.high is not None:
            script.read_pair(register)
        else:
            script.read(register.address)


def reset_values(script, rng):
    # first access in the first clock after reset
    script.reset(4)
    script.read(script.model.address_of("ID"))
    read_all(script)
    script.reset(3)
    script.read(script.model.address_of("PERIOD"))
    script.read(script.model.address_of("WIDTH"))


def random_operation(script, rng, targets, highs):
    model = script.model
    register = rng.choice(targets)
    if rng.random() < 0.5 and regs.writable(register):
        script.write(register.address, regs.random_value(rng, register))
    elif register.address in highs:
        low = next(r for r in model.registers if r.high == register.address)
        script.read_pair(low)
    elif register.high is not None:
        script.read_pair(register)
    else:
        script.read(register.address)
    if rng.random() < 0.1:
        script.idle(rng.randint(1, 5))


def traffic_targets(model):
    # a run request or a channel command would start the epoch chain
    excluded = {"CTRL", "IRQ_STATUS"} | {f"CH_CMD[{c}]" for c in range(regs.NCH)}
    return [register for register in model.registers if register.name not in excluded]


def random_traffic(script, rng, count):
    script.reset(2)
    targets = traffic_targets(script.model)
    highs = high_words(script.model)
    for _ in range(count):
        random_operation(script, rng, targets, highs)
    read_all(script)


def errors(script, rng):
    model = script.model
    script.reset(2)
    for address in regs.unmapped_addresses(rng, model, 60):
        if rng.random() < 0.5:
            script.write(address, rng.getrandbits(32))
        else:
            script.read(address)
        script.write(address, rng.getrandbits(32))
        script.read(address)

    # read-only writes change nothing
    read_only = [r for r in model.registers if r.access == regs.RO and r.name != "FIFO_DATA"]
    for register in read_only:
        script.write(register.address, rng.getrandbits(32))
        if register.high is not None:
            script.read_pair(register)
        elif register.address not in high_words(model):
            script.read(register.address)

    # write-only reads
    for channel in range(regs.NCH):
        script.read(regs.channel_address(channel, 0x04))
        script.write(regs.channel_address(channel, 0x04), 0)
    acq_cmd = model.address_of("ACQ_CMD")
    script.read(acq_cmd)
    script.write(acq_cmd, 0)

    # an acquisition start for a channel above 11 is refused, and an abort while idle does nothing
    acq_cfg = model.address_of("ACQ_CFG")
    acq_status = model.address_of("ACQ_STATUS")
    script.read(acq_status)
    script.write(acq_cfg, (model.values[acq_cfg] & ~regs.ACQ_CFG_CH_MASK) | rng.randint(regs.NCH, 15))
    script.write(acq_cmd, regs.ACQ_CMD_START)
    script.read(acq_status)
    script.write(acq_cmd, regs.ACQ_CMD_ABORT)
    script.read(acq_status)
    script.read(acq_cfg)

    # out-of-range period, with an in-range value in place
    period = model.address_of("PERIOD")
    script.write(period, rng.randint(regs.PERIOD_MIN, regs.PERIOD_MAX))
    # the whole 32-bit value is checked, not only bits 9:0
    for value in [0, 1, 9, 1001, 1023, rng.randint(0, 9), rng.randint(1001, 1023),
                  (1 << 10) | 100, 0x8000_0064, 0xFFFF_FFFF, (rng.getrandbits(22) << 10) | 500]:
        script.write(period, value)
        script.read(period)
    for value in [10, 1000]:
        script.write(period, value)
        script.read(period)

    # unused bits read as zero
    for register in model.registers:
        if register.access in (regs.RW, regs.SH) and register.name != "CTRL" and \
                register.name != "PERIOD" and register.mask != 0xFFFF_FFFF:
            script.write(register.address, 0xFFFF_FFFF)
            script.read(register.address)
    read_all(script)


def snapshots(script, rng):
    model = script.model
    script.reset(2)

    # each read-only pair has its own snapshot, zero after reset
    for register in model.registers:
        if register.high is not None:
            script.read(register.high)
    for register in model.registers:
        if register.high is not None and register.name != "TICK_LO":
            script.read_pair(register)
    script.read(model.address_of("CORR_PS"))
    for _ in range(5):
        script.read_tick()
        script.idle(rng.randint(0, 20))
        script.read(model.by_name["TICK_HI"].address)

    # read-write pairs have none: each word reads as it stands
    pairs = [("START_LO", "START_HI"), ("PRESET_LO", "PRESET_HI")]
    for channel in range(regs.NCH):
        for low, high in [("INIT_TX_LO", "INIT_TX_HI"), ("INIT_START_LO", "INIT_START_HI"),
                          ("PRED_C0_LO", "PRED_C0_HI"), ("PRED_TREF_LO", "PRED_TREF_HI")]:
            pairs.append((f"{low}[{channel}]", f"{high}[{channel}]"))
    for _ in range(60):
        low, high = (model.by_name[name] for name in rng.choice(pairs))
        script.write(low.address, rng.getrandbits(32))
        script.write(high.address, regs.random_value(rng, high))
        script.read(low.address)
        script.write(high.address, regs.random_value(rng, high))
        script.read(high.address)
        script.write(low.address, rng.getrandbits(32))
        script.read(high.address)
        script.read(low.address)


def interrupts(script, rng):
    model = script.model
    status = model.address_of("IRQ_STATUS")
    enable = model.address_of("IRQ_ENABLE")
    script.reset(2)
    script.write(enable, 1 << regs.IRQ_CADENCE)
    script.samples(True)
    script.idle(300)
    script.read(status)
    script.irq()

    # late sample, then sticky until written with one
    script.glitch(6)
    model.set_status(regs.IRQ_CADENCE)
    script.idle(20)
    script.irq()
    script.read(status)
    script.write(status, 0x1_FFFE)
    script.read(status)
    script.write(enable, 0)
    script.idle(2)
    script.irq()
    script.write(enable, (1 << regs.IRQ_BITS) - 1)
    script.idle(2)
    script.irq()
    script.write(status, 1 << regs.IRQ_CADENCE)
    script.idle(2)
    script.irq()
    script.read(status)

    # early samples
    for gap in [4, 1, 9]:
        script.glitch(gap)
        model.set_status(regs.IRQ_CADENCE)
        script.idle(20)
        script.irq()
        script.read(status)
        script.write(status, 1 << regs.IRQ_CADENCE)
        script.idle(2)
        script.irq()
        script.read(status)

    # samples run through reset: the first one after it is no error
    script.reset(7)
    script.write(enable, 1)
    script.idle(300)
    script.irq()
    script.read(status)

    # clearing writes of CADENCE near its event, from a set and from a clear bit
    meets = [(offset, set_before) for offset in range(-3, 4) for set_before in (False, True)]
    rng.shuffle(meets)
    for offset, set_before in meets:
        if not set_before:
            script.write(status, 1 << regs.IRQ_CADENCE)
        elif not model.values[status] & 1 << regs.IRQ_CADENCE:
            script.glitch(6)
            model.set_status(regs.IRQ_CADENCE)
        script.read(status)
        script.w1c_meet(regs.IRQ_CADENCE, offset)
        script.idle(8)
        script.irq()
        script.read(status)
    script.samples(False)


def code_window(script, rng):
    script.reset(2)
    words = list(range(regs.CODE_WORDS))
    # unwritten words read as zero
    for word in rng.sample(words, 20):
        script.read(regs.CODE_BASE + 4 * word)
    for word in words:
        script.write(regs.CODE_BASE + 4 * word, rng.getrandbits(32))
    rng.shuffle(words)
    for word in words:
        script.read(regs.CODE_BASE + 4 * word)
    for _ in range(300):
        word = rng.randrange(regs.CODE_WORDS)
        if rng.random() < 0.5:
            script.write(regs.CODE_BASE + 4 * word, rng.getrandbits(32))
        script.read(regs.CODE_BASE + 4 * word)

    # written flags clear at reset
    script.reset(3)
    for word in rng.sample(words, 20):
        script.read(regs.CODE_BASE + 4 * word)
    for channel in range(regs.NCH):
        address = regs.code_address(channel, 31)
        script.write(address, 0xFFFF_FFFF)
        script.read(address)


def live(script, rng):
    """The epoch schedule running: run errors, time steps and the tick snapshot."""
    model = script.model
    address = model.address_of
    status_bit = lambda name: 1 << {"PPS_POSTED": 1, "STEP": 14, "RUN_ERR": 16}[name]
    script.reset(2)
    script.samples(True)
    script.write(address("PERIOD"), 10)
    script.write(address("WIDTH"), rng.randint(1, 1000))
    script.write(address("CABLE_PS"), rng.randint(-100_000, 100_000))
    script.write(address("USER_PS"), rng.randint(-100_000, 100_000))

    # a start less than 1 ms ahead is refused
    script.write_start(rng.randint(0, 81_000))
    script.write(address("CTRL"), 1)
    script.wait_irq(status_bit("RUN_ERR"), 100)
    script.read_expect(address("CTRL"), 0, 0x1)
    script.read_expect(address("STATUS"), 0, 0x1)
    script.write(address("IRQ_STATUS"), status_bit("RUN_ERR"))
    script.read_expect(address("IRQ_STATUS"), 0, status_bit("RUN_ERR"))

    # start 3 ms ahead
    script.write_start(3 * 81_840)
    script.write(address("CTRL"), 1)
    script.idle(4)
    script.read_expect(address("CTRL"), 1, 0x1)
    script.read_expect(address("STATUS"), 1 | (10 << 8), 0x3_FF01)
    script.read_expect(address("TB_STATUS"), 10, 0x3FF)
    script.wait_irq(status_bit("PPS_POSTED"), 2_000_000)

    # two steps of 2^31 - 1 ticks move T past 2^32
    step = (1 << 31) - 1
    script.write(address("STEP"), step)
    for _ in range(2):
        script.write(address("IRQ_STATUS"), status_bit("STEP"))
        script.write(address("STEP_CTRL"), 1)
        script.wait_irq(status_bit("STEP"), 2_000_000)
        script.add_step(step)
        # the arm bit clears in the edge clock that applies the step
        script.read_expect(address("STEP_CTRL"), 0, 0x1)
        script.read_tick()
    for _ in range(3):
        script.idle(rng.randint(0, 50))
        script.read_tick()
    script.wait_irq(status_bit("PPS_POSTED"), 2_000_000)
    script.read_expect(address("CTRL"), 1, 0x1)

    # the edge snapshot holds across the next posting until EDGE_LO is read again
    script.write(address("IRQ_STATUS"), status_bit("PPS_POSTED"))
    script.read_save(address("EDGE_LO"), 0)
    script.read_save(address("EDGE_HI"), 1)
    script.read_save(address("CORR_PS"), 2)
    script.wait_irq(status_bit("PPS_POSTED"), 2_000_000)
    script.read_same(address("EDGE_HI"), 1)
    script.read_same(address("CORR_PS"), 2)
    script.read_different(address("EDGE_LO"), 0)
    script.samples(False)


def disc_status(script, rng):
    """DISC_STATUS bits 3 and 4 follow the MODE.STEER copied at the CTRL.RUN write that starts the
    schedule, and at every edge after it. No sample comes, so every epoch is a no-sample epoch."""
    model = script.model
    address = model.address_of
    posted = 1 << 1
    period_ms = 10
    every_bit = 0xFFFF_FFFF
    # MODE before the run, MODE written after it, HOLD_N
    cases = [(2, 2, None), (1, 1, None), (3, 3, None), (0, 0, 1), (0, 0, None), (2, 1, None),
             (1, 0, 1)]
    for mode, later_mode, hold_n in cases:
        loop = discipline.Discipline()
        steer = regs.STEER_NORMAL

        def check():
            script.read_expect(address("DISC_STATUS"), regs.disc_status(loop.status(), steer),
                               every_bit)

        script.reset(2)
        script.write(address("PERIOD"), period_ms)
        if hold_n is not None:
            loop.config.hold_n = hold_n
            script.write(address("HOLD_N"), hold_n)
        script.write(address("MODE"), mode)
        check()

        # the run write copies MODE as an edge would
        script.write_start(rng.randint(90_000, 120_000))
        script.write(address("CTRL"), 1)
        steer = mode & 3
        loop.edge(discipline.Shadow(steer=steer))
        script.idle(4)
        script.read_expect(address("CTRL"), 1, 0x1)
        check()
        if later_mode != mode:
            script.write(address("MODE"), later_mode)

        # epoch 0 disciplined: pulse 1 is posted at least 1 ms ahead of its edge
        loop.solve(False, 0, period_ms)
        script.wait_irq(posted, 2_000_000)
        script.read_expect(address("PPS_COUNT"), 0, every_bit)
        check()
        script.read_expect(address("PPS_COUNT"), 0, every_bit)

        # the first edge, before epoch 1
        script.write(address("IRQ_STATUS"), posted)
        script.wait_pps(2_000_000)
        script.idle(2)
        steer = later_mode & 3
        loop.edge(discipline.Shadow(steer=steer))
        check()
        script.read_expect(address("PPS_COUNT"), 1, every_bit)

        # epoch 1 disciplined
        loop.solve(False, 0, period_ms)
        script.wait_irq(posted, 2_000_000)
        check()
        script.read_expect(address("PPS_COUNT"), 1, every_bit)


def transmit_correction(script, rng):
    """CH_CMD.TXCORR with the generation it was made for: another generation is refused and
    sets CH_STATUS bit 13, which stays set until a START write."""
    script.reset(2)
    gen_mask = 0xF << 4
    refused = 1 << 13
    start_err = 1 << 8
    for channel in rng.sample(range(regs.NCH), 4):
        ctrl = regs.channel_address(channel, 0x00)
        command = regs.channel_address(channel, 0x04)
        status = regs.channel_address(channel, 0x28)
        script.write(regs.channel_address(channel, 0x58), rng.getrandbits(32))
        script.write(ctrl, 1)
        clears = rng.randint(1, 20)
        for _ in range(clears):
            script.write(ctrl, 0)
            script.write(ctrl, 1)
        gen = clears & 15
        stale = (clears - rng.randint(1, min(clears, 15))) & 15
        script.idle(3)
        script.read_expect(status, gen << 4, gen_mask | refused)

        # the current generation is taken without a flag, a stale one is refused
        script.write(command, 4 | gen << 4)
        script.idle(2)
        script.read_expect(status, gen << 4, gen_mask | refused)
        script.write(command, 4 | stale << 4)
        script.idle(2)
        script.read_expect(status, gen << 4 | refused, gen_mask | refused)
        script.write(command, 4 | gen << 4)
        script.idle(2)
        script.read_expect(status, gen << 4 | refused, gen_mask | refused)

        # a start, here refused for its start tick, clears the flag
        script.write(command, 1)
        script.idle(4)
        script.read_expect(status, gen << 4 | start_err, gen_mask | refused | start_err)


def reset_traffic(script, rng):
    script.reset(2)
    targets = traffic_targets(script.model)
    highs = high_words(script.model)
    for round_number in range(10):
        for _ in range(rng.randint(20, 200)):
            random_operation(script, rng, targets, highs)
        register = rng.choice([r for r in targets if regs.writable(r)])
        write = rng.random() < 0.7
        value = regs.random_value(rng, register)
        if round_number % 2:
            # a transfer whose setup clock falls in reset completes after it
            script.setup_in_reset(register.address, value, write, rng.randint(1, 4))
        else:
            script.reset_in_transfer(register.address, value, write, rng.randint(1, 4))
        if rng.random() < 0.3:
            read_all(script)
        else:
            script.read(register.address)
    read_all(script)


SCRIPTS = {
    "reset": reset_values,
    "random": lambda script, rng: random_traffic(script, rng, 4000),
    "errors": errors,
    "snapshot": snapshots,
    "irq": interrupts,
    "code": code_window,
    "reset_traffic": reset_traffic,
    "live": live,
    "txcorr": transmit_correction,
    "disc_status": disc_status,
}
# the seed of each script follows this order: a new script goes at the end, so the stimulus of
# the others stays the same
SEED_ORDER = ["code", "errors", "irq", "live", "random", "reset", "reset_traffic", "snapshot",
              "txcorr", "disc_status"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if sorted(SEED_ORDER) != sorted(SCRIPTS):
        sys.exit("SEED_ORDER does not name every script")
    for number, name in enumerate(SEED_ORDER):
        rng = random.Random(args.seed * 1000 + number)
        script = Script(regs.RegisterModel())
        SCRIPTS[name](script, rng)
        script.save(os.path.join(args.out, f"{name}.ops"))


if __name__ == "__main__":
    main()
