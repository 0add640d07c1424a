# =============================================================================
# test_dqtrain.py : DQ training and drift tracking at the top
# =============================================================================

import os
import random
import time
from collections import Counter, namedtuple

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from pdm_tb import dqeye, figures, spec
from pdm_tb import env as tb
from pdm_tb.dqeye import ClosedLaneEye
from pdm_tb.env import TopEnv, run_random
from pdm_tb.lpddr4x import FIELD_NAMES
from test_train import Traffic

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
BOOT = 3
RANKS = 2
INDICES = [(channel, rank) for channel in range(2) for rank in range(RANKS)]
FIELD = {name: code for code, name in enumerate(FIELD_NAMES)}
MPC_DATA = ("RDDQ_CAL", "WR_FIFO", "RD_FIFO")

CFG = [dqeye.DQT_CFG0_RESET, dqeye.DQT_CFG1_RESET, dqeye.DQT_CFG2_RESET,
       dqeye.DQT_CFG3_RESET]
RUN = dqeye.RUN_DEFAULT
TPC = dqeye.tpc_for_run(RUN)
LIMIT_WIDE = 100
ABORT_STEP_DQT = 7
ABORT_CAUSE_DQT = 3
CODE_HOT = 7
RATE_HOT = 6
SP_MR_RANK = (0x30, 0x34)

# Leveling made long enough for the margin to run out at SP3 and the hot rate
LONG_LEVEL_CFG0 = 0x1010_FF4F
MARGIN_LEVEL = 40

ACCURACY_TARGET = 95.0
TRACK_MEASUREMENTS = 200
STEPS = ("leveling", "read", "write")

Command = namedtuple("Command", "cycle channel name rank mrf mrv clock")

# Progress lines of the long cases, every PDM_PROGRESS cycles (0 for none)
PROGRESS_CYCLES = int(os.environ.get("PDM_PROGRESS", "200000"))
PROGRESS_KINDS = ("RDDQ_CAL", "WR_FIFO", "RD_FIFO", "WR_LEV", "VREF_DQ", "REF",
                  "MRR", "OSC", "ACT", "RD", "WR")


def progress_kind(command):
    if command.name == "MRW" and command.mrf == FIELD["WR_LEV"]:
        return "WR_LEV"
    if command.name == "MRW" and command.mrf == FIELD["VREF_DQ"]:
        return "VREF_DQ"
    if command.name in ("REFPB", "REFAB"):
        return "REF"
    if command.name in ("OSC_START", "OSC_STOP"):
        return "OSC"
    return command.name


# -----------------------------------------------------------------------------
# DQ bench
# -----------------------------------------------------------------------------
class DqBench:
    def __init__(self, dut, case, seed=1, limit=6, boot=BOOT):
        self.dut = dut
        self.case = case
        self.boot = boot
        self.env = TopEnv(dut, sp=boot, seed=seed, dq=True)
        self.log = self.env.log
        self.rng = random.Random(seed)
        self.sp = boot
        self.cfg = list(CFG)
        self.margin = None
        self.limit = [LIMIT_WIDE] * 4
        self.drift_en = True
        self.lanes = {}
        self.commands = []
        self.osc = [[], []]
        self.problems = []
        self.figures = []
        self.hits = Counter()
        self.totals = Counter()
        self.track = None
        self.baselines = {}
        self.run = RUN
        self.tpc = TPC
        self.interval = None
        self.traffic = Traffic(self.env, seed, limit)

    # -------------------------------------------------------------------------
    # Lanes and their expected results
    # -------------------------------------------------------------------------
    @property
    def read_sweep(self):
        return dqeye.read_sweep(*self.cfg[:3])

    @property
    def write_sweep(self):
        return dqeye.write_sweep(*self.cfg[:3])

    @property
    def level_cfg(self):
        return dqeye.LevelConfig.from_register(self.cfg[0])

    def set_lanes(self, sp, channel, rank, read, write, level):
        self.lanes[sp, channel, rank] = {"read": read, "write": write, "level": level}
        self.env.set_dq_eyes(sp, channel, rank, read, write, level)

    def draw_lanes(self, sp, fits=None):
        """Lanes of the family that the rule trains, for every index."""
        for channel, rank in INDICES:
            read, write, level = dqeye.trainable_lanes(self.rng, self.read_sweep,
                                                       self.write_sweep, fits)
            self.set_lanes(sp, channel, rank, read, write, level)

    def share_write_eyes(self, sp):
        """Channel 1 takes the write eyes of channel 0, so that one MR_RANK
        VREF_DQ code per rank fits both channels."""
        for rank in range(RANKS):
            lanes = self.lanes[sp, 1, rank]
            self.set_lanes(sp, 1, rank, lanes["read"], self.lanes[sp, 0, rank]["write"],
                           lanes["level"])

    def close_lanes(self, sp):
        for channel, rank in INDICES:
            level = (dqeye.random_edge(self.rng), dqeye.random_edge(self.rng))
            closed = (ClosedLaneEye(), ClosedLaneEye())
            self.set_lanes(sp, channel, rank, closed, closed, level)

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------
    async def start(self, watchdog=20_000_000):
        env = self.env
        await env.start(watchdog)
        for model in env.phys:
            model.core.listeners.append(self._command)
            model.core.level_log = []
        for channel, device in enumerate(env.devices):
            device.osc_log = self.osc[channel]
        if PROGRESS_CYCLES:
            cocotb.start_soon(self._progress(PROGRESS_CYCLES))

    async def _progress(self, cycles):
        """Commands per channel since the last line, the simulated time and
        the run rate, so that a long case shows whether it moves."""
        env = self.env
        seen = 0
        runs_seen = [0, 0]
        wall = time.monotonic()
        while True:
            await env.clock.wait_cycles(cycles)
            now = time.monotonic()
            counts = [Counter(), Counter()]
            for command in self.commands[seen:]:
                counts[command.channel][progress_kind(command)] += 1
            last = (max(seen - 8, 0), None, None)
            seen = len(self.commands)
            text = []
            for channel in range(2):
                core = env.phys[channel].core
                kinds = " ".join(f"{kind} {counts[channel][kind]}" for kind in PROGRESS_KINDS
                                 if counts[channel][kind])

                # Oscillator runs per rank as the device saw them, and the
                # commands inside the last late one
                runs = self.osc[channel][runs_seen[channel]:]
                runs_seen[channel] = len(self.osc[channel])
                lengths = []
                for rank in range(RANKS):
                    mine = [entry[2] for entry in runs if entry[1] == rank]
                    if mine:
                        whole = sum(1 for run in mine if run == self.run)
                        _, late, window = self.late_runs(last, channel, rank)
                        lengths.append(f"r{rank} {len(mine)} runs {whole} whole "
                                       f"{min(mine)}-{max(mine)}"
                                       + (f" last late {late[-1]} {' '.join(window[:24])}"
                                          if late else ""))
                text.append(f"ch{channel} [{kinds or 'no commands'}] "
                            f"osc [{', '.join(lengths) or 'none'}] rd {core.lane_rd} "
                            f"vref {core.lane_vref} wr {core.lane_wr} wl {core.lane_wl}")
            sp = env.freq.current_sp if env.freq else self.sp
            rate = cycles / max(now - wall, 1e-6)
            self.log.info("progress: cycle %d, %.1f us, SP%d, %.0f cycles/s; %s",
                          env.cycle(), get_sim_time("ns") / 1000, sp, rate,
                          "; ".join(text))
            wall = now

    async def program(self, dqt=True):
        env = self.env
        await env.program()
        for offset, value in zip(tb.REG_DQT_CFG, self.cfg):
            await env.write_reg(offset, value)
        if self.margin is not None:
            await env.write_reg(tb.REG_CAT_CFG1, tb.CAT_CFG1_RESET & 0x00FF_FFFF
                                | self.margin << tb.CAT_CFG1_MARGIN_LSB)
        for sp in range(4):
            await env.write_reg(env.drift_register(sp, tb.DRIFT_RUN),
                                self.run | (self.tpc & 0xFF) << 16)
            if self.interval is not None:
                await env.write_reg(env.drift_register(sp, tb.DRIFT_INTERVAL),
                                    self.interval)
            await env.write_reg(env.drift_register(sp, tb.DRIFT_LIMIT), self.limit[sp])
        await env.set_dqt(enable=dqt, drift=self.drift_en and dqt)

    async def bring_up(self, ecc=False, preload=True, restore=False):
        env = self.env
        await self.start()
        await self.program(dqt=not restore)
        if restore:
            await self.restore(self.boot)
        if ecc:
            await env.set_ecc(True)
        await env.write_reg(tb.REG_IRQ_ENABLE, tb.IRQ_DQT_FAIL)
        mark = self.mark()
        await env.initialize(limit=4_000_000)
        status = await env.read_reg(tb.REG_STATUS)
        if status & (tb.STATUS_DQT_BUSY | tb.STATUS_INIT_FAIL):
            self.problem(f"STATUS {status:#x} at INIT_DONE")
        if restore:
            await self.check_lane_ports(self.boot,
                                        "after initialization from restored results")
            await env.set_dqt(enable=True, drift=self.drift_en)
        else:
            await self.check_training(self.boot, mark, "initialization")
        if preload:
            await self.traffic.preload()

    async def restore(self, sp):
        """Write the rule's results of sp with the model's baseline count
        at the nominal delay, as software restores a trained set point."""
        env = self.env
        self.share_write_eyes(sp)
        codes = {}
        for channel, rank in INDICES:
            lanes = self.lanes[sp, channel, rank]
            level = [edge.edge for edge in lanes["level"]]
            read = [dqeye.expected_read(self.read_sweep, lane.passes) for lane in lanes["read"]]
            write = dqeye.expected_write(self.write_sweep,
                                         [lane.passes for lane in lanes["write"]])
            baseline = dqeye.osc_count(dqeye.DELAY_NOMINAL, self.run)
            self.baselines[sp, channel, rank] = baseline
            codes[rank] = write.vref
            await env.write_dq_results(sp, channel, rank, level, write.delays,
                                       [lane.delay for lane in read],
                                       [lane.vref for lane in read], write.vref, baseline)

        # MR_RANKn carries the same codes, so the boot slot holds them whether
        # or not initialization takes the trained code
        for rank, code in codes.items():
            address = env.sp_register(sp, SP_MR_RANK[rank])
            word = await env.read_reg(address)
            await env.write_reg(address, word & ~(0x7F << 24) | code << 24)
        status = await env.read_dqt_status()
        await env.write_reg(tb.REG_DQT_STATUS, status["valid"] | 1 << sp
                            | status["stale"] << 4 & ~(1 << (4 + sp)))

    def _command(self, channel, time, name, rank, mrf, mrv):
        env = self.env
        self.commands.append(Command(env.phys[channel].cycle, channel, name, rank,
                                     mrf, mrv, env.freq.current_sp))
        if self.track is not None and name == "WR":
            self.track(channel, rank)

    def mark(self):
        return (len(self.commands), [len(model.core.level_log) for model in self.env.phys],
                [len(log) for log in self.osc])

    async def finish(self):
        await self.traffic.stop()
        for line in self.figures:
            figures.report(line)
        await self.env.finish()
        assert not self.problems, "; ".join(self.problems[:8])

    def problem(self, text):
        self.log.error(text)
        self.problems.append(text)

    # -------------------------------------------------------------------------
    # Observation
    # -------------------------------------------------------------------------
    async def irq_bits(self, mask):
        env = self.env
        raised = await env.read_reg(tb.REG_IRQ_STATUS) & mask
        if raised:
            await env.write_reg(tb.REG_IRQ_STATUS, raised)
        return raised

    async def current_sp(self):
        status = await self.env.read_reg(tb.REG_STATUS)
        return (status >> tb.STATUS_CUR_SP_LSB) & 3

    async def wait_dqt(self, limit=4_000_000, rise=64):
        """Until STATUS.DQT_BUSY has been high and is low again."""
        env = self.env
        start = env.cycle()
        seen = False
        while True:
            busy = bool(await env.read_reg(tb.REG_STATUS) & tb.STATUS_DQT_BUSY)
            seen = seen or busy
            if not busy and (seen or env.cycle() - start > rise):
                return seen
            if env.cycle() - start > limit:
                raise AssertionError(f"DQT_BUSY still high after {limit} cycles")
            await ClockCycles(self.dut.clk, 64 if seen else 4)

    def stream(self, mark, channel):
        return [c for c in self.commands[mark[0]:] if c.channel == channel]

    def baseline(self, mark, channel, rank):
        """The first whole oscillator run of the rank after its last RD_FIFO.
        A run stopped late is never read, and the rank is measured again."""
        fifo = [c.cycle for c in self.stream(mark, channel)
                if c.name == "RD_FIFO" and c.rank == rank]
        if not fifo:
            return None
        runs = [entry for entry in self.osc[channel][mark[2][channel]:]
                if entry[1] == rank and entry[0] > fifo[-1]]
        whole = [entry for entry in runs if entry[2] == self.run]
        return whole[0] if whole else (runs[0] if runs else None)

    def late_runs(self, mark, channel, rank):
        """Oscillator runs of the rank since mark as (start, stop) cycles, and
        the commands of the channel inside the last late run, at their
        cycle from its start."""
        stream = self.stream(mark, channel)
        runs = []
        start = None
        for c in stream:
            if c.rank != rank:
                continue
            if c.name == "OSC_START":
                start = c.cycle
            elif c.name == "OSC_STOP" and start is not None:
                runs.append((start, c.cycle))
                start = None
        late = [run for run in runs if run[1] - run[0] != self.run]
        window = []
        if late:
            begin, end = late[-1]
            window = [f"{c.name}/r{c.rank}@{c.cycle - begin}" for c in stream
                      if begin < c.cycle <= end]
        return runs, late, window

    # -------------------------------------------------------------------------
    # Results of a training
    # -------------------------------------------------------------------------
    async def check_training(self, sp, mark, where):
        """Result registers of sp against the rule, the model centres and the
        levels the PHY model returned, then the lane ports."""
        env = self.env
        got = await env.read_dq_results(sp)
        level = self.level_cfg
        for index, (channel, rank) in enumerate(INDICES):
            lanes = self.lanes.get((sp, channel, rank))
            if lanes is None:
                continue
            label = f"{where}: SP{sp} channel {channel} rank {rank}"
            result = got[index]
            pulses = [(delays, value) for _, pulse_rank, delays, value
                      in env.phys[channel].core.level_log[mark[1][channel]:]
                      if pulse_rank == rank]
            for lane in range(2):
                want = dqeye.level_from_pulses(pulses, lane, level.samples, level.run)
                self.score("leveling", lane, lanes["level"][lane].edge, result["wl"][lane])
                if result["wl"][lane] != want:
                    self.problem(f"{label} lane {lane} leveling {result['wl'][lane]}, "
                                 f"rule {want} from the returned levels")
                read = dqeye.expected_read(self.read_sweep, lanes["read"][lane].passes)
                self.score("read", lane, lanes["read"][lane].centre_delay, result["rd"][lane])
                have = (result["rd"][lane], result["rd_vref"][lane])
                if have != (read.delay, read.vref):
                    self.problem(f"{label} lane {lane} read (delay, vref) {have}, "
                                 f"rule {(read.delay, read.vref)}")
            write = dqeye.expected_write(self.write_sweep,
                                         [lane.passes for lane in lanes["write"]])
            for lane in range(2):
                self.score("write", lane, lanes["write"][lane].centre_delay,
                           result["wr"][lane])
            if (result["wr"], result["vref_dq"]) != (write.delays, write.vref):
                self.problem(f"{label} write (delays, VREF(DQ)) "
                             f"{(result['wr'], result['vref_dq'])}, rule "
                             f"{(write.delays, write.vref)}")
            run = self.baseline(mark, channel, rank)
            if run is None or run[2] != self.run:
                self.problem(f"{label} oscillator baseline run {run}, RUN {self.run}")
            else:
                self.baselines[sp, channel, rank] = run[3]
                if result["baseline"] != run[3]:
                    self.problem(f"{label} baseline {result['baseline']}, the "
                                 f"device counted {run[3]}")
            if env.devices[channel].vref_dq(rank) != write.vref and self.sp == sp:
                self.problem(f"{label} device VREF(DQ) "
                             f"{env.devices[channel].vref_dq(rank):#x}, rule {write.vref:#x}")
        status = await env.read_dqt_status()
        if not status["valid"] >> sp & 1 or status["stale"] >> sp & 1:
            self.problem(f"{where}: DQT_STATUS {status} after training SP{sp}")
        return got

    def score(self, step, lane, target, value):
        self.totals[step, lane] += 1
        self.hits[step, lane] += dqeye.delay_hit(target, value)

    async def check_lane_ports(self, sp, where, corrections=None):
        """Lane ports of the running set point against its result registers."""
        got = await self.env.read_dq_results(sp)
        for channel in range(2):
            core = self.env.phys[channel].core
            for rank in range(RANKS):
                result = got[2 * channel + rank]
                corr = 0 if corrections is None else corrections[channel][rank]
                fields = slice(2 * rank, 2 * rank + 2)
                want = {"wl": result["wl"], "rd": result["rd"], "rd_vref": result["rd_vref"],
                        "wr": [dqeye.tracked_delay(d, corr) for d in result["wr"]]}
                have = {"wl": core.lane_wl[fields], "rd": core.lane_rd[fields],
                        "rd_vref": core.lane_vref[fields], "wr": core.lane_wr[fields]}
                if have != want:
                    self.problem(f"{where}: channel {channel} rank {rank} lane "
                                 f"ports {have}, registers {want}")

    def check_no_mr4_in_training(self, mark, where):
        for channel in range(2):
            stream = self.stream(mark, channel)
            marks = [i for i, c in enumerate(stream) if c.name in MPC_DATA
                     or (c.name == "MRW" and c.mrf == FIELD["WR_LEV"])]
            if not marks:
                self.problem(f"{where}: channel {channel} sent no training command")
                continue
            inside = [c for c in stream[marks[0]:marks[-1]]
                      if c.name == "MRR" and c.mrf == FIELD["REF_RATE"]]
            if inside:
                self.problem(f"{where}: channel {channel} MR4 read at cycle "
                             f"{inside[0].cycle} inside DQ training")

    def check_writes_held(self, mark, where):
        """After the last FSP_OP write of a switch, the first WR to a rank
        comes after a whole oscillator measurement of it."""
        for channel in range(2):
            stream = self.stream(mark, channel)
            fsp = [i for i, c in enumerate(stream)
                   if c.name == "MRW" and c.mrf == FIELD["FSP_OP"]]
            if not fsp:
                continue
            after = stream[fsp[-1] + 1:]
            for rank in range(RANKS):
                seen = {"OSC_START": None, "OSC_STOP": None, "OSC_HI": None}
                for index, c in enumerate(after):
                    if c.rank != rank:
                        continue
                    if c.name in ("OSC_START", "OSC_STOP"):
                        seen[c.name] = index
                    elif c.name == "MRR" and c.mrf == FIELD["OSC_HI"]:
                        seen["OSC_HI"] = index
                    elif c.name == "WR":
                        order = [seen[name] for name in ("OSC_START", "OSC_STOP", "OSC_HI")]
                        whole = None not in order and order == sorted(order)
                        if not whole:
                            self.problem(f"{where}: channel {channel} WR to rank "
                                         f"{rank} at cycle {c.cycle} before a "
                                         "measurement at the new set point")
                        break

    # -------------------------------------------------------------------------
    # Switching
    # -------------------------------------------------------------------------
    async def switch(self, target, limit=8_000_000, trains=None):
        env = self.env
        mark = self.mark()
        await self.irq_bits(tb.IRQ_FSW_DONE | tb.IRQ_DQT_FAIL)
        status = tb.fsw_status_fields(await env.switch(target, limit, rise=16))
        where = f"switch SP{self.sp} to SP{target}"
        if not status["done"] or status["aborted"] or status["refused"]:
            self.problem(f"{where}: FSW_STATUS {status}")
        if await self.irq_bits(tb.IRQ_FSW_DONE) != tb.IRQ_FSW_DONE:
            self.problem(f"{where}: IRQ_STATUS.FSW_DONE not raised")
        current = await self.current_sp()
        if current != target or env.freq.current_sp != target:
            self.problem(f"{where}: CUR_SP {current}, PHY SP{env.freq.current_sp}")
        self.sp = current
        if trains:
            await self.check_training(target, mark, where)
            self.check_no_mr4_in_training(mark, where)
        self.check_writes_held(mark, where)
        return mark

    def figure_accuracy(self, name="dqtrain_top_accuracy_percent"):
        for step in STEPS:
            for lane in range(2):
                total = self.totals[step, lane]
                if not total:
                    continue
                percent = 100.0 * self.hits[step, lane] / total
                self.figures.append(f"{name}_{step}_lane{lane}={percent:.1f} lanes={total}")
                if percent < ACCURACY_TARGET:
                    self.problem(f"{step} lane {lane}: {percent:.1f} % within one "
                                 f"tap, target {ACCURACY_TARGET} %")


async def assert_reset(bench):
    env = bench.env
    dut = bench.dut
    await Timer(env.period_ps // 3, unit="ps")
    dut.rst_n.value = 0
    bench.traffic.cancel()
    env.abandon_traffic()
    await ClockCycles(dut.clk, 2)
    for channel in range(2):
        for port in ("reset_n", "cke", "wl_pulse"):
            if int(getattr(dut, f"phy{channel}_{port}").value):
                bench.problem(f"phy{channel}_{port} high during reset")
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)
    bench.sp = BOOT


# -----------------------------------------------------------------------------
# Training at initialization and on a switch
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqtrain_init_and_untrained_switch(dut):
    bench = DqBench(dut, "dqtrain_init_and_untrained_switch", seed=41)
    bench.draw_lanes(BOOT)
    bench.draw_lanes(0)
    await bench.bring_up()
    env = bench.env
    await bench.check_lane_ports(BOOT, "after initialization")
    bench.traffic.start()
    await ClockCycles(dut.clk, 3000)

    mark = await bench.switch(0, trains=True)
    await bench.check_lane_ports(0, "after the switch to SP0")
    for channel in range(2):
        stream = bench.stream(mark, channel)
        training = [i for i, c in enumerate(stream) if c.name in MPC_DATA]
        wrong = [c for c in (stream[i] for i in training) if c.clock != 0]
        if wrong:
            bench.problem(f"channel {channel} {wrong[0].name} of the SP0 training "
                          f"at SP{wrong[0].clock}")
        first = [c for c in stream if c.name in ("ACT", "RD", "WR") and c.clock == 0]
        if training and first and first[0].cycle < stream[training[-1]].cycle:
            bench.problem(f"channel {channel} traffic at cycle {first[0].cycle} "
                          "before the DQ training of SP0 ended")
    status = await env.read_dqt_status()
    if status["valid"] != 0b1001:
        bench.problem(f"DQT_STATUS {status}, SP0 and SP3 valid expected")
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


@cocotb.test()
async def dqtrain_fails_at_top_only(dut):
    bench = DqBench(dut, "dqtrain_fails_at_top_only", seed=42)
    bench.draw_lanes(BOOT)
    bench.draw_lanes(1)
    bench.close_lanes(0)
    await bench.bring_up()
    env = bench.env
    bench.traffic.start()
    await ClockCycles(dut.clk, 2000)

    await bench.irq_bits(0xFFFF)
    status = tb.fsw_status_fields(await env.switch(0, 8_000_000, rise=16))
    where = "switch SP3 to SP0 with SP0 closed"
    if status["done"] or not status["aborted"] or \
            (status["abort_step"], status["abort_cause"]) != (ABORT_STEP_DQT, ABORT_CAUSE_DQT):
        bench.problem(f"{where}: FSW_STATUS {status}")
    if not int(dut.irq.value):
        bench.problem(f"{where}: irq low with DQT_FAIL enabled")
    raised = await bench.irq_bits(tb.IRQ_DQT_FAIL | tb.IRQ_FSW_ABORT | tb.IRQ_FSW_DONE)
    if raised != tb.IRQ_DQT_FAIL | tb.IRQ_FSW_ABORT:
        bench.problem(f"{where}: IRQ_STATUS bits {raised:#x}")
    if await bench.current_sp() != BOOT or env.freq.current_sp != BOOT:
        bench.problem(f"{where}: not back at SP3")
    env.fsw_usable = await env.read_usable()
    if env.fsw_usable & 1:
        bench.problem(f"{where}: USABLE still set for SP0")
    log = await env.read_dqt_fail_log()
    if not log["valid"] or (log["sp"], log["step"], log["retry"]) != (0, dqeye.STEP_READ, 1):
        bench.problem(f"{where}: DQT_FAIL_LOG {log}")
    status = await env.read_dqt_status()
    if status["valid"] & 1:
        bench.problem(f"{where}: DQT_STATUS {status}")

    # Traffic at the old set point, a refused second request, another target
    done = bench.traffic.completed()
    await ClockCycles(dut.clk, 20_000)
    if bench.traffic.completed() - done < 100:
        bench.problem(f"{where}: {bench.traffic.completed() - done} requests after")
    again = tb.fsw_status_fields(await env.switch(0, 10_000, rise=16))
    if not again["refused"]:
        bench.problem(f"second request for SP0: FSW_STATUS {again}")
    await bench.switch(1, trains=True)
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


@cocotb.test()
async def dqtrain_reset_mid_training(dut):
    bench = DqBench(dut, "dqtrain_reset_mid_training", seed=43)
    bench.draw_lanes(BOOT)
    env = bench.env
    await bench.start()
    await bench.program()
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    start = env.cycle()
    while env.devices[0].counts["RDDQ_CAL"] < 100:
        if env.cycle() - start > 2_000_000:
            raise AssertionError("no read-eye sweep after INIT_START")
        await ClockCycles(dut.clk, 16)
    await assert_reset(bench)
    status = await env.read_reg(tb.REG_STATUS)
    if status & (tb.STATUS_DQT_BUSY | tb.STATUS_INIT_DONE):
        bench.problem(f"STATUS {status:#x} after reset")
    if (await env.read_dqt_status())["valid"]:
        bench.problem("DQT_STATUS.VALID set after reset")

    mark = bench.mark()
    await bench.program()
    await env.initialize(limit=4_000_000)
    await bench.check_training(BOOT, mark, "initialization after reset")
    await bench.traffic.preload()
    bench.traffic.start()
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


# Coarse sweeps of 9 codes by 8 taps on both eyes, about a quarter of the
# points of the reset sweeps, and their budget of cycles for both ranks at SP3
SHORT_CFG1 = 0 | 127 << 8 | 15 << 16 | 8 << 20 | 12 << 24
SHORT_CFG2 = 0 | 127 << 8 | 15 << 16 | 1 << 20
SHORT_POINT_CYCLES = 200


def training_budget(bench):
    """Cycles of the boot training of both ranks with one retry each, at
    SHORT_POINT_CYCLES per point, two lines and both settles inside it, plus
    leveling and four oscillator runs per rank."""
    points = sum(len(sweep.codes()) * len(sweep.coarse_taps()) + 64
                 for sweep in (bench.read_sweep, bench.write_sweep))
    level = bench.level_cfg
    leveling = 64 * (level.settle + level.samples + 16)
    per_rank = points * SHORT_POINT_CYCLES + leveling + 4 * (bench.run + 64)
    return 2 * RANKS * per_rank


RETRAINS_SHORT = 6


async def wait_trained(bench, mark, budget, where):
    """Poll STATUS until INIT_DONE is set and DQT_BUSY is low, or fail at
    the budget with each rank's oscillator runs since mark."""
    env = bench.env
    start = env.cycle()
    while True:
        status = await env.read_reg(tb.REG_STATUS)
        if status & tb.STATUS_INIT_DONE and not status & tb.STATUS_DQT_BUSY:
            return env.cycle() - start
        if env.cycle() - start > budget:
            for channel, rank in INDICES:
                runs, late, window = bench.late_runs(mark, channel, rank)
                bench.problem(f"{where}: channel {channel} rank {rank}: {len(runs)} "
                              f"oscillator runs, {len(late)} not of RUN {bench.run} "
                              f"cycles, the last late one {late[-1] if late else None} "
                              f"with {' '.join(window[:24])}")
            raise AssertionError(f"{where}: training not ended within its budget of "
                                 f"{budget} cycles: " + "; ".join(bench.problems))
        await ClockCycles(bench.dut.clk, 64)


@cocotb.test()
async def dqtrain_short_sweep_retrains(dut):
    bench = DqBench(dut, "dqtrain_short_sweep_retrains", seed=51)
    bench.cfg[1] = SHORT_CFG1
    bench.cfg[2] = SHORT_CFG2
    bench.draw_lanes(BOOT)
    env = bench.env
    await bench.start()
    await bench.program()
    budget = training_budget(bench)
    mark = bench.mark()
    await env.write_reg(tb.REG_CTRL, env.ctrl_value(start=True))
    took = await wait_trained(bench, mark, budget, "initialization")
    bench.log.info("initialization with training done after %d cycles, budget %d",
                   took, budget)
    await bench.check_training(BOOT, mark, "initialization with short sweeps")
    await bench.check_lane_ports(BOOT, "after initialization")
    await bench.traffic.preload()
    bench.traffic.start()

    # Retrainings under traffic start at other phases of refresh
    for index in range(RETRAINS_SHORT):
        await ClockCycles(dut.clk, bench.rng.randint(500, 5000))
        where = f"retraining {index + 1}"
        mark = bench.mark()
        await env.set_dqt(enable=True, drift=bench.drift_en, retrain=True)
        await ClockCycles(dut.clk, 4)
        took = await wait_trained(bench, mark, budget, where)
        bench.log.info("%s done after %d cycles", where, took)
        await bench.check_training(BOOT, mark, where)
        await bench.check_lane_ports(BOOT, f"after {where}")
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


# -----------------------------------------------------------------------------
# Refresh around DQ training
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqtrain_mr4_change_during_training(dut):
    bench = DqBench(dut, "dqtrain_mr4_change_during_training", seed=44)
    bench.draw_lanes(BOOT)
    bench.draw_lanes(0)
    await bench.bring_up()
    env = bench.env
    bench.traffic.start()
    await ClockCycles(dut.clk, 2000)

    # The devices turn hot once the SP0 training has started
    mark = bench.mark()
    await env.request_switch(0)
    await wait_command(bench, lambda c: c.name == "RDDQ_CAL" and c.clock == 0, 4_000_000)
    env.set_temperature(CODE_HOT)
    status = tb.fsw_status_fields(await env.wait_switch(8_000_000))
    if not status["done"]:
        bench.problem(f"switch to SP0: FSW_STATUS {status}")
    bench.sp = 0
    await bench.check_training(0, mark, "switch to SP0, hot in training")
    bench.check_no_mr4_in_training(mark, "switch to SP0, hot in training")

    # Quarter rate from the start of the training to the first MR4 read after.
    # That read may come after the end of the switch, at the MR4 interval, so
    # the span is taken once the hot rate has had time to be read.
    await ClockCycles(dut.clk, 20_000)
    period = spec.SET_POINTS[0]["period_ns"]
    interval = float(spec.DEVICE["tREFIpb"][0]) / 4
    postpone = 64
    for channel in range(2):
        stream = bench.stream(mark, channel)
        entries = [i for i, c in enumerate(stream)
                   if c.name == "MRW" and c.mrf == FIELD["WR_LEV"] and c.clock == 0]
        if not entries:
            bench.problem(f"channel {channel}: no write leveling at SP0")
            continue
        first = entries[0]
        last = max(i for i, c in enumerate(stream) if c.name in MPC_DATA)
        mr4 = [c for c in stream[last:] if c.name == "MRR" and c.mrf == FIELD["REF_RATE"]]
        if not mr4:
            bench.problem(f"channel {channel}: no MR4 read after the training")
            continue
        span = stream[first:last]
        for rank in range(RANKS):
            refs = sum(1 if c.name == "REFPB" else 8 for c in span
                       if c.rank == rank and c.name in ("REFPB", "REFAB"))
            ticks = (span[-1].cycle - span[0].cycle) * period / interval
            if refs < ticks - postpone - 16:
                bench.problem(f"channel {channel} rank {rank}: {refs} refreshes "
                              f"in DQ training, {ticks:.0f} quarter-rate ticks")
    for device in env.devices:
        if any(rank.rate != RATE_HOT for rank in device.ranks):
            bench.problem(f"{device.name}: hot rate not read after the training")
    await bench.finish()


@cocotb.test()
async def dqtrain_leveling_hot_margin(dut):
    bench = DqBench(dut, "dqtrain_leveling_hot_margin", seed=45)
    bench.draw_lanes(BOOT)
    await bench.bring_up()
    env = bench.env
    env.set_temperature(CODE_HOT)
    bench.traffic.start()
    start = env.cycle()
    while (await env.read_reg(tb.REG_MR4_STATUS)) & 0x7777 != 0x6666:
        if env.cycle() - start > 2_000_000:
            raise AssertionError("MR4_STATUS never showed the hot rate")
        await ClockCycles(dut.clk, 256)
    await bench.traffic.stop()

    bench.cfg[0] = LONG_LEVEL_CFG0
    bench.margin = MARGIN_LEVEL
    await env.write_reg(tb.REG_DQT_CFG[0], bench.cfg[0])
    await env.write_reg(tb.REG_CAT_CFG1, tb.CAT_CFG1_RESET & 0x00FF_FFFF
                        | MARGIN_LEVEL << tb.CAT_CFG1_MARGIN_LSB)
    mark = bench.mark()
    await env.set_dqt(enable=True, drift=bench.drift_en, retrain=True)
    if not await bench.wait_dqt(8_000_000):
        bench.problem("DQT_BUSY not seen after RETRAIN")
    await bench.check_training(BOOT, mark, "retraining at SP3 hot")

    stopped = False
    for channel in range(2):
        stream = bench.stream(mark, channel)
        for rank in range(RANKS):
            entries = [i for i, c in enumerate(stream) if c.name == "MRW"
                       and c.mrf == FIELD["WR_LEV"] and c.mrv == 1 and c.rank == rank]
            for first, second in zip(entries, entries[1:]):
                between = stream[first:second]
                if any(c.name in ("REFPB", "REFAB") and c.rank == rank for c in between):
                    stopped = True
    if not stopped:
        bench.problem("leveling never stopped for refresh and resumed")
    bench.traffic.start()
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


# -----------------------------------------------------------------------------
# Switches against tracking
# -----------------------------------------------------------------------------
async def wait_command(bench, test, limit=2_000_000):
    env = bench.env
    mark = len(bench.commands)
    start = env.cycle()
    while True:
        for command in bench.commands[mark:]:
            if test(command):
                return command
        mark = len(bench.commands)
        if env.cycle() - start > limit:
            raise AssertionError("awaited command not seen")
        await FallingEdge(bench.dut.clk)


@cocotb.test()
async def dqtrain_switch_in_update_and_measurement(dut):
    bench = DqBench(dut, "dqtrain_switch_in_update_and_measurement", seed=46)
    bench.limit = [127] * 4
    bench.draw_lanes(BOOT, fits=lambda pair: all(20 <= e.centre_delay <= 43 for e in pair))
    bench.draw_lanes(0, fits=lambda pair: all(20 <= e.centre_delay <= 43 for e in pair))
    await bench.bring_up()
    env = bench.env
    for sp in range(4):
        await env.write_reg(env.drift_register(sp, tb.DRIFT_INTERVAL), 2048)
    bench.traffic.start()
    await bench.switch(0, trains=True)

    # A ramp of half a tap per interval moves the correction often
    rate = 250
    for index, (test, target) in enumerate((
            (lambda c: c.name == "OSC_START", BOOT),
            (lambda c: c.name == "MRR" and c.mrf == FIELD["OSC_HI"], 0),
            (lambda c: c.name == "OSC_START", BOOT),
            (lambda c: c.name == "MRR" and c.mrf == FIELD["OSC_HI"], 0))):
        for channel, rank in INDICES:
            env.set_drift(channel, rank, rate if index % 2 == 0 else -rate)
        await ClockCycles(dut.clk, 20_000)
        await wait_command(bench, test)
        await ClockCycles(dut.clk, bench.rng.randint(0, 6))
        await bench.switch(target)
    for channel, rank in INDICES:
        env.set_drift(channel, rank, 0)
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


@cocotb.test()
async def dqtrain_drift_switch_back(dut):
    bench = DqBench(dut, "dqtrain_drift_switch_back", seed=47)
    bench.draw_lanes(BOOT, fits=lambda pair: all(e.centre_delay <= 40 for e in pair))
    bench.draw_lanes(0, fits=lambda pair: all(e.centre_delay <= 40 for e in pair))
    await bench.bring_up()
    env = bench.env
    bench.traffic.start()
    await bench.switch(0, trains=True)
    await bench.switch(BOOT)

    for channel, rank in INDICES:
        env.set_drift(channel, rank, dqeye.RAMP_FASTEST)
    await ClockCycles(dut.clk, 1_500_000)
    mark = await bench.switch(0)

    # WRs are held at the end of the switch until a measurement at SP0 has
    # set the correction, so they are counted once traffic has run at SP0
    await ClockCycles(dut.clk, 20_000)
    for channel in range(2):
        writes = [c for c in bench.stream(mark, channel) if c.name == "WR" and c.clock == 0]
        if len(writes) < 20:
            bench.problem(f"channel {channel}: {len(writes)} writes after the switch back")
    for channel, rank in INDICES:
        env.set_drift(channel, rank, 0)
    await bench.finish()


# -----------------------------------------------------------------------------
# Retraining that fails twice
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqtrain_retrain_fails_twice(dut):
    bench = DqBench(dut, "dqtrain_retrain_fails_twice", seed=48)
    bench.draw_lanes(BOOT)
    await bench.bring_up()
    env = bench.env
    bench.traffic.start()
    await ClockCycles(dut.clk, 3000)
    saved = await env.read_dq_results(BOOT)
    codes = [env.devices[channel].vref_dq(rank) for channel, rank in INDICES]

    for channel, rank in INDICES:
        lanes = bench.lanes[BOOT, channel, rank]
        env.devices[channel].set_dq_eyes(BOOT, rank, lanes["read"], lanes["write"],
                                         lanes["level"], closed_to_training=True)
    await bench.irq_bits(0xFFFF)
    await env.set_dqt(enable=True, drift=bench.drift_en, retrain=True)
    if not await bench.wait_dqt(8_000_000):
        bench.problem("DQT_BUSY not seen after RETRAIN")
    if not int(dut.irq.value):
        bench.problem("irq low after the failed retraining with DQT_FAIL enabled")
    raised = await bench.irq_bits(tb.IRQ_DQT_FAIL)
    if not raised:
        bench.problem("IRQ_STATUS.DQT_FAIL not raised")
    if await env.read_dq_results(BOOT) != saved:
        bench.problem("result registers not restored after the failed retraining")
    restored = [env.devices[channel].vref_dq(rank) for channel, rank in INDICES]
    if restored != codes:
        bench.problem(f"VREF(DQ) {restored} after the failed retraining, saved {codes}")
    status = await env.read_dqt_status()
    if not status["valid"] >> BOOT & 1 or not status["stale"] >> BOOT & 1:
        bench.problem(f"DQT_STATUS {status}: SP3 valid and stale expected")
    if not await env.read_usable() >> BOOT & 1:
        bench.problem("USABLE cleared for SP3")
    log = await env.read_dqt_fail_log()
    if not log["valid"] or (log["sp"], log["step"], log["retry"]) != (BOOT, dqeye.STEP_READ, 1):
        bench.problem(f"DQT_FAIL_LOG {log}")
    await bench.check_lane_ports(BOOT, "after the failed retraining")

    # Every line written afterwards reads back
    for channel, rank in INDICES:
        lanes = bench.lanes[BOOT, channel, rank]
        env.devices[channel].set_dq_eyes(BOOT, rank, lanes["read"], lanes["write"],
                                         lanes["level"])
    await bench.traffic.stop()
    await env.preload(0x0D00_0000, 0x4000)
    reads = [env.ports[port].read_nowait(0x0D00_0000 + 0x1000 * port, 255, arid=port)
             for port in range(4)]
    for read in reads:
        await read.done.wait()
    bench.traffic.start()
    await ClockCycles(dut.clk, 5000)
    await bench.finish()


# -----------------------------------------------------------------------------
# ECC through every training
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqtrain_ecc_on(dut):
    bench = DqBench(dut, "dqtrain_ecc_on", seed=49)
    bench.draw_lanes(BOOT)
    bench.draw_lanes(0)
    await bench.bring_up(ecc=True)
    env = bench.env
    bench.traffic.start()
    await ClockCycles(dut.clk, 3000)
    await bench.switch(0, trains=True)
    mark = bench.mark()
    await env.set_dqt(enable=True, drift=bench.drift_en, retrain=True)
    if not await bench.wait_dqt(8_000_000):
        bench.problem("DQT_BUSY not seen after RETRAIN")
    await bench.check_training(0, mark, "retraining at SP0 with ECC on")
    await ClockCycles(dut.clk, 5000)
    await bench.traffic.stop()

    for channel in range(2):
        counts = await env.read_ecc(channel)
        if counts["ce_count"] or counts["ue_count"]:
            bench.problem(f"channel {channel}: ECC counts {counts}")
    raised = await env.read_reg(tb.REG_IRQ_STATUS) & (tb.IRQ_ECC_CE | tb.IRQ_ECC_UE)
    if raised:
        bench.problem(f"IRQ_STATUS ECC bits {raised:#x}")
    for channel, device in enumerate(env.devices):
        corrupted = sum(count for name, count in device.counts.items()
                        if "outside the read eye" in name)
        if not corrupted:
            bench.problem(f"channel {channel}: no training read fell outside the eye")
    await bench.finish()


# -----------------------------------------------------------------------------
# Accuracy at every set point
# -----------------------------------------------------------------------------
@cocotb.test()
async def dqtrain_accuracy_top(dut):
    await accuracy(dut, "dqtrain_accuracy_top", RUN, "dqtrain_top_accuracy_percent")


# The same eyes with RUN 128 (TPC -2), whose oscillator runs end before the
# refresh burst that stops every baseline run of RUN 256 late at SP3
@cocotb.test()
async def dqtrain_accuracy_top_run128(dut):
    await accuracy(dut, "dqtrain_accuracy_top_run128", 128,
                   "dqtrain_top_run128_accuracy_percent")


async def accuracy(dut, case, run, name):
    bench = DqBench(dut, case, seed=50)
    bench.run = run
    bench.tpc = dqeye.tpc_for_run(run)
    for sp in range(4):
        bench.draw_lanes(sp)
    await bench.bring_up()
    bench.traffic.start()
    for target in (0, 1, 2):
        await bench.switch(target, trains=True)
        await ClockCycles(dut.clk, 2000)
    bench.figure_accuracy(name)
    await bench.finish()


# -----------------------------------------------------------------------------
# Drift tracking at the fastest ramp
# -----------------------------------------------------------------------------
DriftForm = namedtuple("DriftForm", "interval run ramp measurements limit restore")

DRIFT_FULL = DriftForm(interval=dqeye.INTERVAL_DEFAULT, run=RUN, ramp=dqeye.RAMP_FASTEST,
                       measurements=TRACK_MEASUREMENTS, limit=dqeye.LIMIT_DEFAULT,
                       restore=False)

# The short form measures every 512 cycles with half the run and moves the
# centre twice as far per measurement as the full form, 0.26 tap. It starts
# from restored results, and a LIMIT of 2 is passed after about 8
# measurements.
SHORT_INTERVAL = 512
DRIFT_SHORT = DriftForm(interval=SHORT_INTERVAL, run=128,
                        ramp=2 * dqeye.RAMP_FASTEST * dqeye.INTERVAL_DEFAULT // SHORT_INTERVAL,
                        measurements=24, limit=2, restore=True)


def reach(form, measurements):
    return (form.ramp * measurements * form.interval) // 1_000_000 + 2


def up_or_down(pair, taps):
    """Ramp direction that keeps the moved centres of both lanes on taps."""
    if all(e.centre_delay + taps <= 62 for e in pair):
        return 1
    if all(e.centre_delay - taps >= 1 for e in pair):
        return -1
    return 0


async def _drift(dut, case, seed, tracking, form):
    bench = DqBench(dut, case, seed=seed, limit=2)
    bench.drift_en = tracking
    bench.limit = [form.limit] * 4
    bench.run = form.run
    bench.tpc = dqeye.tpc_for_run(form.run)
    if form.interval != dqeye.INTERVAL_DEFAULT:
        bench.interval = form.interval
    taps = max(reach(form, form.measurements + 10), 13)
    if tracking:
        def fits(pair):
            return up_or_down(pair, taps)
    else:
        def fits(pair):
            return all(e.half_width <= 10 for e in pair) and up_or_down(pair, taps)
    bench.draw_lanes(BOOT, fits=fits)
    await bench.bring_up(restore=form.restore)
    env = bench.env

    offsets = Counter()
    worst = [0]

    def track(channel, rank):
        eyes = env.write_eyes(channel, rank)
        core = env.phys[channel].core
        for lane, shape in enumerate(eyes):
            offset = abs(core.lane_wr[2 * rank + lane] - shape.centre_delay)
            offsets[offset] += 1
            worst[0] = max(worst[0], offset)

    bench.track = track
    for channel, rank in INDICES:
        direction = up_or_down(bench.lanes[BOOT, channel, rank]["write"], taps)
        env.set_drift(channel, rank, direction * form.ramp)
    marks = [len(log) for log in bench.osc]
    if tracking:
        bench.traffic.start()
    else:
        tasks = [cocotb.start_soon(run_random(env, port, random.Random(seed + port), 10**7,
                                              0x0E00_0000 + 0x10_0000 * port, 0x4000,
                                              limit=2, write_share=1.0))
                 for port in range(2)]

    start = env.cycle()
    give_up = 6 * max(form.interval * (form.measurements + 10), 11_000_000 // form.ramp) // 5
    poll = min(4096, 4 * form.interval)
    limit = {}
    while True:
        await ClockCycles(dut.clk, poll)
        if tracking and not limit:
            limit.update(await answer_limit(bench))
        measured = [sum(1 for entry in bench.osc[channel][marks[channel]:]
                        if entry[1] == rank and entry[2] == form.run)
                    for channel, rank in INDICES]
        moved = [abs(env.devices[channel].drift[rank].shift(env.phys[channel].cycle))
                 for channel, rank in INDICES]
        widths = [max(e.half_width for e in bench.lanes[BOOT, c, r]["write"])
                  for c, r in INDICES]
        if tracking and min(measured) >= form.measurements:
            break
        if not tracking and all(m > w for m, w in zip(moved, widths)):
            break
        if env.cycle() - start > give_up:
            bench.problem(f"measurements {measured}, centre moved {moved} after "
                          f"{env.cycle() - start} cycles")
            break
    bench.track = None
    cycles = env.cycle() - start

    if not tracking:
        for task in tasks:
            task.cancel()
        await env.drain()
    errors = sum(device.drop_errors("DQ write eye") for device in env.devices)
    if tracking:
        if worst[0] > 1 or errors or not sum(offsets.values()):
            bench.problem(f"write delay up to {worst[0]} taps from the centre over "
                          f"{sum(offsets.values())} lane writes, {errors} writes "
                          "outside the eye")
        if not limit or not limit["stale"] >> BOOT & 1:
            bench.problem(f"LIMIT {form.limit} passed without DRIFT and STALE: {limit}")
        for channel, rank in INDICES:
            # A measurement may end while the register is read, so either of
            # the last two counts is taken. A late stop is never read.
            status = await env.read_drift_status(channel, rank)
            last = [entry[3] for entry in bench.osc[channel]
                    if entry[1] == rank and entry[2] == form.run][-2:]
            base = bench.baselines.get((BOOT, channel, rank))
            if base is None or not any((status["count"], status["corr"]) == (
                    count, dqeye.correction(count, base, bench.tpc)) for count in last):
                bench.problem(f"channel {channel} rank {rank} DRIFT_STATUS {status}, "
                              f"last counts {last} from the model's baseline {base}")
        runs = [entry[2] - form.run for channel in range(2)
                for entry in bench.osc[channel][marks[channel]:]]
        late = sum(1 for delay in runs if delay > 0)
        bench.figures.append(f"{case}_worst_offset_taps={worst[0]} cycles={cycles} "
                             f"measurements={min(measured)} late_stops={late} "
                             f"latest_stop={max(runs)} limit_cycle={limit.get('cycle')}")
        await bench.finish()
    else:
        if not errors:
            bench.problem("no write fell outside the eye with tracking off")
        if any(measured):
            bench.problem(f"measurements {measured} with DRIFT_EN clear")
        bench.figures.append(f"{case}_writes_outside_eye={errors} cycles={cycles}")
        await bench.finish()


async def answer_limit(bench):
    """Once DRIFT is raised, check STALE, raise LIMIT to its largest value
    and clear STALE. Every WR waits from the limit until STALE is cleared, so
    software must answer the interrupt."""
    env = bench.env
    if not await env.read_reg(tb.REG_IRQ_STATUS) & tb.IRQ_DRIFT:
        return {}
    status = await env.read_dqt_status()
    found = {"cycle": env.cycle(), "stale": status["stale"]}
    await env.write_reg(env.drift_register(BOOT, tb.DRIFT_LIMIT), 0x7F)
    await env.write_reg(tb.REG_DQT_STATUS, status["valid"])
    await env.write_reg(tb.REG_IRQ_STATUS, tb.IRQ_DRIFT)
    return found


# -----------------------------------------------------------------------------
# Short oscillator runs across switches
# -----------------------------------------------------------------------------
# SP0 spaces MRWs by tMRW 4 and MRW to other commands by tMRD 6, so a run of
# five cycles is stopped inside tMRD of its own OSC_START.
SHORT_RUN = 5
SHORT_RUN_PATH = (0, BOOT, 0)
SHORT_RUN_WRITES = 20


@cocotb.test()
async def dqtrain_drift_short_run_switch(dut):
    bench = DqBench(dut, "dqtrain_drift_short_run_switch", seed=57, limit=4)
    bench.run = SHORT_RUN
    bench.tpc = dqeye.tpc_for_run(SHORT_RUN)
    bench.draw_lanes(BOOT)
    bench.draw_lanes(0)
    await bench.bring_up(restore=True)
    await bench.restore(0)
    env = bench.env
    bench.traffic.start()
    for target in SHORT_RUN_PATH:
        mark = await bench.switch(target)
        await ClockCycles(dut.clk, 6000)
        exact = max(SHORT_RUN, 4, spec.timing_registers(target)["tMRW"])
        for channel in range(2):
            writes = [c for c in bench.stream(mark, channel) if c.name == "WR"]
            runs = {entry[2] for entry in bench.osc[channel][mark[2][channel]:]}
            if len(writes) < SHORT_RUN_WRITES or runs != {exact}:
                bench.problem(f"SP{target} channel {channel}: {len(writes)} writes, "
                              f"runs {sorted(runs)}, expected {exact}")
    for channel, rank in INDICES:
        status = await env.read_drift_status(channel, rank)
        last = [entry[3] for entry in bench.osc[channel] if entry[1] == rank][-2:]
        base = bench.baselines.get((0, channel, rank))
        if not last or not any((status["count"], status["corr"]) == (
                count, dqeye.correction(count, base, bench.tpc)) for count in last):
            bench.problem(f"channel {channel} rank {rank} DRIFT_STATUS {status}, last "
                          f"counts {last}, baseline {base}")
    await bench.finish()


@cocotb.test()
async def dqtrain_drift_tracking(dut):
    await _drift(dut, "dqtrain_drift_tracking", 51, True, DRIFT_FULL)


@cocotb.test()
async def dqtrain_drift_untracked(dut):
    await _drift(dut, "dqtrain_drift_untracked", 52, False, DRIFT_FULL)


@cocotb.test()
async def dqtrain_drift_tracking_short(dut):
    await _drift(dut, "dqtrain_drift_tracking_short", 53, True, DRIFT_SHORT)


@cocotb.test()
async def dqtrain_drift_untracked_short(dut):
    await _drift(dut, "dqtrain_drift_untracked_short", 54, False, DRIFT_SHORT)
