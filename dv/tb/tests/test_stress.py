# =============================================================================
# test_stress.py : random frequency-switch stress under traffic
# =============================================================================

import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer

from pdm_tb import catref, dqeye, eye, figures, spec
from pdm_tb import env as tb
from pdm_tb.catref import SweepConfig
from pdm_tb.dqeye import ClosedLaneEye
from pdm_tb.env import TopEnv, run_random
from pdm_tb.lpddr4x import FIELD_NAMES
from pdm_tb.phy import FreqBehaviour

# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
BOOT_SP    = 3
RECOVERY   = spec.RECOVERY_SP
TICK_NS    = spec.FSW_TICK_NS
EDGE_LIMIT = spec.BLACKOUT_EDGES_LIMIT
POINTS     = range(len(spec.SET_POINTS))

FIELD = {name: code for code, name in enumerate(FIELD_NAMES)}
FSP_WR = FIELD["FSP_WR"]
FSP_OP = FIELD["FSP_OP"]
CA_DELAY_OFFSET = 0x3C
SWITCH_IRQS = (tb.IRQ_FSW_DONE | tb.IRQ_FSW_ABORT | tb.IRQ_FSW_FATAL
               | tb.IRQ_FSW_REFUSED)
TRAINING_IRQS = tb.IRQ_CAT_DONE | tb.IRQ_CAT_FAIL
INDICES = [(channel, rank) for channel in range(2) for rank in range(2)]

# A coarse sweep keeps a training to a few microseconds
SWEEP = SweepConfig(vref_min=4, vref_max=124, vref_step=15, tap_step=15,
                    min_width=4, patterns=2, vref_settle=4, delay_settle=2)
MARGIN = 16

# Eyes of the trainable set points SP0 to SP2 and their weights. SP3 boots
# with an open bus and never trains.
EYE_KINDS = [
    ("open",      1),
    ("trainable", 4),
    ("closed",    2),
]
# Per loop pass: chance of restoring a failed point, of retraining a
# trained one
RESTORE_SHARE = 0.25
RETRAIN_SHARE = 0.04

# Time-outs of the run. Twice ACK 4, READY 1, WITHDRAW 2 and tFC come to
# 5.6 us, inside the 7.8 us that a blackout may last at the quarter refresh
# rate. ACK 4 also covers a late ready, which holds back the next acknowledge.
TIMEOUTS = {"mrw": 255, "paydown": 255, "ref_wait": 255, "drain": 255,
            "ack": 4, "ready": 1, "withdraw": 2}

# Injected faults and their weights
FAULTS = [
    ("none",          52),
    ("zero_mrw",       4),
    ("zero_paydown",   4),
    ("zero_ref_wait",  4),
    ("zero_drain",     6),
    ("no_ack",         8),
    ("no_ready",       8),
    ("late_ready",     7),
    ("wrong_tag",      7),
]
ZERO_FIELDS = {
    "zero_mrw":      ("mrw",      tb.ABORT_STEP_MRW),
    "zero_paydown":  ("paydown",  tb.ABORT_STEP_PAYDOWN),
    "zero_ref_wait": ("ref_wait", tb.ABORT_STEP_REF_WAIT),
    "zero_drain":    ("drain",    tb.ABORT_STEP_DRAIN),
}
HANDSHAKE_STEPS = {
    "no_ack":     (tb.ABORT_STEP_ACK,   tb.ABORT_CAUSE_TIMEOUT),
    "no_ready":   (tb.ABORT_STEP_READY, tb.ABORT_CAUSE_TIMEOUT),
    "late_ready": (tb.ABORT_STEP_READY, tb.ABORT_CAUSE_TIMEOUT),
    "wrong_tag":  (tb.ABORT_STEP_READY, tb.ABORT_CAUSE_TAG),
}

# DQ eyes of SP0 to SP2 and their weights. Closed eyes fail the read eye
# twice. SP3 boots from results that software writes.
DQ_KINDS = [
    ("trainable", 5),
    ("closed",    1),
]
DQ_READ  = dqeye.read_sweep()
DQ_WRITE = dqeye.write_sweep()
DQ_RUN   = dqeye.RUN_DEFAULT
DQ_TPC   = dqeye.tpc_for_run(DQ_RUN)
DQ_LIMIT = 100
SP_MR_RANK = (0x30, 0x34)

# Ramps well past the fastest of the drift model, so that the correction
# moves between switches. The device's delay is steered back once it has
# drifted DRIFT_BOUND taps, and the eyes have room for that on either side.
DRIFT_RAMP  = 64
DRIFT_BOUND = 5
DQ_IRQS = tb.IRQ_DQT_FAIL | tb.IRQ_DRIFT

# MR4 device codes and weights: 4x, 2x, 1x, half, quarter, derate, hot
MR4_CODES = [(1, 2), (2, 2), (3, 6), (4, 2), (5, 2), (6, 1), (7, 1)]

# Ports 0 and 1 share a small preloaded region, ports 2 and 3 roam over
# rows and banks. Every region lies below the ECC carve-out.
REGIONS = [
    (0x0A00_0000, 0x2000),
    (0x0A00_0000, 0x0800),
    (0x3450_0000, 0x4_0000),
    (0x6100_0000, 0x2_0000),
]
PRELOAD = [(0x0A00_0000, 0x2000), (0x6100_0000, 0x1000)]


def weighted(rng, table):
    total = sum(weight for _, weight in table)
    pick = rng.uniform(0, total)
    for value, weight in table:
        pick -= weight
        if pick <= 0:
            return value
    return table[-1][0]


def period_ns(sp):
    return float(spec.SET_POINTS[sp]["period_ns"])


def slot_write(target, slot, rank, vref=None, vref_dq=None):
    values = dict((name, value[rank])
                  for name, value in spec.mr_values(target).items())
    if vref is not None:
        values["VREF_CA"] = vref
    if vref_dq is not None:
        values["VREF_DQ"] = vref_dq
    return ([(FSP_WR, slot)]
            + [(FIELD[name], values[name]) for name in spec.MR_FIELDS])


def sweep_words():
    cfg0 = SWEEP.vref_min | SWEEP.vref_max << 8 | SWEEP.vref_step << 16
    cfg0 |= SWEEP.tap_step << 20 | SWEEP.min_width << 24
    cfg1 = SWEEP.vref_settle | SWEEP.delay_settle << 8 | SWEEP.patterns << 16
    cfg1 |= MARGIN << tb.CAT_CFG1_MARGIN_LSB
    return cfg0, cfg1


# -----------------------------------------------------------------------------
# Stress bench
# -----------------------------------------------------------------------------
class Stress:
    def __init__(self, dut, name, seed, switches, ecc, training, dq=False):
        self.dut = dut
        self.name = name
        self.switches = switches
        self.ecc = ecc
        self.training = training
        self.rng = random.Random(seed)
        self.seed = seed
        self.env = TopEnv(dut, sp=BOOT_SP, seed=seed, dq=dq)
        self.log = self.env.log
        self.sp = BOOT_SP
        self.slots = [(BOOT_SP, True), (None, False)]
        self.op_slot = 0
        self.commands = []
        self.slot_started = Event()
        self.problems = []
        self.counts = Counter()
        self.worst = {}
        self.unbounded = 0
        self.reported = False
        self.tasks = []
        self.device_errors = [0, 0]
        self.model_errors = 0
        self.ca_taps = []
        taps = self.rng.sample(range(64), 16)
        for sp in POINTS:
            self.ca_taps.append(tuple(taps[4 * sp:4 * sp + 4]))

        # Training state as software keeps it
        self.usable = 0xF
        self.needs = 0
        self.kinds = {}
        self.outcomes = {}
        self.trained = set()
        self.vrefs = {}
        # Without training every set point keeps an open bus and needs none
        for sp in POINTS:
            if sp != BOOT_SP:
                self.new_eyes(sp, weighted(self.rng, EYE_KINDS) if training else "open")

        # DQ state as software keeps it, and the device's oscillator runs
        self.dq = dq
        self.dq_kinds = {}
        self.dq_lanes = {}
        self.dq_valid = set()
        self.dq_codes = {}
        self.ramps = {}
        self.osc = [[], []]
        if dq:
            for sp in POINTS:
                kind = "trainable" if sp == BOOT_SP else weighted(self.rng, DQ_KINDS)
                self.new_dq_eyes(sp, kind)

    # -------------------------------------------------------------------------
    # Eyes and their reference results
    # -------------------------------------------------------------------------
    def new_eyes(self, sp, kind):
        """Trainable eyes, or closed ones on rank 1 of some channels or on
        every rank, which fail twice and leave sp unusable."""
        rng = self.rng
        closed = set()
        if kind == "closed":
            if rng.random() < 0.5:
                closed = set(INDICES)
            else:
                channels = rng.choice(((0,), (1,), (0, 1)))
                closed = {(channel, 1) for channel in channels}
        self.kinds[sp] = kind
        outcomes = []
        for channel, rank in INDICES:
            if kind == "open":
                shape = None
            elif (channel, rank) in closed:
                shape = eye.ClosedEye()
            else:
                while True:
                    shape = eye.random_eye(rng, noise=True)
                    if not catref.train(SWEEP, shape.passes).failed:
                        break
            self.env.set_eye(sp, channel, rank, shape)
            outcomes.append(None if shape is None
                            else catref.train(SWEEP, shape.passes))
        self.outcomes[sp] = outcomes
        if self.env.devices:
            self.expect_vrefs(sp)
        if kind == "open":
            self.needs &= ~(1 << sp)
        else:
            self.needs |= 1 << sp

    def trains(self, sp):
        return bool(self.needs >> sp & 1) and sp not in self.trained

    # The devices hold a set point's slot to the reference code from the
    # moment its eyes are set, because the switch after a training sends
    # commands at the new clock before the outcome can be read.
    def expect_vrefs(self, sp):
        for index, (channel, rank) in enumerate(INDICES):
            outcome = self.outcomes[sp][index]
            code = None if outcome is None or outcome.failed else outcome.vref
            self.env.expect_trained_vref(sp, channel, rank, code)

    def set_vref(self, sp, channel, rank, code):
        if code is None:
            self.vrefs.pop((sp, channel, rank), None)
        else:
            self.vrefs[sp, channel, rank] = code
        self.env.meter.expect_vref(sp, channel, rank, code)

    # A training run by a switch sets TRAINED before that switch's FSP-OP,
    # so the meter is given the reference codes of the ranks that will pass
    # before the request. The outcome replaces them once it has been read.
    def announce_training(self, sp):
        for index, (channel, rank) in enumerate(INDICES):
            outcome = self.outcomes[sp][index]
            if not outcome.failed:
                self.env.meter.expect_vref(sp, channel, rank, outcome.vref)

    def slot_write(self, target, slot, channel, rank):
        return slot_write(target, slot, rank,
                          self.vrefs.get((target, channel, rank)),
                          self.dq_code(target, channel, rank))

    # -------------------------------------------------------------------------
    # DQ eyes, their rule results and drift
    # -------------------------------------------------------------------------
    def new_dq_eyes(self, sp, kind):
        """Lanes that the rule trains, or closed lanes on every rank. The
        boot set point's channels share their write eyes, so that one
        MR_RANK code per rank fits both."""
        self.dq_kinds[sp] = kind
        for channel, rank in INDICES:
            read, write, level = dqeye.trainable_lanes(self.rng, DQ_READ, DQ_WRITE)
            if kind == "closed":
                read = write = (ClosedLaneEye(), ClosedLaneEye())
            elif sp == BOOT_SP and channel == 1:
                write = self.dq_lanes[sp, 0, rank]["write"]
            self.dq_lanes[sp, channel, rank] = {"read": read, "write": write,
                                                "level": level}
            self.env.set_dq_eyes(sp, channel, rank, read, write, level)

    def dq_code(self, sp, channel, rank):
        return self.dq_codes.get((sp, channel, rank)) if sp in self.dq_valid else None

    def dq_trains(self, sp):
        return self.dq and sp not in self.dq_valid

    def dq_expected(self, sp):
        """Rule results of sp per index at the present drift, or None for
        an index that fails."""
        env = self.env
        expected = {}
        for channel, rank in INDICES:
            lanes = self.dq_lanes[sp, channel, rank]
            if self.dq_kinds[sp] == "closed":
                expected[channel, rank] = None
                continue
            shift = env.devices[channel].drift[rank].shift(env.phys[channel].cycle)
            read = [dqeye.expected_read(DQ_READ, lane.passes) for lane in lanes["read"]]
            write = dqeye.expected_write(DQ_WRITE, [lane.shifted(shift).passes
                                                    for lane in lanes["write"]])
            failed = write.failed or any(lane.failed for lane in read)
            expected[channel, rank] = None if failed else (read, write)
        return expected

    async def write_dq_status(self):
        mask = 0
        for sp in self.dq_valid:
            mask |= 1 << sp
        await self.env.write_reg(tb.REG_DQT_STATUS, mask)

    async def dq_program(self):
        """Tracking registers, and the boot set point's results as software
        restores them with the model's baseline at the nominal delay."""
        env = self.env
        env.meter.ignore_vref_dq = True
        for channel, device in enumerate(env.devices):
            device.osc_log = self.osc[channel]
        for sp in POINTS:
            await env.write_reg(env.drift_register(sp, tb.DRIFT_RUN),
                                DQ_RUN | (DQ_TPC & 0xFF) << 16)
            await env.write_reg(env.drift_register(sp, tb.DRIFT_LIMIT), DQ_LIMIT)
        expected = self.dq_expected(BOOT_SP)
        baseline = dqeye.osc_count(dqeye.DELAY_NOMINAL, DQ_RUN)
        for (channel, rank), (read, write) in expected.items():
            edges = [edge.edge for edge in self.dq_lanes[BOOT_SP, channel, rank]["level"]]
            await env.write_dq_results(BOOT_SP, channel, rank, edges, write.delays,
                                       [lane.delay for lane in read],
                                       [lane.vref for lane in read], write.vref, baseline)
            self.dq_codes[BOOT_SP, channel, rank] = write.vref
        for rank in range(2):
            address = env.sp_register(BOOT_SP, SP_MR_RANK[rank])
            word = await env.read_reg(address)
            code = self.dq_codes[BOOT_SP, 0, rank]
            await env.write_reg(address, word & ~(0x7F << 24) | code << 24)
        self.dq_valid = {BOOT_SP}
        await self.write_dq_status()

    def dq_weather(self):
        env = self.env
        channel, rank = self.rng.choice(INDICES)
        rate = self.rng.randint(-DRIFT_RAMP, DRIFT_RAMP)
        shift = env.devices[channel].drift[rank].shift(env.phys[channel].cycle)
        if abs(shift) >= DRIFT_BOUND:
            rate = -abs(rate) if shift > 0 else abs(rate)
        self.ramps[channel, rank] = rate
        env.set_drift(channel, rank, rate)
        self.counts["drift_ramps"] += 1

    def freeze_drift(self, frozen):
        """Hold every rank's delay still over a DQ training, so that the
        rule's results at the present delay stay those to expect."""
        for (channel, rank), rate in self.ramps.items():
            self.env.set_drift(channel, rank, 0 if frozen else rate)

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------
    async def bring_up(self, watchdog):
        env = self.env
        await env.start(watchdog)
        for phy in env.phys:
            phy.core.listeners.append(self._command)
        for sp in self.outcomes:
            self.expect_vrefs(sp)
        await env.program()
        await env.set_cat_config(*sweep_words())
        await env.set_needs(self.needs)
        for sp in POINTS:
            word = 0
            for index, tap in enumerate(self.ca_taps[sp]):
                word |= tap << (8 * index)
            base = tb.REG_SP_BASE + tb.REG_SP_STRIDE * sp
            await env.write_reg(base + CA_DELAY_OFFSET, word)
        if self.dq:
            await self.dq_program()
        await env.initialize()
        if self.dq:
            await env.set_dqt(enable=True, drift=True)
        await env.set_switch_timeouts(**TIMEOUTS)
        await env.write_reg(tb.REG_IRQ_ENABLE, SWITCH_IRQS)
        if self.ecc:
            await env.set_ecc(True)
        await self.check_running(BOOT_SP, "after initialization")
        fields = tb.fsw_status_fields(await env.read_reg(tb.REG_FSW_STATUS))
        self.check_slots(fields, "after initialization")
        for base, span in PRELOAD:
            await env.preload(base, span, 0)

    def _command(self, channel, time, name, rank, mrf, mrv):
        self.commands.append((time, channel, name, rank, mrf, mrv,
                              self.env.freq.current_sp))
        if name == "MRW" and mrf == FSP_WR:
            self.slot_started.set()

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    def start_traffic(self):
        for port, (base, span) in enumerate(REGIONS):
            rng = random.Random(1000 * self.seed + port)
            pause = [rng.choice((0.0, 0.0, 0.1, 0.3, 0.6)) for _ in range(5)]
            self.env.ports[port].set_backpressure(rng, *pause)
            self.tasks.append(cocotb.start_soon(run_random(
                self.env, port, rng, 10 ** 9, base, span, limit=8, ids=4,
                write_share=0.5, max_beats=32)))

    async def stop_traffic(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        await self.env.drain(limit=400_000)

    # -------------------------------------------------------------------------
    # Observation
    # -------------------------------------------------------------------------
    def now_ns(self):
        return self.env.clock.now_ps() / 1000

    def problem(self, text):
        self.problems.append(f"seed {self.seed} {text}")
        self.log.error("%s", text)

    def expect(self, condition, text):
        if not condition:
            self.problem(text)
        return condition

    def ca_outputs(self):
        dut = self.dut
        return tuple(int(getattr(dut, f"phy{channel}_ca_delay{rank}").value)
                     for channel in range(2) for rank in range(2))

    async def check_running(self, sp, where):
        env = self.env
        status = await env.read_reg(tb.REG_STATUS)
        current = (status >> tb.STATUS_CUR_SP_LSB) & 3
        self.expect(current == sp, f"{where}: STATUS.CUR_SP {current}, expected {sp}")
        self.expect(not status & tb.STATUS_FSW_BUSY,
                    f"{where}: STATUS {status:#x} with FSW_BUSY after the outcome")
        self.expect(env.freq.current_sp == sp,
                    f"{where}: the PHY clocks SP{env.freq.current_sp}, expected SP{sp}")
        self.expect(int(self.dut.phy_freq_req.value) == 0,
                    f"{where}: phy_freq_req high after the outcome")
        taps = self.ca_outputs()
        self.expect(taps == self.ca_taps[sp],
                    f"{where}: CA delay outputs {taps}, expected SP{sp} "
                    f"{self.ca_taps[sp]}")

    def check_slots(self, fields, where):
        for slot in (0, 1):
            sp, valid = self.slots[slot]
            self.expect(fields[f"slot{slot}_valid"] == valid,
                        f"{where}: SLOT{slot}_VALID {int(fields[f'slot{slot}_valid'])}, "
                        f"expected {int(valid)}")
            if valid and fields[f"slot{slot}_valid"]:
                self.expect(fields[f"slot{slot}_sp"] == sp,
                            f"{where}: SLOT{slot}_SP {fields[f'slot{slot}_sp']}, "
                            f"expected {sp}")
        self.expect(fields["op_slot"] == self.op_slot,
                    f"{where}: OP_SLOT {fields['op_slot']}, expected {self.op_slot}")

        # The devices must agree with the slot record
        for channel, device in enumerate(self.env.devices):
            for rank in range(device.rank_count):
                operating = device.ranks[rank].fsp_op
                self.expect(operating == self.op_slot,
                            f"{where}: channel {channel} rank {rank} operates "
                            f"slot {operating}, expected {self.op_slot}")
                for slot in (0, 1):
                    sp, valid = self.slots[slot]
                    if valid:
                        held = device.slot_holds(rank, slot)
                        self.expect(held == sp,
                                    f"{where}: channel {channel} rank {rank} slot "
                                    f"{slot} holds SP{held}, expected SP{sp}")

    async def take_irq(self, bits, where):
        env = self.env
        raised = await env.read_reg(tb.REG_IRQ_STATUS) & SWITCH_IRQS
        self.expect(raised == bits, f"{where}: switch bits of IRQ_STATUS "
                    f"{raised:#x}, expected {bits:#x}")
        if bits:
            self.expect(int(self.dut.irq.value) == 1,
                        f"{where}: irq low with IRQ_STATUS {raised:#x} enabled")
        await env.write_reg(tb.REG_IRQ_STATUS, SWITCH_IRQS)
        await ClockCycles(self.dut.clk, 2)
        self.expect(int(self.dut.irq.value) == 0, f"{where}: irq high after W1C")

    def check_models(self, where):
        """Attribute new model errors to the step that just ran."""
        for channel, phy in enumerate(self.env.phys):
            errors = phy.errors
            if len(errors) > self.device_errors[channel]:
                for text in errors[self.device_errors[channel]:][:3]:
                    self.problem(f"{where}: {text}")
                self.device_errors[channel] = len(errors)
        model = self.env.model.errors
        if len(model) > self.model_errors:
            for text in model[self.model_errors:][:3]:
                self.problem(f"{where}: reference model: {text}")
            self.model_errors = len(model)
        freq = self.env.freq.errors
        if freq:
            for text in freq[:3]:
                self.problem(f"{where}: frequency model: {text}")
            freq.clear()

    def debts(self):
        now = self.now_ns()
        return [device.refresh_debt(rank, now) for device in self.env.devices
                for rank in range(device.rank_count)]

    def transactions(self):
        stats = self.env.model.stats
        return stats["reads"] + stats["writes"]

    def completed(self):
        return sum(port.completed_reads + port.completed_writes
                   for port in self.env.ports)

    async def check_progress(self, where, cycles=4000):
        """Traffic that is waiting must complete something after the outcome."""
        start = self.completed()
        for _ in range(cycles // 8):
            if self.completed() != start:
                return
            if all(port.idle() for port in self.env.ports):
                return
            await ClockCycles(self.dut.clk, 8)
        stuck = [port.outstanding() for port in self.env.ports]
        self.problem(f"{where}: no AXI transaction completed in {cycles} cycles "
                     f"after the outcome, (writes, reads) outstanding {stuck}")

    def trim_commands(self):
        cut = self.now_ns() - 2000
        self.commands = [c for c in self.commands if c[0] >= cut]

    # -------------------------------------------------------------------------
    # Random choices
    # -------------------------------------------------------------------------
    def fast_behaviour(self):
        return FreqBehaviour(ack_delay=self.rng.randint(1, 3),
                             change_delay_ns=self.rng.randint(0, 30),
                             ready_delay_ns=self.rng.randint(10, 60))

    # A slow ready still lands before the READY time-out of more than
    # 256 ns from the acknowledge, but may end the handshake after tFC.
    def slow_behaviour(self):
        change = self.rng.randint(0, 40)
        return FreqBehaviour(ack_delay=self.rng.randint(1, 4),
                             change_delay_ns=change,
                             ready_delay_ns=self.rng.randint(150, 220) - change)

    def fault_behaviour(self, fault, old):
        rng = self.rng
        if fault == "no_ack":
            return FreqBehaviour(ack=False)
        if fault == "no_ready":
            return FreqBehaviour(ack_delay=rng.randint(1, 4),
                                 change=rng.random() < 0.6,
                                 change_delay_ns=rng.randint(0, 40),
                                 ready=False)
        if fault == "late_ready":
            return FreqBehaviour(ack_delay=rng.randint(1, 4),
                                 late_ready_ns=rng.randint(0, 300),
                                 ready_delay_ns=rng.randint(10, 60))

        # The PHY stays on the old clock and reports it, which is the only
        # other tag that the PHY side of the handshake allows.
        return FreqBehaviour(ack_delay=rng.randint(1, 4), tag=old,
                             change_delay_ns=rng.randint(0, 40),
                             ready_delay_ns=rng.randint(10, 60))

    # -------------------------------------------------------------------------
    # Side injections during a switch
    # -------------------------------------------------------------------------
    async def refuse_while_busy(self, when, state):
        dut = self.dut
        if when == "early":
            await ClockCycles(dut.clk, self.rng.randint(2, 12))
        elif when == "slot":
            await self.slot_started.wait()
        else:
            await RisingEdge(dut.phy_freq_req)
        other = self.rng.choice(list(POINTS))
        state["started"] = True
        await self.env.request_switch(other)
        state["done"] = True

    async def heat_mid_switch(self, when, state):
        if when == "ack":
            await RisingEdge(self.dut.phy_freq_ack)
        else:
            await Timer(self.rng.randint(0, 1500), unit="ns")
        code = weighted(self.rng, MR4_CODES)
        channel = self.rng.choice((None, 0, 1))
        self.env.set_temperature(code, channel=channel)
        state["code"] = code

    def weather(self):
        code = weighted(self.rng, MR4_CODES)
        channel = self.rng.choice((None, 0, 1))
        rank = self.rng.choice((None, 0, 1))
        self.env.set_temperature(code, channel=channel, rank=rank)
        self.counts["mr4_changes"] += 1
        if self.dq:
            self.dq_weather()

    # -------------------------------------------------------------------------
    # One switch
    # -------------------------------------------------------------------------
    async def switch(self, index, target=None, fault=None, behaviour=None):
        env = self.env
        rng = self.rng
        old = self.sp
        if target is None:
            target = rng.choice(await self.targets())
        training = self.trains(target)
        dq_training = self.dq_trains(target)

        # Faults are injected only into switches that do not train
        if training or dq_training:
            fault = "none"
            behaviour = None
        elif fault is None:
            fault = weighted(rng, FAULTS)
        slot = 1 - self.op_slot
        where = (f"switch {index} SP{old} to SP{target} {fault}"
                 + (f" training {self.kinds[target]} eyes" if training else "")
                 + (f" DQ training {self.dq_kinds[target]} eyes" if dq_training else ""))

        if fault in ZERO_FIELDS:
            field, _ = ZERO_FIELDS[fault]
            await env.set_switch_timeouts(**dict(TIMEOUTS, **{field: 0}))
        if training:
            self.expect_vrefs(target)
            self.announce_training(target)
        elif behaviour is None:
            if fault in HANDSHAKE_STEPS:
                behaviour = self.fault_behaviour(fault, old)
            elif rng.random() < 0.2:
                behaviour = self.slow_behaviour()
            else:
                behaviour = self.fast_behaviour()
        env.freq.queue.clear()
        if behaviour is not None:
            env.freq.plan(behaviour)
        dq_expected = None
        if dq_training:
            self.freeze_drift(True)
            dq_expected = self.dq_expected(target)
        osc_marks = [len(log) for log in self.osc]

        self.trim_commands()
        self.slot_started.clear()
        first_command = len(self.commands)
        first_request = len(env.freq.records)
        first_blackout = len(env.blackouts)

        self.log.info("%s: request, device refresh debts %s, MR4_STATUS %#06x",
                      where, self.debts(),
                      await env.read_reg(tb.REG_MR4_STATUS))
        await env.request_switch(target)
        t_written = self.now_ns()

        side = []
        busy = {}
        # A zero time-out may end the switch before the second request is
        # written, which then starts a switch of its own, so none is made.
        if fault not in ZERO_FIELDS and rng.random() < 0.12:
            busy["when"] = rng.choice(("early", "slot", "handshake"))
            side.append(cocotb.start_soon(self.refuse_while_busy(busy["when"], busy)))
        heat = {}
        if not training and rng.random() < 0.15:
            heat["when"] = "ack" if fault not in ZERO_FIELDS and rng.random() < 0.5 \
                else "time"
            side.append(cocotb.start_soon(self.heat_mid_switch(heat["when"], heat)))

        # Counted apart from the other problems so that it cannot hide them
        first = await env.read_reg(tb.REG_FSW_STATUS)
        if not first & tb.FSW_BUSY:
            later = await env.read_reg(tb.REG_FSW_STATUS)
            self.log.error("%s: FSW_STATUS %#010x in the APB read right after "
                           "the request, %#010x in the next", where, first, later)
            self.counts["busy_low_after_request"] += 1
        word = await env.wait_switch(limit=200_000, poll=8)
        if busy.get("started") and not busy.get("done"):
            self.problem(f"{where}: the second request was still being written "
                         "at the outcome")
            await side[0]
        for task in side:
            if not task.done():
                task.cancel()
        if "code" in heat:
            self.counts["mr4_mid_switch"] += 1
        fields = tb.fsw_status_fields(word)
        if fields["fatal"]:
            raise AssertionError(f"seed {self.seed} {where}: FATAL, FSW_STATUS "
                                 f"{word:#010x}, step {fields['fatal_step']}")

        refused = busy.get("done", False)
        if refused:
            self.counts["refused_busy"] += 1
        if training:
            self.counts["trainings_while_busy_refused"] += int(refused)
        commands = self.commands[first_command:]
        records = env.freq.records[first_request:]
        blackouts = env.blackouts[first_blackout:]
        info = {"old": old, "target": target, "slot": slot, "fault": fault,
                "behaviour": behaviour, "t_written": t_written,
                "dq_training": dq_training, "osc_marks": osc_marks,
                "commands": commands,
                "records": records, "blackouts": blackouts, "where": where,
                "word": word,
                "mr4_status": await env.read_reg(tb.REG_MR4_STATUS)}

        # Training outcome, which may refuse the switch
        outcome = None
        if training:
            outcome = await self.check_training(fields, info)
        elif any(c[2] == "CBTENTER" for c in commands):
            self.problem(f"{where}: CBT session in a switch to SP{target} with "
                         f"NEEDS {self.needs:#x} and TRAINED set")
        failed = outcome == "failed"

        # Status common to every outcome
        self.expect(fields["last_target"] == target,
                    f"{where}: LAST_TARGET {fields['last_target']}")
        self.expect(fields["refused"] == (refused or failed),
                    f"{where}: REFUSED {int(fields['refused'])}, a refused request "
                    f"{'was' if refused else 'was not'} made while busy, training "
                    f"{'failed' if failed else 'did not fail'}")
        if failed:
            self.expect(not (fields["done"] or fields["aborted"]),
                        f"{where}: FSW_STATUS {word:#010x} after a failed "
                        "training, expected REFUSED alone")
        else:
            self.expect(fields["done"] != fields["aborted"],
                        f"{where}: FSW_STATUS {word:#010x}, expected DONE or "
                        "ABORTED")

        dq_failed = False
        if outcome == "incomplete":
            self.resync(fields)
        elif failed:
            pass
        elif dq_training:
            dq_failed = await self.check_dq_outcome(fields, info, dq_expected)
        elif fields["done"]:
            await self.check_done(fields, info)
        elif fields["aborted"]:
            self.check_aborted(fields, info)
        if self.dq:
            await self.check_dq_irqs(dq_failed, where)
        if dq_training:
            self.freeze_drift(False)
        if failed:
            irq = tb.IRQ_FSW_REFUSED
        else:
            irq = tb.IRQ_FSW_DONE if fields["done"] else tb.IRQ_FSW_ABORT
        await self.take_irq(irq | (tb.IRQ_FSW_REFUSED if refused else 0), where)
        await self.check_running(self.sp, where)
        self.check_slots(fields, where)

        if fault in ZERO_FIELDS:
            await env.set_switch_timeouts(**TIMEOUTS)
        env.freq.queue.clear()
        await self.check_progress(where)
        self.check_models(where)

    # -------------------------------------------------------------------------
    # Training outcome
    # -------------------------------------------------------------------------
    async def check_training(self, fields, info):
        """Results, interrupts and command stream of the training that a
        switch ran first. Returns "trained", "failed" or "incomplete", and
        leaves the switch's own commands and requests in info."""
        env = self.env
        old, target, slot = info["old"], info["target"], info["slot"]
        where = info["where"]
        commands = info["commands"]
        outcomes = self.outcomes[target]
        failing = any(outcome.failed for outcome in outcomes)
        self.counts["trainings"] += 1
        exits = [c[0] for c in commands if c[2] == "CBTEXIT"]
        if not exits or fields["aborted"]:
            self.problem(f"{where}: FSW_STATUS {info['word']:#010x}, "
                         f"{len(exits)} CBTEXIT commands, training not ended")
            results = await env.read_training(target)
            for index, (channel, rank) in enumerate(INDICES):
                if not results[index]["trained"]:
                    env.expect_trained_vref(target, channel, rank, None)
                    self.set_vref(target, channel, rank, None)
            await env.write_reg(tb.REG_IRQ_STATUS, TRAINING_IRQS)
            return "incomplete"
        last_exit = max(exits)

        # Rank 1 may be left untouched once a rank 0 has failed
        results = await env.read_training(target)
        skippable = any(outcomes[2 * channel].failed for channel in range(2))
        skipped = set()
        for index, (channel, rank) in enumerate(INDICES):
            outcome, result = outcomes[index], results[index]
            label = f"{where}: index {index}"
            if rank == 1 and skippable and not (result["trained"]
                                                or result["failed"]):
                skipped.add((channel, rank))
                continue
            if outcome.failed:
                self.expect(result["failed"] and not result["trained"],
                            f"{label} expected FAILED, flags {result}")
                continue
            want = (outcome.tap, outcome.vref, outcome.width, True, False)
            have = (result["tap"], result["vref"], result["width"],
                    result["trained"], result["failed"])
            self.expect(have == want, f"{label} (tap, vref, width, trained, "
                        f"failed) {have}, reference {want}")

        status = tb.cat_status_fields(await env.read_reg(tb.REG_CAT_STATUS))
        self.expect(not status["busy"] and status["target"] == target,
                    f"{where}: CAT_STATUS {status} at the outcome")
        raised = await env.read_reg(tb.REG_IRQ_STATUS) & TRAINING_IRQS
        want_irq = tb.IRQ_CAT_FAIL if failing else tb.IRQ_CAT_DONE
        self.expect(raised == want_irq, f"{where}: training bits of IRQ_STATUS "
                    f"{raised:#x}, expected {want_irq:#x}")
        await env.write_reg(tb.REG_IRQ_STATUS, TRAINING_IRQS)

        # Slot write at the old clock before CBT, chosen code after it
        for channel, rank in INDICES:
            stream = [c for c in commands if c[1] == channel]
            label = f"{where}: channel {channel} rank {rank}"
            enters = [i for i, c in enumerate(stream) if c[2] == "CBTENTER"]
            if not self.expect(enters, f"{label} channel never entered CBT"):
                continue
            before = [(c[4], c[5]) for c in stream[:enters[0]]
                      if c[2] == "MRW" and c[3] == rank]
            selects = [i for i, pair in enumerate(before) if pair[0] == FSP_WR]
            want = slot_write(target, slot, rank,
                              vref_dq=self.dq_code(target, channel, rank))
            got = [before[selects[-1]]] + sorted(before[selects[-1] + 1:]) \
                if selects else before
            self.expect(got == [want[0]] + sorted(want[1:]),
                        f"{label} MRWs before CBTENTER {before}, expected {want} "
                        "in any order after FSP_WR")
            late = [c for c in stream if c[0] <= last_exit and c[6] == target]
            if rank == 0:
                self.expect(not late, f"{label} {late[:1]} at the target's "
                            "clock during training")
            if (channel, rank) in skipped:
                continue
            rank_exits = [i for i, c in enumerate(stream)
                          if c[2] == "CBTEXIT" and c[3] == rank]
            if not self.expect(rank_exits, f"{label} never left CBT"):
                continue
            after = [c for c in stream[rank_exits[-1] + 1:]
                     if c[2] == "MRW" and c[3] == rank]
            wrote = bool(after) and after[0][4] == FIELD["VREF_CA"]
            outcome = outcomes[2 * channel + rank]
            if outcome.failed:
                self.expect(not wrote, f"{label} failed and still had VREF_CA "
                            "written")
            else:
                shown = after[0][5] if wrote else None
                self.expect(shown == outcome.vref, f"{label} VREF_CA after "
                            f"CBTEXIT {shown}, reference {outcome.vref}, MRWs "
                            f"after it {[(c[4], c[5]) for c in after[:4]]}, "
                            f"FLAGS {results[2 * channel + rank]}")

        # Session requests alternate between the target and the old point
        records = info["records"]
        sessions = [r["sp"] for r in records if r["t_req"] < last_exit]
        pairs = len(sessions) // 2
        self.expect(sessions and sessions == [target, old] * pairs,
                    f"{where}: session frequency requests {sessions}")
        self.counts["training_sessions"] += pairs
        self.slots[slot] = (target, True)

        # A failed training refuses the switch and clears USABLE
        trained = [(channel, rank) for index, (channel, rank) in enumerate(INDICES)
                   if not outcomes[index].failed and (channel, rank) not in skipped]
        taps = list(self.ca_taps[target])
        for channel, rank in INDICES:
            if (channel, rank) not in trained:
                self.set_vref(target, channel, rank, None)
        for channel, rank in trained:
            outcome = outcomes[2 * channel + rank]
            self.set_vref(target, channel, rank, outcome.vref)
            taps[2 * channel + rank] = outcome.tap
        self.ca_taps[target] = tuple(taps)
        for channel, rank in skipped:
            env.expect_trained_vref(target, channel, rank, None)
        if failing:
            self.counts["training_failures"] += 1
            usable = await env.read_usable()
            want = self.usable & ~(1 << target)
            self.expect(usable == want, f"{where}: USABLE {usable:#x} after a "
                        f"failed training, expected {want:#x}")
            self.usable = want
            env.fsw_usable = want
            late = [r["sp"] for r in records if r["t_req"] >= last_exit]
            fspop = [c for c in commands if c[2] == "MRW" and c[4] == FSP_OP]
            self.expect(not late and not fspop,
                        f"{where}: requests {late} and {len(fspop)} FSP-OP writes "
                        "after a failed training")
            self.log.info("%s: training failed, switch refused, USABLE %#x",
                          where, usable)
            return "failed"

        self.trained.add(target)
        firsts = {}
        for c in commands:
            if c[0] > last_exit and c[2] == "MRW" and c[4] == FSP_WR:
                firsts.setdefault((c[1], c[3]), c[0])
        info["commands"] = [
            c for c in commands if c[0] > last_exit and not (
                c[2] == "MRW" and c[4] == FIELD["VREF_CA"]
                and c[0] < firsts.get((c[1], c[3]), float("inf")))]
        info["records"] = [r for r in records if r["t_req"] >= last_exit]
        self.log.info("%s: trained in %d sessions", where, pairs)
        return "trained"

    def trained_codes(self, sp):
        return any(key[0] == sp for key in self.vrefs)

    # The meter names the set point from the trained codes it was given, so
    # its slot contents are also compared with the slot write the test
    # expects, to keep a wrong code given to both from passing.
    def check_meter_slot(self, meter, target, slot, where):
        if self.trained_codes(target):
            self.counts["blackout_trained_slot"] += 1
        fields = [name for name in spec.MR_FIELDS if not (self.dq and name == "VREF_DQ")]
        for channel, rank in self.ranks():
            contents = self.env.meter.slots[channel, rank][slot]
            want = dict(pair for pair in self.slot_write(target, slot, channel, rank)[1:]
                        if pair[0] in [FIELD[name] for name in fields])
            got = {FIELD[name]: contents.get(name) for name in fields}
            self.expect(got == want, f"{where}: meter slot {slot} of channel "
                        f"{channel} rank {rank} holds {got}, expected {want}")
        self.expect(meter["tfc_ns"] == float(spec.tfc_ns(target)),
                    f"{where}: blackout tFC {meter['tfc_ns']} ns, SP{target} "
                    f"has {float(spec.tfc_ns(target))} ns")

    def resync(self, fields):
        """Take the slot record from FSW_STATUS after a reported problem,
        so that one fault is not reported again at every later switch."""
        for slot in (0, 1):
            valid = bool(fields[f"slot{slot}_valid"])
            self.slots[slot] = (fields[f"slot{slot}_sp"] if valid else None, valid)
        self.op_slot = fields["op_slot"]

    async def targets(self):
        """Usable set points to switch to."""
        return [sp for sp in POINTS
                if sp != self.sp and self.usable >> sp & 1]

    # -------------------------------------------------------------------------
    # Software recovery of trained set points
    # -------------------------------------------------------------------------
    def idle_points(self):
        """Set points that neither run nor sit in a slot record."""
        held = {sp for sp, valid in self.slots if valid}
        return [sp for sp in POINTS if sp != BOOT_SP and sp != self.sp
                and sp not in held]

    async def clear_results(self, sp):
        await self.env.write_reg(self.env.cat_register(sp, tb.CAT_FLAGS), 0)
        for channel, rank in INDICES:
            self.set_vref(sp, channel, rank, None)
        self.trained.discard(sp)

    async def recover(self, sp, restore):
        """A failed set point gets new eyes, then either the reference
        results written back or its results cleared so that it trains again."""
        env = self.env
        if restore:
            self.new_eyes(sp, "trainable")
            results = [{"tap": o.tap, "vref": o.vref, "width": o.width}
                       for o in self.outcomes[sp]]
            await env.restore_training(sp, results)
            for index, (channel, rank) in enumerate(INDICES):
                self.set_vref(sp, channel, rank, results[index]["vref"])
            self.ca_taps[sp] = tuple(result["tap"] for result in results)
            self.trained.add(sp)
            self.counts["restored"] += 1
        else:
            self.new_eyes(sp, weighted(self.rng, EYE_KINDS[1:]))
            await self.clear_results(sp)
            self.counts["cleared_to_retrain"] += 1
        await env.set_needs(self.needs)
        if self.dq and self.dq_kinds[sp] == "closed":
            self.new_dq_eyes(sp, "trainable")
        self.usable |= 1 << sp
        await env.set_usable(self.usable)
        self.log.info("SP%d %s, USABLE %#x", sp,
                      "restored" if restore else "cleared to train again",
                      self.usable)

    async def retrain(self, sp):
        self.new_eyes(sp, weighted(self.rng, EYE_KINDS[1:]))
        await self.clear_results(sp)
        await self.env.set_needs(self.needs)
        self.counts["eyes_changed"] += 1
        if self.dq and self.rng.random() < 0.5:
            self.new_dq_eyes(sp, weighted(self.rng, DQ_KINDS))
            self.dq_valid.discard(sp)
            await self.write_dq_status()
            self.counts["dq_eyes_changed"] += 1
        self.log.info("SP%d given %s eyes and its results cleared", sp,
                      self.kinds[sp])

    async def software(self):
        rng = self.rng
        idle = self.idle_points()
        failed = [sp for sp in idle if not self.usable >> sp & 1]
        trained = [sp for sp in idle if sp in self.trained]
        if failed and rng.random() < RESTORE_SHARE:
            await self.recover(rng.choice(failed), rng.random() < 0.5)
        elif trained and rng.random() < RETRAIN_SHARE:
            await self.retrain(rng.choice(trained))

    # -------------------------------------------------------------------------
    # Outcome checks
    # -------------------------------------------------------------------------
    def mrws(self, commands, channel, rank):
        return [c for c in commands
                if c[2] == "MRW" and c[1] == channel and c[3] == rank]

    def ranks(self):
        return [(channel, rank) for channel, device in enumerate(self.env.devices)
                for rank in range(device.rank_count)]

    def quiet(self, commands, start, end, where, allow_fspop):
        for time, channel, name, rank, mrf, _, _ in commands:
            if not start < time < end:
                continue
            if allow_fspop and name == "MRW" and mrf == FSP_OP:
                continue
            self.problem(f"{where}: {name} to channel {channel} rank {rank} at "
                         f"{time:.1f} ns, inside the quiet window {start:.1f} "
                         f"to {end:.1f} ns")
            return

    def slot_time(self, info):
        """ns from the request to the last slot MRW, as a lower bound."""
        times = [c[0] for c in info["commands"]
                 if c[2] == "MRW" and c[4] != FSP_OP]
        return (max(times) - info["t_written"]) if times else None

    async def check_done(self, fields, info):
        old, target, slot = info["old"], info["target"], info["slot"]
        where = info["where"]
        fault = info["fault"]
        commands = info["commands"]
        self.counts["done"] += 1
        self.sp = target
        self.op_slot = slot
        self.slots[slot] = (target, True)
        if fault in HANDSHAKE_STEPS:
            self.problem(f"{where}: DONE although the PHY handshake failed, "
                         f"{info['behaviour']}")
        if fault == "zero_mrw":
            # A zero field times out at the first tick, so a slot write that
            # completed must have fitted inside one tick
            span = self.slot_time(info)
            slack = 4 * period_ns(old)
            self.expect(span is not None and span <= TICK_NS + slack,
                        f"{where}: DONE with MRW time-out 0 after a slot write "
                        f"of {span} ns")
        if fault in ZERO_FIELDS:
            self.counts[f"{fault}_done"] += 1

        # Slot write and FSP-OP at the old clock. The MRWs of a DQ training
        # follow at the target's clock.
        for channel, rank in self.ranks():
            seen = self.mrws(commands, channel, rank)
            want = self.slot_write(target, slot, channel, rank) + [(FSP_OP, slot)]
            if info["dq_training"]:
                seen = seen[:len(want)]
            pairs = [(c[4], c[5]) for c in seen]
            label = f"{where}: channel {channel} rank {rank}"
            self.expect(pairs == want, f"{label} MRWs {pairs}, expected {want}")
            clocks = {c[6] for c in seen}
            self.expect(clocks <= {old}, f"{label} MRWs sent at SP{sorted(clocks)}")

        # Handshake
        requested = [r["sp"] for r in info["records"]]
        self.expect(requested == [target],
                    f"{where}: frequency requests {requested}, expected [{target}]")
        record = info["records"][0] if info["records"] else None

        # No command from the first FSP-OP write until tFC and the ready
        fspops = [c[0] for c in commands if c[2] == "MRW" and c[4] == FSP_OP]
        if fspops and record is not None and record["t_ready"] is not None:
            end = max(max(fspops) + float(spec.tfc_ns(target)), record["t_ready"])
            self.quiet(commands, min(fspops), end, where, allow_fspop=True)

        # A training switch is outside the blackout target
        if info["dq_training"]:
            self.counts["dq_training_switches"] += 1
            return

        # Blackout
        blackouts = info["blackouts"]
        if not self.expect(len(blackouts) == 1,
                           f"{where}: {len(blackouts)} blackout records"):
            return
        meter = blackouts[0]
        for _ in range(500):
            if meter["t_end"] is not None:
                break
            await ClockCycles(self.dut.clk, 8)
        self.expect((meter["old_sp"], meter["new_sp"]) == (old, target),
                    f"{where}: blackout record SP{meter['old_sp']} to "
                    f"SP{meter['new_sp']}")
        self.check_meter_slot(meter, target, slot, where)
        edges = meter["edges_outside_tfc"]
        if not self.expect(edges is not None, f"{where}: no ACT, RD or WR in "
                           f"4,000 cycles after the resume, {meter}"):
            return
        within = record is not None and record["t_ready"] is not None and \
            record["t_ready"] <= meter["t_fspop"] + meter["tfc_ns"]
        if within:
            pair = (old, target)
            self.worst[pair] = max(edges, self.worst.get(pair, 0))
            self.expect(edges <= EDGE_LIMIT,
                        f"{where}: {edges} blackout edges outside tFC, limit "
                        f"{EDGE_LIMIT}, handshake {info['behaviour']}")
        else:
            self.unbounded += 1
        self.log.info("%s: DONE, %s of %s blackout edges outside tFC%s", where,
                      edges, meter["edges_total"],
                      "" if within else " (handshake past tFC)")

    # -------------------------------------------------------------------------
    # DQ training outcome
    # -------------------------------------------------------------------------
    async def check_dq_outcome(self, fields, info, expected):
        """A switch that DQ-trains its target: DONE with the rule's results,
        or a second failure that returns by the abort path. Returns True for
        a failure."""
        env = self.env
        old, target, slot = info["old"], info["target"], info["slot"]
        where = info["where"]
        commands = info["commands"]
        self.counts["dq_trainings"] += 1
        failing = any(result is None for result in expected.values())
        if failing:
            self.expect(fields["aborted"] and not fields["done"],
                        f"{where}: FSW_STATUS {info['word']:#010x} after a DQ training "
                        "that fails, expected ABORTED")
        else:
            self.expect(fields["done"] and not fields["aborted"],
                        f"{where}: FSW_STATUS {info['word']:#010x} after a DQ training "
                        "that passes, expected DONE")
        if fields["done"]:
            await self.check_done(fields, info)
            if not failing:
                await self.check_dq_results(target, info, expected)
            return False
        if not fields["aborted"]:
            return False

        # Second failure and the return
        self.counts["dq_training_failures"] += 1
        self.counts["aborted"] += 1
        self.expect((fields["abort_step"], fields["abort_cause"]) == (
            tb.ABORT_STEP_DQT, tb.ABORT_CAUSE_DQT),
            f"{where}: ABORT_STEP {fields['abort_step']} ABORT_CAUSE "
            f"{fields['abort_cause']} after a failed DQ training")
        usable = await env.read_usable()
        want = self.usable & ~(1 << target)
        self.expect(usable == want, f"{where}: USABLE {usable:#x} after a failed "
                    f"DQ training, expected {want:#x}")
        self.usable = want
        env.fsw_usable = want
        log = await env.read_dqt_fail_log()
        self.expect(log["valid"] and (log["sp"], log["step"], log["retry"]) == (
            target, dqeye.STEP_READ, 1), f"{where}: DQT_FAIL_LOG {log}, expected "
            f"SP{target} read eye repeat")
        status = await env.read_dqt_status()
        self.expect(not status["valid"] >> target & 1 and not status["stale"],
                    f"{where}: DQT_STATUS {status} after a failed DQ training")
        requested = [r["sp"] for r in info["records"]]
        want = [target, RECOVERY] + ([old] if old != RECOVERY else [])
        self.expect(requested == want,
                    f"{where}: frequency requests {requested}, expected {want}")
        for channel, rank in self.ranks():
            seen = self.mrws(commands, channel, rank)
            want_slot = self.slot_write(target, slot, channel, rank)
            pairs = [(c[4], c[5]) for c in seen]
            label = f"{where}: channel {channel} rank {rank}"
            self.expect(pairs[:len(want_slot)] == want_slot,
                        f"{label} slot MRWs {pairs[:len(want_slot)]}, expected {want_slot}")
            fspop = [(c[5], c[6]) for c in seen if c[4] == FSP_OP]
            self.expect(fspop == [(slot, old), (1 - slot, RECOVERY)],
                        f"{label} FSP-OP writes (slot, clock) {fspop}, expected "
                        f"{[(slot, old), (1 - slot, RECOVERY)]}")
        self.slots[slot] = (target, True)
        self.log.info("%s: DQ training failed twice, back at SP%d, USABLE %#x",
                      where, old, usable)
        return True

    async def check_dq_results(self, target, info, expected):
        env = self.env
        where = info["where"]
        results = await env.read_dq_results(target)
        for index, (channel, rank) in enumerate(INDICES):
            read, write = expected[channel, rank]
            got = results[index]
            label = f"{where}: DQ results of channel {channel} rank {rank}"
            edges = [edge.edge for edge in self.dq_lanes[target, channel, rank]["level"]]
            self.expect(all(edge - 1 <= value <= edge for value, edge in
                            zip(got["wl"], edges)),
                        f"{label} leveling {got['wl']}, edges {edges}")
            want = ([lane.delay for lane in read], [lane.vref for lane in read])
            self.expect((got["rd"], got["rd_vref"]) == want,
                        f"{label} read {(got['rd'], got['rd_vref'])}, rule {want}")
            self.expect((got["wr"], got["vref_dq"]) == (write.delays, write.vref),
                        f"{label} write {(got['wr'], got['vref_dq'])}, rule "
                        f"{(write.delays, write.vref)}")
            counts = {entry[3] for entry in self.osc[channel][info["osc_marks"][channel]:]
                      if entry[1] == rank}
            self.expect(got["baseline"] in counts,
                        f"{label} baseline {got['baseline']}, device counts {counts}")
            self.expect(env.devices[channel].vref_dq(rank) == write.vref,
                        f"{label} device VREF(DQ) {env.devices[channel].vref_dq(rank)}, "
                        f"rule {write.vref}")
            self.dq_codes[target, channel, rank] = write.vref
        self.dq_valid.add(target)
        status = await env.read_dqt_status()
        mask = sum(1 << sp for sp in self.dq_valid)
        self.expect(status == {"valid": mask, "stale": 0},
                    f"{where}: DQT_STATUS {status}, expected VALID {mask:#x}")

    async def check_dq_irqs(self, failed, where):
        env = self.env
        raised = await env.read_reg(tb.REG_IRQ_STATUS) & DQ_IRQS
        want = tb.IRQ_DQT_FAIL if failed else 0
        self.expect(raised == want, f"{where}: DQ bits of IRQ_STATUS {raised:#x}, "
                    f"expected {want:#x}")
        if raised:
            await env.write_reg(tb.REG_IRQ_STATUS, raised)

    def check_aborted(self, fields, info):
        old, target, slot = info["old"], info["target"], info["slot"]
        where = info["where"]
        fault = info["fault"]
        commands = info["commands"]
        step, cause = fields["abort_step"], fields["abort_cause"]
        moved = [c for c in commands
                 if c[2] == "MRW" and c[4] == FSP_OP and c[5] == slot]
        after = bool(moved)
        self.counts[f"aborted_step{step}_{'after' if after else 'before'}"] += 1
        self.counts["aborted"] += 1

        # The injected fault decides the step, and only a fault may abort
        if fault in HANDSHAKE_STEPS:
            want = HANDSHAKE_STEPS[fault]
        elif fault in ZERO_FIELDS:
            want = (ZERO_FIELDS[fault][1], tb.ABORT_CAUSE_TIMEOUT)
            self.counts[f"{fault}_aborted"] += 1
        else:
            want = None
        if want is None:
            self.problem(f"{where}: ABORTED at step {step} cause {cause} with "
                         f"no fault injected, handshake {info['behaviour']}, "
                         f"device refresh debts {self.debts()}, MR4_STATUS "
                         f"{info['mr4_status']:#06x}")
        else:
            self.expect((step, cause) == want,
                        f"{where}: ABORT_STEP {step} ABORT_CAUSE {cause}, "
                        f"expected {want[0]} and {want[1]}")
        if step != tb.ABORT_STEP_DRAIN:
            self.expect(after == (step > tb.ABORT_STEP_DRAIN),
                        f"{where}: abort at step {step} with "
                        f"{'an' if after else 'no'} FSP-OP write to the new slot")

        # Time-out windows of the failing handshake step
        records = info["records"]
        if fault in HANDSHAKE_STEPS and records:
            self.check_window(fault, records[0], old, target, where)
        if fault == "zero_mrw" and step == tb.ABORT_STEP_MRW:
            span = self.slot_time(info)
            slack = 4 * period_ns(old)
            self.expect(span is None or span <= TICK_NS + slack,
                        f"{where}: slot MRWs ran {span} ns after the request, "
                        f"past the first tick of a zero MRW time-out")

        # Slot writes
        written = {}
        for channel, rank in self.ranks():
            seen = self.mrws(commands, channel, rank)
            pairs = [(c[4], c[5]) for c in seen]
            want_slot = self.slot_write(target, slot, channel, rank)
            label = f"{where}: channel {channel} rank {rank}"
            written[channel, rank] = min(len(pairs), len(want_slot))
            if not after:
                self.expect(pairs == want_slot[:len(pairs)],
                            f"{label} MRWs {pairs}, expected a prefix of {want_slot}")
                continue
            tail = pairs[len(want_slot):]
            self.expect(pairs[:len(want_slot)] == want_slot,
                        f"{label} slot MRWs {pairs[:len(want_slot)]}, "
                        f"expected {want_slot}")
            self.expect(tail in ([(FSP_OP, slot), (FSP_OP, 1 - slot)],
                                 [(FSP_OP, 1 - slot)]),
                        f"{label} FSP-OP MRWs {tail}, expected a write-back "
                        f"to slot {1 - slot}")
            for command in seen[len(want_slot):]:
                back = command[5] == 1 - slot
                clock = RECOVERY if back else old
                self.expect(command[6] == clock,
                            f"{label} FSP_OP={command[5]} at {command[0]:.1f} ns "
                            f"sent at SP{command[6]}, expected SP{clock}")
        complete = all(count == len(slot_write(target, slot, 0))
                       for count in written.values())
        if step > tb.ABORT_STEP_MRW:
            self.expect(complete, f"{where}: slot MRWs per rank "
                        f"{sorted(written.values())} before a step {step} abort")
        # The slot reads invalid from the start of step 1, whether or not a
        # slot MRW went out before the time-out
        if complete:
            self.slots[slot] = (target, True)
        else:
            self.slots[slot] = (None, False)

        # Requests and quiet windows
        requested = [r["sp"] for r in records]
        if not after:
            self.expect(requested == [], f"{where}: frequency requests {requested} "
                        "in an abort before FSP-OP")
            self.expect(info["blackouts"] == [],
                        f"{where}: FSP-OP changes {info['blackouts']}")
        else:
            still = fault in ("no_ack", "wrong_tag") or step == tb.ABORT_STEP_DRAIN
            want = [target] if step > tb.ABORT_STEP_DRAIN else []
            if not (old == RECOVERY and still):
                want.append(RECOVERY)
            if old != RECOVERY:
                want.append(old)
            self.expect(requested == want,
                        f"{where}: frequency requests {requested}, expected {want}")
            backs = [c[0] for c in commands
                     if c[2] == "MRW" and c[4] == FSP_OP and c[5] == 1 - slot]
            readies = [r["t_ready"] for r in records[1:] if r["t_ready"] is not None]
            if backs:
                end = max([max(backs) + float(spec.tfc_ns(RECOVERY))] + readies)
                self.quiet(commands, min(c[0] for c in moved), end, where,
                           allow_fspop=True)
        self.log.info("%s: ABORTED at step %d cause %d, FSW_STATUS %#010x, "
                      "requests %s, slot MRWs per rank %s", where, step, cause,
                      info["word"], requested, sorted(written.values()))

    def check_window(self, fault, record, old, target, where):
        """Withdrawal inside the window that the failing field gives."""
        if record["t_withdraw"] is None:
            self.problem(f"{where}: request never withdrawn {record}")
            return
        slack = 4 * max(period_ns(old), period_ns(target))
        if fault == "no_ack":
            field = TIMEOUTS["ack"]
            span = record["t_withdraw"] - record["t_req"]
            high = TICK_NS * (field + 1) + slack
        else:
            field = TIMEOUTS["ready"]
            if record["t_ack"] is None:
                self.problem(f"{where}: request not acknowledged {record}")
                return

            # The time base counts the shorter period from the acknowledge,
            # so a slow clock in that window stretches the time-out.
            stretch = max(period_ns(old), period_ns(target)) / \
                min(period_ns(old), period_ns(target))
            span = record["t_withdraw"] - record["t_ack"]
            high = TICK_NS * (field + 1) * stretch + slack
        low = TICK_NS * field - slack
        self.expect(low < span <= high,
                    f"{where}: request withdrawn {span:.1f} ns into the step, "
                    f"field {field} allows {low:.1f} to {high:.1f} ns")

    # -------------------------------------------------------------------------
    # Requests that must be refused or finish at once
    # -------------------------------------------------------------------------
    async def refuse_unusable(self, index):
        env = self.env
        failed = [sp for sp in POINTS if not self.usable >> sp & 1]
        if failed and self.rng.random() < 0.7:
            target = self.rng.choice(failed)
            where = f"request {index} for SP{target} after its training failed"
            self.counts["refused_after_failure"] += 1
        else:
            target = self.rng.choice([sp for sp in POINTS if sp != self.sp])
            where = f"request {index} for unusable SP{target}"
        before = await env.read_reg(tb.REG_FSW_STATUS)
        first_command = len(self.commands)
        first_request = len(env.freq.records)
        await env.set_usable(self.usable & ~(1 << target))
        await env.request_switch(target)
        await ClockCycles(self.dut.clk, 40)
        word = await env.read_reg(tb.REG_FSW_STATUS)
        self.expect(word == before | tb.FSW_REFUSED,
                    f"{where}: FSW_STATUS {word:#010x}, expected "
                    f"{before | tb.FSW_REFUSED:#010x}")
        await self.take_irq(tb.IRQ_FSW_REFUSED, where)
        mrws = [c for c in self.commands[first_command:] if c[2] == "MRW"]
        self.expect(not mrws, f"{where}: MRWs {mrws[:3]} after a refused request")
        self.expect(len(env.freq.records) == first_request,
                    f"{where}: a refused request reached the PHY")
        sessions = [c for c in self.commands[first_command:]
                    if c[2] == "CBTENTER"]
        self.expect(not sessions, f"{where}: CBT after a refused request")
        await env.set_usable(self.usable)
        await self.check_running(self.sp, where)
        self.counts["refused_unusable"] += 1

    async def same_point(self, index):
        env = self.env
        where = f"request {index} for the running SP{self.sp}"
        first_command = len(self.commands)
        first_request = len(env.freq.records)
        await env.request_switch(self.sp)

        # The status lags the request by a few cycles, which the switch
        # path already reports, so this read waits for it to settle.
        await ClockCycles(self.dut.clk, 8)
        word = await env.wait_switch(limit=20_000, poll=4)
        fields = tb.fsw_status_fields(word)
        self.expect(fields["done"] and not (fields["aborted"] or fields["refused"])
                    and fields["last_target"] == self.sp,
                    f"{where}: FSW_STATUS {word:#010x}")
        await self.take_irq(tb.IRQ_FSW_DONE, where)
        mrws = [c for c in self.commands[first_command:] if c[2] == "MRW"]
        self.expect(not mrws, f"{where}: MRWs {mrws[:3]}")
        self.expect(len(env.freq.records) == first_request,
                    f"{where}: a request for the running set point reached the PHY")
        self.check_slots(fields, where)
        self.counts["same_point"] += 1

    # -------------------------------------------------------------------------
    # Run and figures
    # -------------------------------------------------------------------------
    async def run(self):
        rng = self.rng
        self.start_traffic()
        await Timer(2000, unit="ns")
        index = 0
        while self.counts["switches"] < self.switches:
            await Timer(rng.randint(300, 3000), unit="ns")
            if rng.random() < 0.2:
                self.weather()
            if self.training:
                await self.software()
            pick = rng.random()
            if pick < 0.05:
                await self.refuse_unusable(index)
            elif pick < 0.08 or not await self.targets():
                await self.same_point(index)
            else:
                await self.switch(index)
                self.counts["switches"] += 1
                self.log.info("progress: %d switches, %d done, %d aborted, %d "
                              "problems, %d transactions", self.counts["switches"],
                              self.counts["done"], self.counts["aborted"],
                              len(self.problems), self.transactions())
            index += 1
        await Timer(3000, unit="ns")
        await self.stop_traffic()
        self.check_models("end of run")

    def report_figures(self):
        if self.reported:
            return
        self.reported = True
        stats = self.env.model.stats
        prefix = self.name
        lines = [f"{prefix}_switches={self.counts['switches']}",
                 f"{prefix}_done={self.counts['done']}",
                 f"{prefix}_aborted={self.counts['aborted']}"]
        for step in range(1, 7):
            for side in ("before", "after"):
                count = self.counts[f"aborted_step{step}_{side}"]
                if count:
                    lines.append(f"{prefix}_aborts_step{step}_{side}_fspop={count}")
        for name in ("trainings", "training_sessions", "training_failures",
                     "dq_trainings", "dq_training_failures", "dq_training_switches",
                     "dq_eyes_changed", "drift_ramps",
                     "refused_after_failure", "restored", "cleared_to_retrain",
                     "eyes_changed",
                     "blackout_trained_slot",
                     "trainings_while_busy_refused",
                     "refused_busy", "refused_unusable", "same_point",
                     "mr4_changes", "mr4_mid_switch",
                     "busy_low_after_request"):
            lines.append(f"{prefix}_{name}={self.counts[name]}")
        for fault in ZERO_FIELDS:
            for outcome in ("aborted", "done"):
                lines.append(f"{prefix}_{fault}_{outcome}="
                             f"{self.counts[fault + '_' + outcome]}")
        for (old, new), edges in sorted(self.worst.items()):
            lines.append(f"{prefix}_blackout_sp{old}_sp{new}_worst_edges_outside_tfc"
                         f"={edges}")
        lines.append(f"{prefix}_done_past_tfc_unbounded={self.unbounded}")
        lines.append(f"{prefix}_transactions_checked={self.transactions()}")
        lines.append(f"{prefix}_lines_checked={stats['lines_checked']}")
        for line in lines:
            figures.report(line)

    async def finish(self):
        self.report_figures()
        await self.env.finish(drain=False)
        late = self.counts["busy_low_after_request"]
        assert not (late or self.problems), (
            f"FSW_STATUS.BUSY low in the read right after {late} of "
            f"{self.counts['switches']} requests; {len(self.problems)} other "
            "problems: " + "; ".join(self.problems[:8]))


async def stress(dut, name, seed, switches, ecc, training, dq=False):
    bench = Stress(dut, name, seed, switches, ecc, training, dq)

    # A bound checker that fires stops the simulator, and the figures of the
    # switches made so far are still recorded when the test is torn down.
    try:
        await bench.bring_up(watchdog=200_000 + 60_000 * switches)
        await bench.run()
        await bench.finish()
    finally:
        bench.report_figures()


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def stress_switch_short(dut):
    await stress(dut, "stress_switch_short", seed=501, switches=60, ecc=False,
                 training=False)


@cocotb.test()
async def stress_switch_short_ecc(dut):
    await stress(dut, "stress_switch_short_ecc", seed=502, switches=60, ecc=True,
                 training=False)


@cocotb.test()
async def stress_train_short(dut):
    await stress(dut, "stress_train_short", seed=502, switches=60, ecc=True,
                 training=True)


@cocotb.test()
async def stress_switch_long(dut):
    await stress(dut, "stress_switch_long", seed=503, switches=200, ecc=True,
                 training=True, dq=True)


# -----------------------------------------------------------------------------
# Long run, started by make stress outside the simulator
# -----------------------------------------------------------------------------
if not cocotb.is_simulation:
    import pytest
    from test_top import (  # noqa: F401
        DQ_TRAINING_CASES,
        params,
        run_top,
        runner,
    )

    # The drift target at its full length, 200 measurements at the default
    # interval, which takes hours of run time
    DRIFT_LONG = [
        ("test_dqtrain", "dqtrain_drift_tracking",  [], None),
        ("test_dqtrain", "dqtrain_drift_untracked", [], None),
    ]

    @pytest.mark.parametrize("case", params([
        ("test_stress", "stress_switch_long", [], None)]))
    def test_stress_long(runner, case):  # noqa: F811
        run_top(runner, case)

    @pytest.mark.parametrize("case", params(DRIFT_LONG))
    def test_drift_long(runner, case):  # noqa: F811
        run_top(runner, case)

    @pytest.mark.parametrize("case", params(DQ_TRAINING_CASES))
    def test_dq_training(runner, case):  # noqa: F811
        run_top(runner, case)
