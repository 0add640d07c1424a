# =============================================================================
# phy.py : command-level PHY model with CA packing
# =============================================================================

import random
from collections import Counter, deque

from . import dqeye, spec
from .lpddr4x import (FIELD_MAP, FIELD_NAMES, FSP_REGISTERS, MPC_OSC_START,
                      MPC_OSC_STOP, MPC_RD_FIFO, MPC_RDDQ_CAL, MPC_WR_FIFO,
                      MR13_CBT, MR13_FSP_WR, MPC_ZQLATCH, MPC_ZQSTART,
                      READ_ONLY)

COMMAND_NAMES = {
    1:  "ACT",
    2:  "RD",
    3:  "WR",
    4:  "PRE",
    5:  "PREA",
    6:  "REFPB",
    7:  "REFAB",
    8:  "MRW",
    9:  "MRR",
    10: "ZQSTART",
    11: "ZQLATCH",
    12: "CBTENTER",
    13: "CBTEXIT",
    14: "MPC",
}
COMMAND_CODES = {name: code for code, name in COMMAND_NAMES.items()}

# MPC operations by the code on cmd_mrf, and their device operands
MPC_NAMES = ("RDDQ_CAL", "WR_FIFO", "RD_FIFO", "OSC_START", "OSC_STOP")
MPC_CODES = {name: code for code, name in enumerate(MPC_NAMES)}
MPC_OPERANDS = {"RDDQ_CAL": MPC_RDDQ_CAL, "WR_FIFO": MPC_WR_FIFO,
                "RD_FIFO": MPC_RD_FIFO, "OSC_START": MPC_OSC_START,
                "OSC_STOP": MPC_OSC_STOP}
READ_PATH = ("RD", "RDDQ_CAL", "RD_FIFO")
WRITE_PATH = ("WR", "WR_FIFO")

# Cycles from a leveling pulse to its sampled levels on wl_valid
WL_LATENCY = 6

# Cycles from a RD to its last read beat at the latest
RD_LAST_BEAT_LIMIT = 63

# PHY-owned bits of MR1: BL on the fly and a 2 nCK write preamble
MR1_PHY_BITS = 0x06


# -----------------------------------------------------------------------------
# Mode-register shadow of one rank
# -----------------------------------------------------------------------------
class ModeShadow:
    def __init__(self):
        self.reset()

    def reset(self):
        self.mr13 = 0x00
        self.other = {}
        self.slots = [{1: MR1_PHY_BITS, 2: 0x00, 11: 0x00, 12: 0x4D, 14: 0x4D},
                      {1: MR1_PHY_BITS, 2: 0x00, 11: 0x00, 12: 0x4D, 14: 0x4D}]

    def read(self, ma):
        if ma == 13:
            return self.mr13
        if ma in FSP_REGISTERS:
            return self.slots[1 if self.mr13 & MR13_FSP_WR else 0].get(ma, 0)
        return self.other.get(ma, 0)

    def write(self, ma, value):
        if ma == 13:
            self.mr13 = value
        elif ma in FSP_REGISTERS:
            self.slots[1 if self.mr13 & MR13_FSP_WR else 0][ma] = value
        else:
            self.other[ma] = value


# -----------------------------------------------------------------------------
# CA packing
# -----------------------------------------------------------------------------
def _bit(value, index):
    return (value >> index) & 1


def _mrw_frames(cs, ma, op):
    return [(cs, 0x06 | (_bit(op, 7) << 5)), (0, ma & 0x3F),
            (cs, 0x16 | (_bit(op, 6) << 5)), (0, op & 0x3F)]


def _mpc_frames(cs, op):
    return [(cs, _bit(op, 6) << 5), (0, op & 0x3F)]


def merge_field(shadow, mrf, mrv):
    ma, lsb, mask = FIELD_MAP[FIELD_NAMES[mrf]]
    value = (shadow.read(ma) & ~(mask << lsb)) | ((mrv & mask) << lsb)
    return ma, value & 0xFF


def pack_command(cmd_name, rank, bank=0, row=0, col=0, mrf=0, mrv=0,
                 shadow=None):
    cs = 1 << rank

    if cmd_name == "ACT":
        high1 = 0x01 | (((row >> 12) & 0xF) << 2)
        low1 = (bank & 7) | (_bit(row, 11) << 3) | (_bit(row, 10) << 4)
        low1 |= _bit(row, 16) << 5
        high2 = 0x03 | (((row >> 6) & 0xF) << 2)
        low2 = row & 0x3F
        return [(cs, high1), (0, low1), (cs, high2), (0, low2)]

    if cmd_name in ("RD", "WR"):
        column = (col & 0x1F) << 5
        high1 = (0x02 if cmd_name == "RD" else 0x04) | 0x20
        low1 = (bank & 7) | (_bit(column, 9) << 4)
        high2 = 0x12 | (_bit(column, 8) << 5)
        low2 = (column >> 2) & 0x3F
        return [(cs, high1), (0, low1), (cs, high2), (0, low2)]

    if cmd_name in ("PRE", "PREA", "REFPB", "REFAB"):
        high = 0x10 if cmd_name.startswith("PRE") else 0x08
        if cmd_name in ("PREA", "REFAB"):
            high |= 0x20
        return [(cs, high), (0, bank & 7)]

    if cmd_name == "MRW":
        if FIELD_NAMES[mrf] == "REF_RATE":
            raise ValueError("REF_RATE is read only")
        ma, value = merge_field(shadow, mrf, mrv)
        shadow.write(ma, value)
        return _mrw_frames(cs, ma, value)

    if cmd_name == "MRR":
        ma = FIELD_MAP[FIELD_NAMES[mrf]][0]
        return [(cs, 0x0E), (0, ma), (cs, 0x12), (0, 0x00)]

    if cmd_name in ("RDDQ_CAL", "WR_FIFO", "RD_FIFO"):
        op = MPC_OPERANDS[cmd_name]
        return _mpc_frames(cs, op) + [(cs, 0x12), (0, 0x00)]
    if cmd_name in ("OSC_START", "OSC_STOP"):
        return _mpc_frames(cs, MPC_OPERANDS[cmd_name])

    if cmd_name == "ZQSTART":
        return _mpc_frames(cs, MPC_ZQSTART)
    if cmd_name == "ZQLATCH":
        return _mpc_frames(cs, MPC_ZQLATCH)

    if cmd_name in ("CBTENTER", "CBTEXIT"):
        value = shadow.read(13) & ~MR13_CBT
        if cmd_name == "CBTENTER":
            value |= MR13_CBT
        shadow.write(13, value)
        return _mrw_frames(cs, 13, value)

    raise ValueError(f"unknown command {cmd_name}")


def decode_field(mrf, raw):
    name = FIELD_NAMES[mrf]
    if name == "REF_RATE":
        return spec.decode_ref_rate(raw)
    _, lsb, mask = FIELD_MAP[name]
    return (raw >> lsb) & mask


# -----------------------------------------------------------------------------
# Cycle behaviour without simulator access
# -----------------------------------------------------------------------------
class PhyCore:
    def __init__(self, channel, device, sp=3, rd_latency=None, rd_gap_prob=0.0,
                 seed=1):
        self.channel = channel
        self.device = device
        self.own_errors = []
        self.commands = Counter()
        self.rd_beats = 0
        self.wr_beats = 0
        self.rd_gap_prob = rd_gap_prob
        self.random = random.Random(seed)
        self.shadows = [ModeShadow() for _ in range(device.rank_count)]
        self.writes = deque()
        self.reads = deque()
        self.mrrs = deque()
        self.ca_returns = deque()
        self.ca_latency = 3
        self.ca_jitter = 0
        self.ca_last_due = 0
        self.fixed_latency = rd_latency
        self.drawn_latency = None
        self.drawn_seen = None
        self.rd_gaps = 0
        self.rd_late = 0
        self.listeners = []
        self.dq_random = random.Random(seed ^ 0xD9)
        self.lane_wl = [0] * 4
        self.lane_wr = [0] * 4
        self.lane_rd = [0] * 4
        self.lane_vref = [0] * 4
        self.wl_returns = deque()
        self.level_log = None
        self.set_set_point(sp)

    @property
    def errors(self):
        return self.own_errors + self.device.errors

    def _error(self, cycle, text):
        message = f"phy{self.channel} cycle {cycle}: {text}"
        self.own_errors.append(message)
        if self.device.strict:
            raise AssertionError(message)

    def _check_latency(self):
        if self.rd_latency < self.device.rl:
            raise ValueError(f"rd_latency {self.rd_latency} is below the "
                             f"device read latency {self.device.rl}")

    # A new set point brings its own WL and default read latency. The
    # environment calls set_wl again if it programs a different WL.
    def set_set_point(self, sp):
        point = spec.SET_POINTS[sp]
        self.sp = sp
        self.wl = point["WL"]
        self.device.wl_override = None
        self.device.set_clock(sp, point["period_ns"])
        self.rd_latency = self.fixed_latency or point["rd_latency"]
        self.device.response_cycles = self.rd_latency
        self._check_latency()

    def set_wl(self, cycles):
        if cycles < 2:
            raise ValueError(f"WL {cycles} is below the smallest supported 2")
        self.wl = cycles
        self.device.set_write_latency(cycles)

    def set_rd_latency(self, cycles):
        self.fixed_latency = cycles
        self.rd_latency = cycles
        self.device.response_cycles = cycles
        self._check_latency()

    def set_drawn_latency(self, low, high, seed=None):
        """Draw each RD's read latency from low to high, None for fixed."""
        if seed is not None:
            self.random.seed(seed)
        if low is None:
            self.drawn_latency = None
            return
        if low < self.device.rl or high < low or high + 3 > RD_LAST_BEAT_LIMIT:
            raise ValueError(f"drawn read latency {low} to {high} outside "
                             f"{self.device.rl} to {RD_LAST_BEAT_LIMIT - 3}")
        self.drawn_latency = (low, high)

    def set_ca_latency(self, cycles, jitter=0):
        if cycles < 1 or jitter < 0:
            raise ValueError(f"CA sample latency {cycles} with jitter {jitter}")
        self.ca_latency = cycles
        self.ca_jitter = jitter

    # -------------------------------------------------------------------------
    # Pins
    # -------------------------------------------------------------------------
    def pins(self, reset_n, cke, time):
        if not reset_n:
            for shadow in self.shadows:
                shadow.reset()
            self.writes.clear()
            self.reads.clear()
            self.mrrs.clear()
            self.ca_returns.clear()
            self.wl_returns.clear()
        self.device.set_pins(reset_n, cke, time)

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    def command(self, cycle, time, code, rank=0, bank=0, row=0, col=0, mrf=0,
                mrv=0):
        name = COMMAND_NAMES.get(code)
        if name is None:
            self._error(cycle, f"command code {code} with cmd_valid high")
            return
        if rank >= len(self.shadows):
            self._error(cycle, f"{name} to rank {rank}, not fitted")
            return
        if name in ("MRW", "MRR") and mrf >= len(FIELD_NAMES):
            self._error(cycle, f"{name} of field code {mrf}")
            return
        if name == "MRW" and FIELD_NAMES[mrf] in READ_ONLY:
            self._error(cycle, f"MRW of {FIELD_NAMES[mrf]}, which is read only")
            return
        if name == "MPC":
            if mrf >= len(MPC_NAMES):
                self._error(cycle, f"MPC of operation code {mrf}")
                return
            name = MPC_NAMES[mrf]
        self.commands[name] += 1
        for listener in self.listeners:
            listener(self.channel, time, name, rank, mrf, mrv)

        frames = pack_command(name, rank, bank, row, col, mrf, mrv,
                              self.shadows[rank])
        self.device.cycle = cycle
        result = self.device.issue(frames, time)
        if result is None:
            return
        if name in WRITE_PATH:
            lanes = self.device.write_fails(name, rank, self.lane_wr[2 * rank:2 * rank + 2],
                                            time)
            self.writes.append([cycle + self.wl, result.key, [], name, rank, lanes, mrv,
                                tuple(self.lane_wr[2 * rank:2 * rank + 2])])
        elif name in READ_PATH:
            line = result.data
            beats = [int.from_bytes(line[16 * beat:16 * beat + 16], "little")
                     for beat in range(4)]
            lanes = self.device.read_fails(name, rank, self.lane_rd[2 * rank:2 * rank + 2],
                                           self.lane_vref[2 * rank:2 * rank + 2])
            if lanes:
                self.device.counts[f"{name} outside the read eye"] += 1
                beats = dqeye.corrupt_line(beats, lanes, self.dq_random)
            latency = self.rd_latency
            if self.drawn_latency is not None:
                latency = self.random.randint(*self.drawn_latency)
                seen = self.drawn_seen or (latency, latency)
                self.drawn_seen = (min(seen[0], latency), max(seen[1], latency))
            self.reads.append([cycle + latency, beats,
                               cycle + RD_LAST_BEAT_LIMIT])
        elif name == "MRR":
            self.mrrs.append((cycle + self.rd_latency,
                              decode_field(mrf, result.value)))

    # -------------------------------------------------------------------------
    # Write data
    # -------------------------------------------------------------------------
    def write_beat(self, cycle, valid, data):
        head = self.writes[0] if self.writes else None
        inside = head is not None and head[0] <= cycle
        for entry in self.writes:
            delays = tuple(self.lane_wr[2 * entry[4]:2 * entry[4] + 2])
            if delays != entry[7]:
                self._error(cycle, f"write DQ delay of rank {entry[4]} changed from "
                            f"{list(entry[7])} to {list(delays)} between a {entry[3]} "
                            "and its last beat")
                entry[7] = delays
        if valid:
            if inside:
                head[2].append(data)
                self.wr_beats += 1
            else:
                self._error(cycle, "wr_valid high outside a write window")
        elif inside:
            self._error(cycle, f"write beat {len(head[2])} missing "
                        f"(WR data window starts in cycle {head[0]})")
            head[2].append(None)

        if inside and cycle >= head[0] + 3:
            self.writes.popleft()
            beats = [beat if beat is not None else 0 for beat in head[2][:4]]
            _, key, _, name, rank, lanes, seed, _ = head
            if name == "WR_FIFO" and beats != dqeye.fifo_line(seed):
                self._error(cycle, f"WR_FIFO data to rank {rank} is not the "
                            f"FIFO pattern of seed {seed:#04x}")
            if lanes:
                beats = dqeye.corrupt_line(beats, lanes, self.dq_random)
            line = b"".join(beat.to_bytes(16, "little") for beat in beats)
            if name == "WR_FIFO":
                self.device.write_fifo(rank, line)
            else:
                self.device.write_line(key, line)
            if self.writes and self.writes[0][0] <= cycle:
                self._error(cycle, "write data windows overlap")

    # -------------------------------------------------------------------------
    # Read and MRR return
    # -------------------------------------------------------------------------
    # An idle cycle goes only between two beats of one RD, and only when
    # every queued RD can still end by its last-beat limit after it.
    def _gap_fits(self, cycle):
        end = cycle
        for due, beats, limit in self.reads:
            end = max(end + 1, due) + len(beats) - 1
            if end > limit:
                return False
        return True

    def read_beat(self, cycle):
        head = self.reads[0]
        if cycle < head[0]:
            return None
        if self.rd_gap_prob and len(head[1]) < 4 and \
                self.random.random() < self.rd_gap_prob and self._gap_fits(cycle):
            self.rd_gaps += 1
            return None
        if cycle > head[2]:
            self.rd_late += 1
        beats = head[1]
        beat = beats.pop(0)
        if not beats:
            self.reads.popleft()
        self.rd_beats += 1
        return beat

    def mrr_response(self, cycle):
        if cycle < self.mrrs[0][0]:
            return None
        return self.mrrs.popleft()[1]

    # -------------------------------------------------------------------------
    # Lane settings and write leveling
    # -------------------------------------------------------------------------
    def set_lanes(self, wl, wr, rd, vref):
        for field in range(4):
            self.lane_wl[field] = (wl >> 6 * field) & 0x3F
            self.lane_wr[field] = (wr >> 6 * field) & 0x3F
            self.lane_rd[field] = (rd >> 6 * field) & 0x3F
            self.lane_vref[field] = (vref >> 7 * field) & 0x7F

    def wl_pulse(self, cycle):
        ranks = self.device.leveling_ranks()
        if len(ranks) != 1:
            self._error(cycle, f"wl_pulse with ranks {ranks} in write leveling")
            return
        rank = ranks[0]
        level = 0
        for lane in range(2):
            delay = self.lane_wl[2 * rank + lane]
            level |= self.device.level_sample(rank, lane, delay, self.dq_random) << lane
        self.device.counts["WR_LEV pulse"] += 1
        if self.level_log is not None:
            delays = tuple(self.lane_wl[2 * rank:2 * rank + 2])
            self.level_log.append((cycle, rank, delays, level))
        self.wl_returns.append((cycle + WL_LATENCY, level))

    def wl_sample(self, cycle):
        if cycle < self.wl_returns[0][0]:
            return None
        return self.wl_returns.popleft()[1]

    # -------------------------------------------------------------------------
    # Raw CA path
    # -------------------------------------------------------------------------
    def ca_delays(self, taps):
        self.device.set_ca_delays(taps)

    def ca_pattern(self, cycle, time, rank, pattern, vref):
        sample = self.device.ca_pattern(rank, pattern, vref, time)
        if sample is None:
            return
        due = cycle + self.ca_latency
        if self.ca_jitter:
            due += self.random.randint(0, self.ca_jitter)
        due = max(due, self.ca_last_due + 1)
        self.ca_last_due = due
        self.ca_returns.append((due, sample))

    def ca_sample(self, cycle):
        if cycle < self.ca_returns[0][0]:
            return None
        return self.ca_returns.popleft()[1]


# -----------------------------------------------------------------------------
# cocotb component
# -----------------------------------------------------------------------------
class PhyModel:
    def __init__(self, dut, channel, device, sp=3, rd_latency=None,
                 rd_gap_prob=0.0, seed=1, drive_freq=False, drive_ca=True,
                 advance_every=256, drive_dq=False):
        self.dut = dut
        self.core = PhyCore(channel, device, sp, rd_latency, rd_gap_prob, seed)
        self.device = device
        self.drive_freq = drive_freq
        self.drive_ca = drive_ca
        self.drive_dq = drive_dq
        self.lanes_changed = drive_dq
        self.advance_every = advance_every
        self.cycle = 0
        self.pins_changed = True
        self.task = None
        self.time_source = None

        prefix = f"phy{channel}_"
        names = ["cmd_valid", "cmd", "cmd_rank", "cmd_bank", "cmd_row",
                 "cmd_col", "cmd_mrf", "cmd_mrv", "wr_valid", "wr_data",
                 "rd_valid", "rd_data", "mrr_valid", "mrr_value", "reset_n",
                 "cke"]
        if drive_ca:
            names += ["ca_valid", "ca_rank", "ca_pattern", "ca_vref",
                      "ca_sample_valid", "ca_sample", "ca_delay0", "ca_delay1"]
        if drive_dq:
            names += ["lane_wl_delay", "lane_wr_delay", "lane_rd_delay",
                      "lane_rd_vref", "wl_pulse", "wl_valid", "wl_level"]
        for name in names:
            setattr(self, "port_" + name, getattr(dut, prefix + name))

    # Counters and settings of the core
    @property
    def errors(self):
        return self.core.errors

    @property
    def commands(self):
        return self.core.commands

    @property
    def rd_beats(self):
        return self.core.rd_beats

    @property
    def wr_beats(self):
        return self.core.wr_beats

    @property
    def rd_latency(self):
        return self.core.rd_latency

    @rd_latency.setter
    def rd_latency(self, cycles):
        self.core.set_rd_latency(cycles)

    @property
    def rd_gap_prob(self):
        return self.core.rd_gap_prob

    @rd_gap_prob.setter
    def rd_gap_prob(self, probability):
        self.core.rd_gap_prob = probability

    def set_wl(self, cycles):
        self.core.set_wl(cycles)

    def set_set_point(self, sp):
        self.core.set_set_point(sp)

    def set_drawn_latency(self, low, high=None, seed=None):
        self.core.set_drawn_latency(low, high, seed)

    def set_ca_latency(self, cycles, jitter=0):
        self.core.set_ca_latency(cycles, jitter)

    # -------------------------------------------------------------------------
    # Start
    # -------------------------------------------------------------------------
    def start(self):
        import cocotb

        self.port_rd_valid.value = 0
        self.port_rd_data.value = 0
        self.port_mrr_valid.value = 0
        self.port_mrr_value.value = 0
        if self.drive_ca:
            self.port_ca_sample_valid.value = 0
            self.port_ca_sample.value = 0
        if self.drive_dq:
            self.port_wl_valid.value = 0
            self.port_wl_level.value = 0
            for port in (self.port_lane_wl_delay, self.port_lane_wr_delay,
                         self.port_lane_rd_delay, self.port_lane_rd_vref):
                cocotb.start_soon(self._watch_lanes(port))
        if self.drive_freq:
            self.dut.phy_freq_ack.value = 0
            self.dut.phy_freq_ready.value = 1
            self.dut.phy_freq_ready_sp.value = self.core.sp
        cocotb.start_soon(self._watch(self.port_reset_n))
        cocotb.start_soon(self._watch(self.port_cke))
        self.task = cocotb.start_soon(self._run())
        return self.task

    def finish(self):
        from cocotb.simtime import get_sim_time

        self.device.finish(get_sim_time("ns"))
        return self.errors

    async def _watch(self, port):
        while True:
            await port.value_change
            self.pins_changed = True

    async def _watch_lanes(self, port):
        while True:
            await port.value_change
            self.lanes_changed = True

    def _read_lanes(self):
        self.lanes_changed = False
        self.core.set_lanes(int(self.port_lane_wl_delay.value),
                            int(self.port_lane_wr_delay.value),
                            int(self.port_lane_rd_delay.value),
                            int(self.port_lane_rd_vref.value))

    # Sample on the falling edge, when the outputs registered by the rising
    # edge have settled on every simulator, and drive inputs there so they
    # are set up for the next rising edge. With a time source the device
    # sees the time of the launching rising edge instead, which keeps the
    # spacing of commands exact across a change of period.
    async def _run(self):
        from cocotb.simtime import get_sim_time
        from cocotb.triggers import FallingEdge

        core = self.core
        falling = FallingEdge(self.dut.clk)
        cmd_valid = self.port_cmd_valid
        wr_valid = self.port_wr_valid
        rd_valid = self.port_rd_valid
        rd_data = self.port_rd_data
        mrr_valid = self.port_mrr_valid
        mrr_value = self.port_mrr_value
        rd_high = False
        mrr_high = False
        drive_ca = self.drive_ca
        ca_high = False
        if drive_ca:
            ca_valid = self.port_ca_valid
            ca_sample_valid = self.port_ca_sample_valid
            ca_sample = self.port_ca_sample
        drive_dq = self.drive_dq
        wl_high = False
        if drive_dq:
            wl_pulse = self.port_wl_pulse
            wl_valid = self.port_wl_valid
            wl_level = self.port_wl_level

        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            if self.time_source is None:
                time = get_sim_time("ns")
            else:
                time = self.time_source()

            if self.pins_changed:
                self.pins_changed = False
                core.pins(int(self.port_reset_n.value),
                          int(self.port_cke.value), time)

            if drive_dq and self.lanes_changed:
                self._read_lanes()

            command = int(cmd_valid.value)
            pattern = drive_ca and int(ca_valid.value)
            if command or pattern:
                core.ca_delays(self._ca_taps())
            if command:
                self._command(cycle, time)
            if pattern:
                core.ca_pattern(cycle, time, int(self.port_ca_rank.value),
                                int(self.port_ca_pattern.value),
                                int(self.port_ca_vref.value))

            valid = int(wr_valid.value)
            if valid or core.writes:
                data = int(self.port_wr_data.value) if valid else None
                core.write_beat(cycle, valid, data)

            beat = core.read_beat(cycle) if core.reads else None
            if beat is not None:
                rd_data.value = beat
                if not rd_high:
                    rd_valid.value = 1
                    rd_high = True
            elif rd_high:
                rd_valid.value = 0
                rd_high = False

            value = core.mrr_response(cycle) if core.mrrs else None
            if value is not None:
                mrr_value.value = value
                mrr_valid.value = 1
                mrr_high = True
            elif mrr_high:
                mrr_valid.value = 0
                mrr_high = False

            if drive_ca:
                sample = core.ca_sample(cycle) if core.ca_returns else None
                if sample is not None:
                    ca_sample.value = sample
                    if not ca_high:
                        ca_sample_valid.value = 1
                        ca_high = True
                elif ca_high:
                    ca_sample_valid.value = 0
                    ca_high = False

            if drive_dq:
                if _level(wl_pulse):
                    core.wl_pulse(cycle)
                level = core.wl_sample(cycle) if core.wl_returns else None
                if level is not None:
                    wl_level.value = level
                    if not wl_high:
                        wl_valid.value = 1
                        wl_high = True
                elif wl_high:
                    wl_valid.value = 0
                    wl_high = False

            if cycle % self.advance_every == 0:
                self.device.advance(time)

    def _ca_taps(self):
        return (int(self.port_ca_delay0.value), int(self.port_ca_delay1.value))

    def _command(self, cycle, time):
        code = int(self.port_cmd.value)
        rank = int(self.port_cmd_rank.value)
        name = COMMAND_NAMES.get(code)
        bank = row = col = mrf = mrv = 0
        if name in ("ACT", "RD", "WR", "PRE", "REFPB"):
            bank = int(self.port_cmd_bank.value)
        if name == "ACT":
            row = int(self.port_cmd_row.value)
        elif name in ("RD", "WR"):
            col = int(self.port_cmd_col.value)
        elif name in ("MRW", "MRR", "MPC"):
            mrf = int(self.port_cmd_mrf.value)
            if name != "MRR":
                mrv = int(self.port_cmd_mrv.value)
        self.core.command(cycle, time, code, rank, bank, row, col, mrf, mrv)


# -----------------------------------------------------------------------------
# Frequency handshake
# -----------------------------------------------------------------------------
class FreqBehaviour:
    """How the PHY answers one frequency request.

    ack_delay counts falling edges of clk. The change comes at the first
    falling edge at least change_delay_ns after the acknowledge, or
    late_ready_ns after the withdrawal when that is given, and the ready at
    the first falling edge at least ready_delay_ns after the change.
    """

    def __init__(self, ack=True, ack_delay=4, change=True, change_delay_ns=20,
                 ready=True, ready_delay_ns=60, late_ready_ns=None, tag=None):
        if ack_delay < 1:
            raise ValueError(f"ack_delay {ack_delay} is below one cycle")
        if not ready and late_ready_ns is not None:
            raise ValueError("a late ready needs ready=True")
        if tag is not None and not 0 <= tag < len(spec.SET_POINTS):
            raise ValueError(f"tag {tag} is not a set point")
        for name, value in (("change_delay_ns", change_delay_ns),
                            ("ready_delay_ns", ready_delay_ns),
                            ("late_ready_ns", late_ready_ns)):
            if value is not None and value < 0:
                raise ValueError(f"{name} {value} is negative")
        self.ack = ack
        self.ack_delay = ack_delay
        self.change = change
        self.change_delay_ns = change_delay_ns
        self.ready = ready
        self.ready_delay_ns = ready_delay_ns
        self.late_ready_ns = late_ready_ns
        self.tag = tag

    def __repr__(self):
        fields = ", ".join(f"{name}={value!r}" for name, value in vars(self).items())
        return f"FreqBehaviour({fields})"


def _level(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


class FreqModel:
    """PHY side of the shared frequency handshake, and the clock it owns.

    Outputs change on falling edges. ready falls with the acknowledge and
    rises again only with the ready of a later change, so a missing ready
    leaves it low until the next request is answered.
    """

    def __init__(self, dut, clock, sp, cores=(), devices=(), log=None):
        self.dut = dut
        self.clock = clock
        self.boot_sp = sp
        self.current_sp = sp
        self.cores = list(cores)
        self.devices = list(devices)
        self.log = log
        self.records = []
        self.errors = []
        self.queue = deque()
        self.reset_listeners = []
        self.stable = True
        self.ack_high = False
        self.change_idle = None
        self.change_task = None
        self.serve_task = None
        self.sp_changes = []
        self.open_request = None

    def plan(self, *behaviours):
        for behaviour in behaviours:
            if not isinstance(behaviour, FreqBehaviour):
                raise TypeError(f"{behaviour!r} is not a FreqBehaviour")
        self.queue.extend(behaviours)

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    def start(self):
        import cocotb
        from cocotb.triggers import Event

        self.change_idle = Event()
        self.change_idle.set()
        self._drive_boot()
        self.serve_task = cocotb.start_soon(self._serve())
        cocotb.start_soon(self._watch_reset())
        cocotb.start_soon(self._watch_sp())

    def _drive_boot(self):
        dut = self.dut
        dut.phy_freq_ack.value = 0
        dut.phy_freq_ready.value = 1
        dut.phy_freq_ready_sp.value = self.boot_sp
        self.ack_high = False

    def _now_ps(self):
        return self.clock.now_ps()

    def _error(self, text):
        message = f"freq {self._now_ps() / 1000:.3f} ns: {text}"
        self.errors.append(message)
        if self.log is not None:
            self.log.error(message)

    async def _watch_reset(self):
        from cocotb.triggers import FallingEdge

        while True:
            await FallingEdge(self.dut.rst_n)
            self._reset()

    def _reset(self):
        import cocotb

        for task in (self.serve_task, self.change_task):
            if task is not None and not task.done():
                task.cancel()
        self.change_task = None
        self.open_request = None
        self._drive_boot()
        self.change_idle.set()
        self._set_stable(True)
        if self.current_sp != self.boot_sp:
            if _level(self.dut.clk):
                cocotb.start_soon(self._boot_clock_at_fall())
                self.current_sp = self.boot_sp
                for core in self.cores:
                    core.set_set_point(self.boot_sp)
            else:
                self._set_clock(self.boot_sp)
        for listener in self.reset_listeners:
            listener()
        self.serve_task = cocotb.start_soon(self._serve())

    async def _boot_clock_at_fall(self):
        from cocotb.triggers import FallingEdge

        await FallingEdge(self.dut.clk)
        self.clock.change(spec.period_ps(self.boot_sp))

    # -------------------------------------------------------------------------
    # Clock and device window
    # -------------------------------------------------------------------------
    def _set_clock(self, sp):
        self.current_sp = sp
        self.clock.change(spec.period_ps(sp))
        for core in self.cores:
            core.set_set_point(sp)

    def _set_stable(self, stable):
        self.stable = stable
        time = self._now_ps() / 1000
        for device in self.devices:
            device.set_clock_stable(stable, time)

    # -------------------------------------------------------------------------
    # Sequencer side rules
    # -------------------------------------------------------------------------
    async def _watch_sp(self):
        signal = self.dut.phy_freq_sp
        while True:
            await signal.value_change
            if self.open_request is not None:
                self.sp_changes.append(self._now_ps())

    def _check_sp_stable(self, record, fall_ps):
        start = round(record["t_req"] * 1000)
        moved = [t for t in self.sp_changes if start < t < fall_ps]
        if moved:
            self._error(f"phy_freq_sp changed at {moved[0] / 1000:.3f} ns "
                        f"while the request of {record['t_req']:.3f} ns "
                        "was high")
        self.sp_changes = []

    # -------------------------------------------------------------------------
    # Requests
    # -------------------------------------------------------------------------
    async def _serve(self):
        from cocotb.triggers import FallingEdge, RisingEdge

        request = self.dut.phy_freq_req
        falling = FallingEdge(self.dut.clk)
        while True:
            if not _level(request):
                await RisingEdge(request)
                await falling
                if not _level(request):
                    continue
            await self._answer()

    async def _withdrawn(self):
        """Wait for the request to go low; return the time it was seen low."""
        from cocotb.triggers import FallingEdge

        request = self.dut.phy_freq_req
        if _level(request):
            await FallingEdge(request)
        fall_ps = self._now_ps()
        await FallingEdge(self.dut.clk)
        return fall_ps

    async def _answer(self):
        import cocotb
        from cocotb.triggers import FallingEdge

        dut = self.dut
        falling = FallingEdge(dut.clk)
        behaviour = self.queue.popleft() if self.queue else FreqBehaviour()
        record = {
            "sp":         _level(dut.phy_freq_sp),
            "t_req":      self._now_ps() / 1000,
            "t_ack":      None,
            "t_change":   None,
            "t_ready":    None,
            "t_withdraw": None,
            "t_ack_low":  None,
            "clock_sp":   None,
            "behaviour":  behaviour,
        }
        self.records.append(record)
        self.open_request = record
        # The device times tFC from the rising edge that raised the request
        launch = self.clock.launch_ns()
        for device in self.devices:
            device.clock_request(launch)
        self.sp_changes = []
        if self.ack_high:
            self._error("phy_freq_req raised while phy_freq_ack is still high")

        # Acknowledge after any earlier change, unless withdrawn first. The
        # wait polls each edge rather than use First, because a reset cancels
        # this task and a task cancelled inside First does not end cleanly.
        acked = False
        if behaviour.ack:
            while not self.change_idle.is_set() and _level(dut.phy_freq_req):
                await falling
            count = 0
            while _level(dut.phy_freq_req) and count < behaviour.ack_delay:
                await falling
                count += 1
            if _level(dut.phy_freq_req):
                dut.phy_freq_ack.value = 1
                dut.phy_freq_ready.value = 0
                self.ack_high = True
                acked = True
                record["t_ack"] = self._now_ps() / 1000
                self._set_stable(False)
                if behaviour.late_ready_ns is None:
                    self.change_task = cocotb.start_soon(
                        self._change(record, behaviour, behaviour.change_delay_ns))

        # Withdrawal
        fall_ps = await self._withdrawn()
        record["t_withdraw"] = self._now_ps() / 1000
        self._check_sp_stable(record, fall_ps)
        self.open_request = None
        if not acked:
            return
        if behaviour.late_ready_ns is not None:
            self.change_task = cocotb.start_soon(
                self._change(record, behaviour, behaviour.late_ready_ns))
        early = False
        for _ in range(behaviour.ack_delay - 1):
            await falling
            if _level(dut.phy_freq_req) and not early:
                early = True
                self._error("phy_freq_req raised while phy_freq_ack is still high")
        dut.phy_freq_ack.value = 0
        self.ack_high = False
        record["t_ack_low"] = self._now_ps() / 1000

    async def _change(self, record, behaviour, delay_ns):
        from cocotb.triggers import FallingEdge, Timer

        self.change_idle.clear()
        falling = FallingEdge(self.dut.clk)
        delay_ps = round(delay_ns * 1000)
        if delay_ps > 0:
            await Timer(delay_ps, unit="ps")
        await falling
        target = record["sp"] if behaviour.tag is None else behaviour.tag
        if behaviour.change:
            self._set_clock(target)
            record["t_change"] = self._now_ps() / 1000
        record["clock_sp"] = self.current_sp

        if behaviour.ready:
            delay_ps = round(behaviour.ready_delay_ns * 1000)
            if delay_ps > 0:
                await Timer(delay_ps, unit="ps")
            await falling
            self.dut.phy_freq_ready_sp.value = self.current_sp
            self.dut.phy_freq_ready.value = 1
            record["t_ready"] = self._now_ps() / 1000
            self._set_stable(True)
        self.change_idle.set()
