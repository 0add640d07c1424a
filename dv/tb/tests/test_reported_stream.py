# =============================================================================
# test_reported_stream.py : in-order row streams against the SP0 targets
# =============================================================================

import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from pdm_tb import spec
from pdm_tb.env import FULL_STROBE, TopEnv
from pdm_tb.figures import report
from pdm_tb.inorder import READ, WRITE, InOrderMaster
from pdm_tb.phy import COMMAND_NAMES, MPC_NAMES, READ_PATH, WRITE_PATH

# -----------------------------------------------------------------------------
# Traffic and window
# -----------------------------------------------------------------------------
ROW_BITS      = 14
ROWS          = 8
LINES         = 64
WRITE_SHARE   = 2 / 3
IDS           = 64
WARM_CYCLES   = 3_000
WINDOW_CYCLES = 20_000
RD_LATENCY    = 10
DRAWN_LATENCY = (10, 30)
RD_GAP_PROB   = 0.25
TARGET        = {False: 80.0, True: 68.0}

# SP0 timing of the stream as it was given. tRTP, tWRPRE and tRFCpb are
# below the device model's minimums (5, 16 and 56 cycles). The reported
# stream cases program those minimums instead, and with the given timing
# the device model holds the three rules at the given values.
GIVEN_TIMING = {
    "tRCD": 8, "tRPpb": 8, "tRPab": 9, "tRAS": 17, "tRC": 25, "tRRD": 4,
    "tFAW": 16, "tRTP": 3, "tWRPRE": 15, "tCCD": 4, "tRTRS": 5, "tRTW": 9,
    "tWTR": 12, "tWTRR": 9, "WL": 4, "TREFI": 192, "tRFCpb": 36,
    "tPBR2PBR": 36, "DERATE": 1, "ALL_BANK": 0,
}
RAISED = ("tRTP", "tWRPRE", "tRFCpb")


def sp0_values(given):
    values = spec.set_point_values(0)
    values.update(GIVEN_TIMING)
    if not given:
        minimum = spec.timing_registers(0)
        for name in RAISED:
            values[name] = max(values[name], minimum[name])
    return values


def request(rng, address, ids):
    ident = rng.randrange(ids)
    if rng.random() < WRITE_SHARE:
        beats = [(rng.getrandbits(128), FULL_STROBE) for _ in range(4)]
        return WRITE, address, ident, beats
    return READ, address, ident, None


def blocks_of(port):
    return [(row << 16) | (bank << 12)
            for bank in (2 * port, 2 * port + 1) for row in range(ROWS)]


def stream(rng, port, ids, order="rows"):
    """Full-line INCR bursts over the 16 row blocks of a port, in order.

    The rows order takes row 0 of both banks, then row 1 of both, and the
    banks order takes rows 0 to 7 of the first bank, then of the second.
    """
    blocks = blocks_of(port)
    if order == "rows":
        blocks = [(row << 16) | (bank << 12) for row in range(ROWS)
                  for bank in (2 * port, 2 * port + 1)]
    while True:
        for block in blocks:
            for line in range(LINES):
                yield request(rng, block | (line << 6), ids)


async def preload(env):
    """Write every line that the ports can reach, so that every read is
    checked against written data."""
    for index, port in enumerate(env.ports):
        for block in blocks_of(index):
            beats = [(env.rng.getrandbits(128), FULL_STROBE)
                     for _ in range(4 * LINES)]
            port.write_nowait(block, beats, awid=index)
    await env.drain()


def open_rows(rng, port, ids):
    """Full-line INCR bursts at random lines of row 0 of a port's banks."""
    banks = (2 * port, 2 * port + 1)
    while True:
        address = (rng.choice(banks) << 12) | (rng.randrange(LINES) << 6)
        yield request(rng, address, ids)


# -----------------------------------------------------------------------------
# PHY beat monitor
# -----------------------------------------------------------------------------
class BeatMonitor:
    """Counts the data beats of both PHY interfaces and the host handshakes.

    Every RD and WR on the command port is labelled host or ECC by the row
    that the last ACT opened in its bank (the carve-out is the top eighth of
    the rows), and each beat of phyN_wr_valid and phyN_rd_valid takes the
    label of the oldest command of its direction, four beats a command.
    Commands and beats are sampled on the falling edge, as the PHY model
    samples them.
    """

    def __init__(self, env):
        self.env = env
        self.counting = False
        self.cycles = 0
        self.beats = Counter()
        self.commands = Counter()
        self.channel_commands = [Counter(), Counter()]
        self.idle = [0, 0]
        self.turns = [0, 0]
        self.host = Counter()
        self.trace = []
        self.task = cocotb.start_soon(self._run())

    def _label(self, open_rows, channel, rank, bank):
        row = open_rows.get((channel, rank, bank))
        if row is None:
            return "unopened"
        return "ecc" if row >> (ROW_BITS - 3) == 0x7 else "host"

    async def _run(self):
        dut = self.env.dut
        phy = []
        for channel in range(2):
            names = ("cmd_valid", "cmd", "cmd_rank", "cmd_bank", "cmd_row",
                     "cmd_mrf", "wr_valid", "rd_valid")
            phy.append({name: getattr(dut, f"phy{channel}_{name}") for name in names})
        axi = []
        for index in range(4):
            names = ("wvalid", "wready", "rvalid", "rready")
            axi.append({name: getattr(dut, f"s{index}_axi_{name}") for name in names})
        open_rows = {}
        pending = [{WRITE: deque(), READ: deque()} for _ in range(2)]
        last = [None, None]
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            counting = self.counting
            if counting:
                self.cycles += 1
            for channel, ports in enumerate(phy):
                if int(ports["cmd_valid"].value):
                    name = COMMAND_NAMES.get(int(ports["cmd"].value), "unknown")
                    if name == "MPC":
                        name = MPC_NAMES[int(ports["cmd_mrf"].value)]
                    rank = int(ports["cmd_rank"].value)
                    if name in ("ACT", "RD", "WR", "PRE", "REFPB"):
                        bank = int(ports["cmd_bank"].value)
                    if name == "ACT":
                        open_rows[(channel, rank, bank)] = int(ports["cmd_row"].value)
                    if name in READ_PATH or name in WRITE_PATH:
                        kind = WRITE if name in WRITE_PATH else READ
                        label = self._label(open_rows, channel, rank, bank) \
                            if name in ("RD", "WR") else "training"
                        pending[channel][kind].append([label, 4])
                    if counting:
                        self.commands[name] += 1
                        self.channel_commands[channel][name] += 1
                        if name in ("ACT", "RD", "WR", "REFPB", "REFAB"):
                            self.trace.append((self.cycles, channel, name, rank,
                                               bank if name != "REFAB" else None))
                moved = None
                for kind, signal in ((WRITE, "wr_valid"), (READ, "rd_valid")):
                    if not int(ports[signal].value):
                        continue
                    moved = kind
                    queue = pending[channel][kind]
                    label = "unmatched"
                    if queue:
                        label = queue[0][0]
                        queue[0][1] -= 1
                        if not queue[0][1]:
                            queue.popleft()
                    if counting:
                        self.beats[(channel, kind, label)] += 1
                if counting:
                    if moved is None:
                        self.idle[channel] += 1
                    elif last[channel] is not None and moved != last[channel]:
                        self.turns[channel] += 1
                if moved is not None:
                    last[channel] = moved
            if counting:
                for ports in axi:
                    if int(ports["wvalid"].value) and int(ports["wready"].value):
                        self.host[WRITE] += 1
                    if int(ports["rvalid"].value) and int(ports["rready"].value):
                        self.host[READ] += 1

    def gaps(self, channel):
        """Idle DQ cycles between bursts of a channel, by their cause.

        A burst holds the DQ pins from WL (WR) or RL (RD) after its command.
        A gap between bursts of opposite directions is a turnaround. A gap
        between bursts of one direction is put down to an ACT of the second
        burst's bank, else to a refresh, issued since the first burst's
        command, and otherwise to the lack of a ready command.
        """
        point = spec.SET_POINTS[0]
        delay = {"WR": point["WL"], "RD": point["RL"]}
        causes = Counter()
        previous = None
        since = []
        for cycle, trace_channel, name, rank, bank in self.trace:
            if trace_channel != channel:
                continue
            if name not in delay:
                since.append((name, rank, bank))
                continue
            start = cycle + delay[name]
            if previous is not None:
                gap = start - previous[1] - 4
                if previous[0] != name:
                    cause = "write to read" if name == "RD" else "read to write"
                elif ("ACT", rank, bank) in since:
                    cause = "row opened"
                elif any(entry[0] in ("REFPB", "REFAB") for entry in since):
                    cause = "refresh"
                else:
                    cause = "no command"
                if gap > 0:
                    causes[cause] += gap
            previous = (name, start)
            since = []
        return dict(causes)

    def total(self, label=None, kind=None):
        return sum(count for (_, direction, name), count in self.beats.items()
                   if (label is None or name == label)
                   and (kind is None or direction == kind))


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------
def option(name, default):
    value = cocotb.plusargs.get(f"stream_{name}")
    if value is None:
        return default
    return type(default)(value)


async def run_stream(dut, name, ecc, latency=RD_LATENCY, queues="shared",
                     timing="raised", traffic="stream", order="rows",
                     drawn=False, preloaded=False):
    seed = option("seed", 1)
    latency = option("rdlat", latency)
    queues = option("queues", queues)
    given = option("timing", timing) == "given"
    window = option("window", 2)
    ids = option("ids", IDS)
    order = option("order", order)
    drawn = option("drawn", int(drawn)) != 0
    preloaded = option("preload", int(preloaded)) != 0

    env = TopEnv(dut, sp=0, row_bits=ROW_BITS, two_ranks=True, bank_xor=False,
                 seed=seed)
    await env.start(watchdog=200_000)
    for channel, model in enumerate(env.phys):
        if drawn:
            latency = DRAWN_LATENCY[0]
            model.rd_latency = latency
            model.set_drawn_latency(*DRAWN_LATENCY, seed=seed * 16 + 8 + channel)
            model.rd_gap_prob = RD_GAP_PROB
        else:
            model.rd_latency = latency
    if given:
        for device in env.devices:
            device.set_minimum_cycles({rule: GIVEN_TIMING[rule] for rule in RAISED})
    await env.program()
    for address, value in spec.register_writes({0: sp0_values(given)}):
        await env.write_reg(address, value)
    await env.initialize()
    if ecc:
        await env.set_ecc(True)
    if preloaded:
        await preload(env)

    # Traffic
    monitor = BeatMonitor(env)
    masters = []
    for index, port in enumerate(env.ports):
        rng = random.Random(seed * 16 + index)
        if traffic == "stream":
            sequence = stream(rng, index, ids, order)
        else:
            sequence = open_rows(rng, index, ids)
        master = InOrderMaster(port, sequence, window=window, queues=queues)
        master.start()
        masters.append(master)

    # Window
    await ClockCycles(dut.clk, WARM_CYCLES)
    stalls = [dict(master.stalls) for master in masters]
    monitor.counting = True
    await ClockCycles(dut.clk, WINDOW_CYCLES)
    monitor.counting = False
    stalls = [{kind: master.stalls[kind] - start[kind] for kind in start}
              for master, start in zip(masters, stalls)]
    for master in masters:
        master.stop()

    # Figures
    peak = 2 * monitor.cycles
    data = monitor.total()
    host = monitor.total("host")
    ecc_beats = monitor.total("ecc")
    counted = host if ecc else data
    efficiency = 100.0 * counted / peak
    fills = monitor.total("ecc", READ)
    write_backs = monitor.total("ecc", WRITE)
    fill_share = 100.0 * fills / data if data else 0.0
    write_back_share = 100.0 * write_backs / data if data else 0.0
    acts = [counts["ACT"] for counts in monitor.channel_commands]
    gap_cycles = [model.core.rd_gaps for model in env.phys]
    latencies = [model.core.drawn_seen for model in env.phys]
    axi_beats = monitor.host[WRITE] + monitor.host[READ]
    env.log.info("commands in the window %s", dict(monitor.commands))
    env.log.info("beats by channel, direction and label %s", dict(monitor.beats))
    env.log.info("DFI cycles without a data beat %s, direction changes %s",
                 monitor.idle, monitor.turns)
    env.log.info("address cycles waiting for ready per port %s", stalls)
    env.log.info("AXI W and R beats %s", dict(monitor.host))
    gaps = [monitor.gaps(channel) for channel in range(2)]
    env.log.info("idle DQ cycles by cause per channel %s", gaps)
    env.log.info("requests passed over by the other channel per port %s",
                 [len(master.ahead) for master in masters])
    label = "host beats" if ecc else "data beats"
    if drawn:
        latency_text = (f"latency drawn {DRAWN_LATENCY[0]} to "
                        f"{DRAWN_LATENCY[1]} (seen {latencies}), read beat "
                        f"gaps {gap_cycles}")
    else:
        latency_text = f"latency {latency}"
    setup = f"stream by {order}" if traffic == "stream" else "open rows"
    report(f"{name} seed {seed} {setup} {latency_text} "
           f"{queues} window {window} ids {ids} "
           f"{'given' if given else 'raised'} timing"
           f"{', preloaded' if preloaded else ''}: {label} {counted} of "
           f"{peak} ({efficiency:.1f}%), all PHY beats {data}, ECC beats "
           f"{ecc_beats} (fills {fill_share:.1f}%, write-backs "
           f"{write_back_share:.1f}% of PHY beats), ACTs per channel {acts}, "
           f"AXI beats {axi_beats}, idle {monitor.idle}, "
           f"turns {monitor.turns}, gaps {gaps}")

    # Drain, then check the device and reference models
    await env.drain()
    env.log.info("device rule violations per channel %s",
                 [dict(device.rule_counts) for device in env.devices])
    await env.finish()

    assert monitor.cycles == WINDOW_CYCLES, f"window of {monitor.cycles} cycles"
    assert monitor.total("unmatched") == 0, "PHY beats without a command"
    assert monitor.total("unopened") == 0, "RD or WR to a bank without an ACT"
    if drawn:
        assert all(seen is not None and seen[0] < seen[1] for seen in latencies), \
            f"read latencies {latencies} not drawn"
        assert all(gap_cycles), f"no read beat gaps {gap_cycles}"
        late = [model.core.rd_late for model in env.phys]
        assert not any(late), f"read beats past the last-beat limit {late}"
    target = TARGET[ecc]
    assert efficiency >= target, (
        f"efficiency {efficiency:.1f}% below the {target:.0f}% target "
        f"({counted} {label} of {peak})")


@cocotb.test()
async def reported_stream_ecc_off(dut):
    await run_stream(dut, "reported_stream_ecc_off", ecc=False)


@cocotb.test()
async def reported_stream_ecc_on(dut):
    await run_stream(dut, "reported_stream_ecc_on", ecc=True)


@cocotb.test()
async def reported_stream_ecc_on_latency30(dut):
    await run_stream(dut, "reported_stream_ecc_on_latency30", ecc=True,
                     latency=30)


@cocotb.test()
async def reported_stream_ecc_on_split(dut):
    await run_stream(dut, "reported_stream_ecc_on_split", ecc=True,
                     queues="split")


# -----------------------------------------------------------------------------
# Given timing, rows 0 to 7 of each bank in turn
# -----------------------------------------------------------------------------
@cocotb.test()
async def sequential_streams_ecc_on_latency30(dut):
    await run_stream(dut, "sequential_streams_ecc_on_latency30", ecc=True,
                     latency=30, timing="given", order="banks",
                     preloaded=True)


@cocotb.test()
async def sequential_streams_ecc_on_drawn_latency(dut):
    await run_stream(dut, "sequential_streams_ecc_on_drawn_latency", ecc=True,
                     timing="given", order="banks", drawn=True,
                     preloaded=True)


@cocotb.test()
async def sequential_streams_ecc_off_drawn_latency(dut):
    await run_stream(dut, "sequential_streams_ecc_off_drawn_latency", ecc=False,
                     timing="given", order="banks", drawn=True,
                     preloaded=True)


# -----------------------------------------------------------------------------
# Given timing, random lines of row 0 of each port's two banks
# -----------------------------------------------------------------------------
@cocotb.test()
async def open_rows_random_columns_ecc_on(dut):
    await run_stream(dut, "open_rows_random_columns_ecc_on", ecc=True,
                     timing="given", traffic="open_rows", drawn=True,
                     preloaded=True)


@cocotb.test()
async def open_rows_random_columns_ecc_off(dut):
    await run_stream(dut, "open_rows_random_columns_ecc_off", ecc=False,
                     timing="given", traffic="open_rows", drawn=True,
                     preloaded=True)
