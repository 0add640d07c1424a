# =============================================================================
# refresh_tb.py : cocotb tests of the refresh engine
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# -----------------------------------------------------------------------------
# Project encodings
# -----------------------------------------------------------------------------
NOP, ACT, RD, WR, PRE = 0, 1, 2, 3, 4
REFPB, REFAB, MRW, MRR, ZQSTART, ZQLATCH = 6, 7, 8, 9, 10, 11
MRF_REF_RATE = 8
RATE_4X, RATE_2X, RATE_1X, RATE_HALF, RATE_QUARTER, RATE_DERATE, RATE_HOT = range(7)
BUS_CMDS = (RD, WR, MRR)
# Commands that place no rule on refresh or maintenance to another bank
RANK_FREE_CMDS = (RD, WR, PRE)

# Refresh interval as a multiple of TREFI, from the REF_RATE table
RATE_FACTOR = {
    RATE_4X: (4, 1),
    RATE_2X: (2, 1),
    RATE_1X: (1, 1),
    RATE_HALF: (1, 2),
    RATE_QUARTER: (1, 4),
    RATE_DERATE: (1, 4),
    RATE_HOT: (1, 4),
}

PULLIN_LIMIT = -8
BANKS = 8

# Banks of a rank blocked at once: the next bank and one closed ahead of it
BLOCK_LIMIT = 2

# Cycles from an MRR response to the tick timer using the new rate: the rate
# register, the channel's worse-rate register and the interval register.
RATE_DELAY = 3

# Cycles from the ready bits that a command was decided on to its accept
DECIDE_DELAY = 2


def interval_cycles(trefi, rate):
    mul, div = RATE_FACTOR[rate]
    return max((trefi * mul) // div, 1)


def stored_rate(value):
    return RATE_HOT if value > RATE_HOT else value


def value_of(signal):
    return int(signal.value)


# -----------------------------------------------------------------------------
# Configuration of one run
# -----------------------------------------------------------------------------
class Config:
    def __init__(self, **kwargs):
        self.two_ranks = 1
        self.ref_en = 1
        self.mr4_en = 0
        self.zq_en = 0
        self.trefi = 64
        self.mr4_interval = 900
        self.zq_interval = 1300
        self.postpone = 24
        self.urgent = 14
        # Environment behaviour
        self.p_sched = 0.5
        self.p_refpb_ready = 0.4
        self.p_mr_ready = 0.5
        self.p_mrr_ready = 0.5
        self.p_zql_ready = 0.1
        self.p_busy = 0.5
        self.p_open = 0.5
        self.rate_script = {0: [RATE_1X], 1: [RATE_1X]}
        # Bank-state stand-in in place of random readiness and traffic
        self.device = None
        self.p_close = 0.9
        for key, item in kwargs.items():
            if not hasattr(self, key):
                raise ValueError(f"unknown setting {key}")
            setattr(self, key, item)


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
class RefreshModel:
    """Cycle model of the refresh engine's observable state.

    The debt of a rank rises by one every per-bank interval and falls by one
    for every accepted REFPB (eight for REFAB). The interval is TREFI scaled
    by the worse rate of the ranks in use. Ticks come one interval after the
    first cycle with traffic enabled and after every timing load, and a load
    while running adds one tick of debt. When the interval shrinks below the
    time left, the wait is cut to the new interval.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.started = False
        self.loaded = {"trefi": 0, "mr4": 0, "zq": 0}
        self.rate = [RATE_1X, RATE_1X]
        self.worse = RATE_1X
        self.interval_m1 = 0
        self.derate = False
        self.rate_change = False
        self.debt = [0, 0]
        self.count = [0, 0]
        self.round = [set(), set()]
        self.mr4_count = 0
        self.mr4_pending = [False, False]
        self.mr4_pending_since = [None, None]
        self.mrr_wait = False
        self.mrr_rank = 0
        self.zq_count = [0, 0]
        self.zq_pending = [False, False]
        self.zq_pending_since = [None, None]
        self.zq_active = False
        self.zq_rank = 0
        self.zq_latch = False
        self.pullin_done = False

    def used(self, rank):
        return rank == 0 or self.cfg.two_ranks == 1

    def running(self, rank):
        return self.started and self.cfg.ref_en == 1 and self.used(rank)

    def worse_of(self, rates):
        if self.cfg.two_ranks and rates[1] > rates[0]:
            return rates[1]
        return rates[0]

    def settled(self):
        return all((not self.running(r)) or self.debt[r] == PULLIN_LIMIT for r in range(2))

    def need(self, rank, pullin):
        if not self.running(rank):
            return False
        limit = PULLIN_LIMIT if pullin else 0
        return self.debt[rank] > limit

    def step(self, cycle, inp, accepted):
        """Advance over one cycle. inp holds this cycle's inputs, accepted the
        command accepted from any source, as (cmd, rank, bank, from_refresh)
        or None."""
        cfg = self.cfg
        load = inp["load"]
        settled = self.settled()
        response = inp["mrr_valid"] and self.mrr_wait
        response_rank = self.mrr_rank

        # Ticks of this cycle
        ticks = [False, False]
        next_count = list(self.count)
        for rank in range(2):
            if load:
                next_count[rank] = interval_cycles(cfg.trefi, self.worse) - 1
            elif self.running(rank):
                if self.count[rank] == 0:
                    ticks[rank] = True
                    next_count[rank] = self.interval_m1
                elif self.count[rank] > self.interval_m1:
                    next_count[rank] = self.interval_m1
                else:
                    next_count[rank] = self.count[rank] - 1

        # Debt and round
        for rank in range(2):
            if load:
                if self.running(rank):
                    self.debt[rank] += 1
            elif ticks[rank]:
                self.debt[rank] += 1
        if accepted is not None:
            cmd, rank, bank, _ = accepted
            if cmd == REFPB:
                self.debt[rank] -= 1
                self.round[rank].add(bank)
                if len(self.round[rank]) == BANKS:
                    self.round[rank] = set()
            elif cmd == REFAB:
                self.debt[rank] -= BANKS
                self.round[rank] = set()
        self.count = next_count

        # MR4 polling
        mr4_running = self.started and cfg.mr4_en == 1
        mr4_due = False
        if load:
            self.mr4_count = max(cfg.mr4_interval, 1) - 1
        elif mr4_running:
            if self.mr4_count == 0:
                mr4_due = True
                self.mr4_count = self.loaded["mr4"]
            else:
                self.mr4_count -= 1
        if accepted is not None and accepted[3] and accepted[0] == MRR:
            self.mr4_pending[accepted[1]] = False
            self.mr4_pending_since[accepted[1]] = None
            self.mrr_wait = True
            self.mrr_rank = accepted[1]
        elif inp["mrr_valid"]:
            self.mrr_wait = False
        if mr4_due:
            for rank in range(2):
                if self.used(rank):
                    if not self.mr4_pending[rank]:
                        self.mr4_pending_since[rank] = cycle
                    self.mr4_pending[rank] = True

        # Rate update from an MRR response
        new_rate = list(self.rate)
        self.rate_change = False
        if response:
            value = stored_rate(inp["mrr_value"])
            self.rate_change = value != self.rate[response_rank]
            new_rate[response_rank] = value

        # ZQ
        zq_due = [False, False]
        for rank in range(2):
            zq_running = self.started and cfg.zq_en == 1 and self.used(rank)
            if load:
                self.zq_count[rank] = max(cfg.zq_interval, 1) - 1
            elif zq_running:
                if self.zq_count[rank] == 0:
                    zq_due[rank] = True
                    self.zq_count[rank] = self.loaded["zq"]
                else:
                    self.zq_count[rank] -= 1
        take = (not self.zq_active) and any(
            self.zq_pending[r] and self.used(r) for r in range(2))
        take_rank = 0 if self.zq_pending[0] else 1
        if take:
            self.zq_pending[take_rank] = False
            self.zq_pending_since[take_rank] = None
            self.zq_active = True
            self.zq_rank = take_rank
            self.zq_latch = False
        elif accepted is not None and accepted[3] and accepted[0] == ZQSTART:
            self.zq_latch = True
        elif accepted is not None and accepted[3] and accepted[0] == ZQLATCH:
            self.zq_active = False
            self.zq_latch = False
        for rank in range(2):
            if zq_due[rank]:
                if not self.zq_pending[rank]:
                    self.zq_pending_since[rank] = cycle
                self.zq_pending[rank] = True

        # Registered rate pipeline
        worse_next = self.worse_of(self.rate)
        self.derate = worse_next >= RATE_DERATE
        if load:
            self.interval_m1 = interval_cycles(cfg.trefi, self.worse) - 1
        else:
            self.interval_m1 = interval_cycles(self.loaded["trefi"], self.worse) - 1
        self.worse = worse_next
        self.rate = new_rate

        # Pull-in status is registered
        self.pullin_done = bool(inp["pullin"]) and settled

        # Set-point copies and start
        if load:
            self.loaded["trefi"] = cfg.trefi
            self.loaded["mr4"] = max(cfg.mr4_interval, 1) - 1
            self.loaded["zq"] = max(cfg.zq_interval, 1) - 1
        if inp["traffic_en"]:
            self.started = True


# -----------------------------------------------------------------------------
# Bank-state stand-in
# -----------------------------------------------------------------------------
NEVER = -1000

# Spacing rules and TREFI of the test set points in cycles. Derating is not
# modelled.
SP_TIMING = [
    {"tRFCpb": 56, "tPBR2PBR": 36, "tRPpb": 8, "tRRD": 4, "tRAS": 17, "tRCD": 8,
     "tRTP": 5, "tWRPRE": 16, "TREFI": 195},
    {"tRFCpb": 28, "tPBR2PBR": 18, "tRPpb": 4, "tRRD": 2, "tRAS": 9, "tRCD": 4,
     "tRTP": 4, "tWRPRE": 10, "TREFI": 97},
    {"tRFCpb": 14, "tPBR2PBR": 9, "tRPpb": 2, "tRRD": 1, "tRAS": 5, "tRCD": 2,
     "tRTP": 4, "tWRPRE": 8, "TREFI": 48},
    {"tRFCpb": 7, "tPBR2PBR": 5, "tRPpb": 1, "tRRD": 1, "tRAS": 3, "tRCD": 1,
     "tRTP": 4, "tWRPRE": 8, "TREFI": 24},
]


class Device:
    """Open banks and the cycles of the last ACT, PRE and REFPB of every bank,
    with the REFPB, ACT, PRE and column rules of the command table."""

    def __init__(self, timing):
        self.t = timing
        self.open = [False] * 16
        self.last_act = [NEVER] * 16
        self.last_pre = [NEVER] * 16
        self.last_refpb = [NEVER] * 16
        self.last_rd = [NEVER] * 16
        self.last_wr = [NEVER] * 16
        self.prev_state = None

    def state(self):
        return (list(self.open), list(self.last_act), list(self.last_pre),
                list(self.last_refpb), list(self.last_rd), list(self.last_wr))

    def refpb_legal(self, state, cycle, rank, bank):
        opened, act, pre, refpb = state[:4]
        t = self.t
        i = 8 * rank + bank
        if opened[i] or cycle - pre[i] < t["tRPpb"] or cycle - refpb[i] < t["tRFCpb"]:
            return False
        for other in range(BANKS):
            j = 8 * rank + other
            if other == bank:
                continue
            if cycle - refpb[j] < max(t["tPBR2PBR"], t["tRRD"]) or cycle - act[j] < t["tRRD"]:
                return False
        return True

    def act_legal(self, state, cycle, rank, bank):
        opened, act, pre, refpb = state[:4]
        t = self.t
        i = 8 * rank + bank
        if opened[i] or cycle - pre[i] < t["tRPpb"] or cycle - refpb[i] < t["tRFCpb"]:
            return False
        for other in range(BANKS):
            j = 8 * rank + other
            if other != bank and min(cycle - act[j], cycle - refpb[j]) < t["tRRD"]:
                return False
        return True

    def pre_legal(self, state, cycle, index):
        t = self.t
        return (state[0][index] and cycle - state[1][index] >= t["tRAS"]
                and cycle - state[4][index] >= t.get("tRTP", 0)
                and cycle - state[5][index] >= t.get("tWRPRE", 0))

    def column_legal(self, state, cycle, index):
        return state[0][index] and cycle - state[1][index] >= self.t["tRCD"]

    def apply(self, cycle, cmd, rank, bank):
        i = 8 * rank + bank
        if cmd == ACT:
            self.open[i] = True
            self.last_act[i] = cycle
        elif cmd == PRE:
            self.open[i] = False
            self.last_pre[i] = cycle
        elif cmd == REFPB:
            self.last_refpb[i] = cycle
        elif cmd == RD:
            self.last_rd[i] = cycle
        elif cmd == WR:
            self.last_wr[i] = cycle


# -----------------------------------------------------------------------------
# Environment: timing engine, scheduler and DFI stand-ins plus checks
# -----------------------------------------------------------------------------
class RefreshEnv:
    def __init__(self, dut, cfg, seed):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.model = RefreshModel(cfg)
        self.device = Device(cfg.device) if cfg.device is not None else None
        self.cycle = 0
        self.errors = []
        self.history = deque(maxlen=8)
        self.traffic_en = 0
        self.pullin = 0
        self.load_request = False
        self.mrr_queue = deque()
        self.rate_script = {r: deque(cfg.rate_script[r]) for r in (0, 1)}
        self.stats = {"refpb": [0, 0], "mrr": [0, 0], "zqstart": [0, 0], "zqlatch": [0, 0],
                      "urgent": 0, "max_debt": [-99, -99], "rate_changes": 0,
                      "pullin_done": 0, "ready_misses": 0, "sched": 0, "second": 0}
        self.urgent_only = False
        self.prev_block = 0
        self.zq_starts = []

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    def drive_config(self):
        dut, cfg = self.dut, self.cfg
        dut.cfg_two_ranks.value = cfg.two_ranks
        dut.cfg_ref_en.value = cfg.ref_en
        dut.cfg_mr4_en.value = cfg.mr4_en
        dut.cfg_zq_en.value = cfg.zq_en
        dut.cfg_trefi.value = cfg.trefi
        dut.cfg_mr4_interval.value = cfg.mr4_interval
        dut.cfg_zq_interval.value = cfg.zq_interval
        dut.cfg_postpone.value = cfg.postpone
        dut.cfg_urgent.value = cfg.urgent

    async def reset(self, clock=True):
        dut = self.dut
        if clock:
            Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        self.drive_config()
        for name in ("fsw_traffic_en", "fsw_tim_load", "fsw_pullin_req", "tim_refpb_ready",
                     "tim_refab_ready", "tim_mr_ready", "tim_mrr_ready", "tim_zql_ready",
                     "tim_bank_open", "sched_bank_busy", "dfi_acc_valid", "dfi_acc_cmd",
                     "dfi_acc_rank", "dfi_acc_bank", "dfi_ref_accept", "dfi_mrr_valid",
                     "dfi_mrr_value"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def random_bits(self, width, prob):
        bits = 0
        for i in range(width):
            if self.rng.random() < prob:
                bits |= 1 << i
        return bits

    async def run(self, cycles, on_cycle=None):
        for _ in range(cycles):
            if on_cycle is not None:
                on_cycle(self)
            await self.one_cycle()

    async def one_cycle(self):
        dut, cfg, model = self.dut, self.cfg, self.model
        rng = self.rng
        cycle = self.cycle

        # Inputs that do not depend on this cycle's command
        load = 1 if self.load_request else 0
        self.load_request = False
        inp = {
            "traffic_en": self.traffic_en,
            "load": load,
            "pullin": self.pullin,
            "refpb_ready": self.random_bits(16, cfg.p_refpb_ready),
            "mr_ready": self.random_bits(2, cfg.p_mr_ready),
            "mrr_ready": self.random_bits(2, cfg.p_mrr_ready),
            "zql_ready": self.random_bits(2, cfg.p_zql_ready),
            "busy": self.random_bits(16, cfg.p_busy),
            "open": self.random_bits(16, cfg.p_open),
            "mrr_valid": 0,
            "mrr_value": 0,
        }
        # The ready bits of cycle c account for accepts up to c-2 and hold for
        # an accept in c+2.
        current = None
        if self.device is not None:
            current = self.device.state()
            past = self.device.prev_state or current
            self.device.prev_state = current
            inp["refpb_ready"] = sum(1 << (8 * r + b) for r in range(2) for b in range(BANKS)
                                     if self.device.refpb_legal(past, cycle + 2, r, b))
            inp["open"] = sum(1 << i for i in range(16) if current[0][i])
        if self.mrr_queue and self.mrr_queue[0][0] <= cycle:
            _, value = self.mrr_queue.popleft()
            inp["mrr_valid"] = 1
            inp["mrr_value"] = value
        dut.fsw_traffic_en.value = inp["traffic_en"]
        dut.fsw_tim_load.value = load
        dut.fsw_pullin_req.value = inp["pullin"]
        dut.tim_refpb_ready.value = inp["refpb_ready"]
        dut.tim_refab_ready.value = 0
        dut.tim_mr_ready.value = inp["mr_ready"]
        dut.tim_mrr_ready.value = inp["mrr_ready"]
        dut.tim_zql_ready.value = inp["zql_ready"]
        dut.sched_bank_busy.value = inp["busy"]
        dut.tim_bank_open.value = inp["open"]
        dut.dfi_mrr_valid.value = inp["mrr_valid"]
        dut.dfi_mrr_value.value = inp["mrr_value"]
        await Timer(1, unit="ns")

        # Outputs of this cycle
        ref_valid = value_of(dut.ref_cmd_valid)
        ref_urgent = value_of(dut.ref_cmd_urgent)
        ref_cmd = value_of(dut.ref_cmd)
        ref_rank = value_of(dut.ref_cmd_rank)
        ref_bank = value_of(dut.ref_cmd_bank)
        ref_mrf = value_of(dut.ref_cmd_mrf)
        block = value_of(dut.ref_block)
        debt_raw = value_of(dut.ref_debt)
        rank_rate = value_of(dut.ref_rank_rate)
        derate = value_of(dut.ref_derate)
        rate_change = value_of(dut.ref_rate_change)
        pullin_done = value_of(dut.ref_pullin_done)

        # Scheduler and DFI stand-in
        sched_valid = (rng.random() < cfg.p_sched) or self.urgent_only
        sched_cmd = (rng.choice((ACT, RD, WR, PRE)), rng.randrange(1 + cfg.two_ranks),
                     rng.randrange(BANKS))
        if self.device is not None:
            sched_cmd = self.device_command(current, block)
            sched_valid = sched_cmd is not None and rng.random() < cfg.p_sched
        accepted = None
        ref_accept = 0
        if ref_valid and (ref_urgent or not sched_valid):
            accepted = (ref_cmd, ref_rank, ref_bank, True)
            ref_accept = 1
        elif sched_valid and inp["traffic_en"]:
            accepted = (sched_cmd[0], sched_cmd[1], sched_cmd[2], False)
        if accepted is None:
            dut.dfi_acc_valid.value = 0
            dut.dfi_acc_cmd.value = NOP
            dut.dfi_acc_rank.value = 0
            dut.dfi_acc_bank.value = 0
        else:
            dut.dfi_acc_valid.value = 1
            dut.dfi_acc_cmd.value = accepted[0]
            dut.dfi_acc_rank.value = accepted[1]
            dut.dfi_acc_bank.value = accepted[2]
        dut.dfi_ref_accept.value = ref_accept

        # Checks against the model state of this cycle
        self.check_cycle(inp, accepted, ref_valid, ref_urgent, ref_cmd, ref_rank, ref_bank,
                         ref_mrf, block, debt_raw, rank_rate, derate, rate_change, pullin_done)

        # MRR answers come back a few cycles later with the next scripted rate
        if accepted is not None and accepted[3] and accepted[0] == MRR:
            script = self.rate_script[accepted[1]]
            value = script[0]
            if len(script) > 1:
                script.popleft()
            self.mrr_queue.append((cycle + rng.randint(3, 12), value))

        if self.device is not None and accepted is not None:
            if accepted[3] and accepted[0] == REFPB and not self.device.refpb_legal(
                    current, cycle, accepted[1], accepted[2]):
                self.error(f"REFPB rank {accepted[1]} bank {accepted[2]} breaks a "
                           "spacing rule or hits an open bank")
            if not accepted[3]:
                self.stats["sched"] += 1
            self.device.apply(cycle, *accepted[:3])

        self.history.append({
            "inp": inp,
            "accepted": accepted,
            "debt": list(model.debt),
            "round": [set(model.round[0]), set(model.round[1])],
        })
        model.step(cycle, inp, accepted)
        self.cycle += 1
        await FallingEdge(dut.clk)

    def device_command(self, state, block):
        """A legal command of the scheduler stand-in, or None. Open blocked banks
        are precharged first, and no blocked bank is activated."""
        dev, rng, cycle = self.device, self.rng, self.cycle
        ranks = 1 + self.cfg.two_ranks
        closing = [i for i in range(8 * ranks)
                   if (block >> i) & 1 and dev.pre_legal(state, cycle, i)]
        if closing and rng.random() < self.cfg.p_close:
            i = rng.choice(closing)
            return (PRE, i // 8, i % 8)
        rank = rng.randrange(ranks)
        bank = rng.randrange(BANKS)
        i = 8 * rank + bank
        if not state[0][i]:
            if (block >> i) & 1 or not dev.act_legal(state, cycle, rank, bank):
                return None
            return (ACT, rank, bank)
        if rng.random() < 0.75:
            if dev.column_legal(state, cycle, i):
                return (rng.choice((RD, WR)), rank, bank)
            return None
        if dev.pre_legal(state, cycle, i):
            return (PRE, rank, bank)
        return None

    def past(self, age):
        if len(self.history) < age:
            return None
        return self.history[-age]

    def check_cycle(self, inp, accepted, ref_valid, ref_urgent, ref_cmd, ref_rank, ref_bank,
                    ref_mrf, block, debt_raw, rank_rate, derate, rate_change, pullin_done):
        cfg, model = self.cfg, self.model

        # Debt against the model
        for rank in range(2):
            dut_debt = ((debt_raw >> (8 * rank)) & 0xFF) + PULLIN_LIMIT
            if dut_debt != model.debt[rank]:
                self.error(f"rank {rank} debt {dut_debt}, model {model.debt[rank]}")
            if model.debt[rank] > cfg.postpone:
                self.error(f"rank {rank} debt {model.debt[rank]} above POSTPONE")
            if model.debt[rank] < PULLIN_LIMIT:
                self.error(f"rank {rank} debt {model.debt[rank]} below the pull-in limit")
            self.stats["max_debt"][rank] = max(self.stats["max_debt"][rank], model.debt[rank])

        # Rate outputs
        expect_rate = model.rate[0] | (model.rate[1] << 3)
        if rank_rate != expect_rate:
            self.error(f"ref_rank_rate {rank_rate:#x}, model {expect_rate:#x}")
        if rate_change != int(model.rate_change):
            self.error(f"ref_rate_change {rate_change}, model {int(model.rate_change)}")
        self.stats["rate_changes"] += rate_change
        if derate != int(model.derate):
            self.error(f"ref_derate {derate}, model {int(model.derate)}")

        # Pull-in status
        if pullin_done != int(model.pullin_done):
            self.error(f"ref_pullin_done {pullin_done}, model {int(model.pullin_done)}")
        self.stats["pullin_done"] += pullin_done

        # Bank preference when a bank is blocked
        for rank in range(2):
            now = (block >> (8 * rank)) & 0xFF
            before = (self.prev_block >> (8 * rank)) & 0xFF
            if bin(now).count("1") > BLOCK_LIMIT:
                self.error(f"rank {rank} blocks too many banks {now:#x}")
            added = now & ~before
            if bin(added).count("1") > 1:
                self.error(f"rank {rank} blocks several banks at once {added:#x}")
            elif added:
                self.check_choice(rank, added.bit_length() - 1, before)
                if before:
                    self.check_second(rank)
        self.prev_block = block

        if not ref_valid:
            return

        # Presented command
        if not inp["traffic_en"]:
            self.error("command presented while traffic is stopped")
        if ref_rank == 1 and not cfg.two_ranks:
            self.error("command to rank 1 with one rank")
        decided = self.past(DECIDE_DELAY)
        if ref_cmd == REFPB:
            if not cfg.ref_en:
                self.error("REFPB with refresh disabled")
            if not (block >> (8 * ref_rank + ref_bank)) & 1:
                self.error("REFPB to a bank that is not blocked")
            if decided is not None:
                debt = decided["debt"][ref_rank]
                expect = int(decided["inp"]["pullin"] or debt >= cfg.urgent
                             or debt >= cfg.postpone)
                if ref_urgent != expect:
                    self.error(f"REFPB urgent {ref_urgent} at debt {debt}, expected {expect}")
        elif ref_cmd == MRR:
            if not cfg.mr4_en or ref_mrf != MRF_REF_RATE:
                self.error(f"MRR with MR4 disabled or field {ref_mrf}")
            if ref_urgent:
                self.error("MRR marked urgent")
        elif ref_cmd in (ZQSTART, ZQLATCH):
            if not cfg.zq_en:
                self.error("ZQ with ZQ disabled")
            if ref_urgent:
                self.error("ZQ marked urgent")
        else:
            self.error(f"unexpected command {ref_cmd}")

        if accepted is None or not accepted[3]:
            return
        self.check_accept(accepted, ref_urgent)

    def check_choice(self, rank, bank, before):
        # The choice is made from the inputs of the previous cycle, among the
        # banks of the round that were not blocked yet. When every bank left
        # in the round is blocked, the choice is the first of the next round.
        previous = self.past(1)
        if previous is None:
            return
        done = previous["round"][rank]
        busy = (previous["inp"]["busy"] >> (8 * rank)) & 0xFF
        opened = (previous["inp"]["open"] >> (8 * rank)) & 0xFF
        free = [b for b in range(BANKS) if b not in done and not (before >> b) & 1]
        next_round = not free
        if next_round:
            free = [b for b in range(BANKS) if not (before >> b) & 1]
        idle = [b for b in free if not (busy >> b) & 1]
        closed = [b for b in idle if not (opened >> b) & 1]
        if bank in done and not next_round:
            self.error(f"rank {rank} bank {bank} chosen twice in a round")
        elif bank not in free:
            self.error(f"rank {rank} bank {bank} chosen while already blocked")
        elif closed and bank not in closed:
            self.error(f"rank {rank} bank {bank} chosen over idle closed banks {closed}")
        elif idle and bank not in idle:
            self.error(f"rank {rank} bank {bank} chosen over idle banks {idle}")

    def check_second(self, rank):
        # A second bank is blocked only from a debt above URGENT in the cycle
        # before.
        self.stats["second"] += 1
        previous = self.past(1)
        if previous is not None and previous["debt"][rank] <= self.cfg.urgent:
            self.error(f"rank {rank} blocks a second bank at debt "
                       f"{previous['debt'][rank]}, URGENT {self.cfg.urgent}")

    def check_accept(self, accepted, ref_urgent):
        cmd, rank, bank, _ = accepted
        model = self.model
        decided = self.past(DECIDE_DELAY)
        if decided is None:
            self.error("accept too soon after reset")
            return

        # Ready bits two cycles back
        ready = decided["inp"]
        if cmd == REFPB:
            ok = (ready["refpb_ready"] >> (8 * rank + bank)) & 1
        elif cmd == MRR:
            ok = (ready["mrr_ready"] >> rank) & 1
        elif cmd == ZQSTART:
            ok = (ready["mr_ready"] >> rank) & 1
        else:
            ok = (ready["zql_ready"] >> rank) & 1
        if not ok:
            self.error(f"command {cmd} rank {rank} accepted without its ready bit")

        # Masks over the three cycles before
        for age in range(1, 4):
            entry = self.past(age)
            if entry is None or entry["accepted"] is None:
                continue
            other = entry["accepted"]
            same_bank = cmd == REFPB and other[2] == bank
            if other[1] == rank and (other[0] not in RANK_FREE_CMDS or same_bank):
                self.error(f"command {cmd} rank {rank} within three cycles of accept {other}")
            if cmd == MRR and other[0] in BUS_CMDS:
                self.error("MRR within three cycles of a data-bus accept")

        if cmd == REFPB:
            self.stats["refpb"][rank] += 1
            self.stats["urgent"] += ref_urgent
            if self.urgent_only and not ref_urgent:
                self.error("non-urgent REFPB accepted against a busy scheduler")
            if bank in model.round[rank]:
                self.error(f"rank {rank} bank {bank} refreshed twice in a round")
            limit = PULLIN_LIMIT if decided["inp"]["pullin"] else 0
            if decided["debt"][rank] <= limit:
                self.error(f"REFPB decided at debt {decided['debt'][rank]}, limit {limit}")
        elif cmd == MRR:
            self.stats["mrr"][rank] += 1
            if not model.mr4_pending[rank] or model.mrr_wait:
                self.error(f"MRR to rank {rank} that was not due")
            if rank == 1 and model.mr4_pending[0]:
                self.error("MRR to rank 1 ahead of rank 0")
        elif cmd == ZQSTART:
            self.stats["zqstart"][rank] += 1
            if not model.zq_active or model.zq_latch or model.zq_rank != rank:
                self.error(f"ZQSTART to rank {rank} out of order")
            self.zq_starts.append((self.cycle, rank))
        elif cmd == ZQLATCH:
            self.stats["zqlatch"][rank] += 1
            if not model.zq_active or not model.zq_latch or model.zq_rank != rank:
                self.error(f"ZQLATCH to rank {rank} without its ZQSTART")

    def check_service(self, bound):
        """Every MR4 poll and ZQ calibration due more than bound cycles ago
        has been issued."""
        model = self.model
        for rank in range(2):
            for name, since in (("MR4", model.mr4_pending_since[rank]),
                                ("ZQ", model.zq_pending_since[rank])):
                if since is not None and self.cycle - since > bound:
                    self.error(f"{name} of rank {rank} due at {since} still waits")

    def finish(self):
        self.dut._log.info("stats %s", self.stats)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, cfg, seed, clock=True):
    env = RefreshEnv(dut, cfg, seed)
    await env.reset(clock)
    env.load_request = True
    await env.run(20)
    env.traffic_en = 1
    return env


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_debt_and_rounds(dut):
    """Random readiness and traffic on two ranks: debt, rounds, bank choice."""
    cfg = Config(p_refpb_ready=0.3, p_sched=0.5)
    env = await start(dut, cfg, 1)
    await env.run(8000)
    assert sum(env.stats["refpb"]) > 200, env.stats
    assert env.stats["refpb"][1] > 100, env.stats
    env.finish()


@cocotb.test()
async def test_urgent_escalation(dut):
    """A scheduler that never yields: only urgent refresh gets through."""
    cfg = Config(p_refpb_ready=1.0, p_sched=1.0, urgent=10, postpone=16)
    env = await start(dut, cfg, 2)
    env.urgent_only = True
    await env.run(3000)
    for rank in range(2):
        assert env.stats["max_debt"][rank] == cfg.urgent, env.stats
    assert env.stats["urgent"] == sum(env.stats["refpb"]) > 20, env.stats

    # Once the scheduler goes quiet the debt is paid down to zero.
    env.urgent_only = False
    cfg.p_sched = 0.0
    await env.run(200)
    assert env.model.debt[0] in (0, 1) and env.model.debt[1] in (0, 1), env.model.debt
    env.finish()


@cocotb.test()
async def test_pullin(dut):
    """Pull-in requests drive every rank to eight refreshes ahead."""
    cfg = Config(p_refpb_ready=0.5, p_sched=0.6)
    env = await start(dut, cfg, 3)
    await env.run(500)
    for _ in range(3):
        env.pullin = 1
        waited = 0
        while not env.model.pullin_done and waited < 600:
            await env.run(1)
            waited += 1
        assert env.model.pullin_done, "pull-in did not settle"
        await env.run(env.rng.randint(5, 40))
        env.pullin = 0
        await env.run(400)
    assert env.stats["pullin_done"] > 0
    env.finish()


@cocotb.test()
async def test_mr4_rate(dut):
    """MR4 polling, rate shift, derating and the worse-rank rule."""
    script = {
        0: [RATE_1X, RATE_HALF, RATE_QUARTER, RATE_DERATE, 7, RATE_2X, RATE_4X, RATE_1X],
        1: [RATE_1X, RATE_1X, RATE_2X, RATE_HOT, RATE_HOT, RATE_HALF, RATE_QUARTER, RATE_1X],
    }
    cfg = Config(mr4_en=1, mr4_interval=700, p_refpb_ready=0.5, p_sched=0.4,
                 rate_script=script, postpone=40, urgent=30)
    env = await start(dut, cfg, 4)
    await env.run(7000)
    env.check_service(400)
    assert min(env.stats["mrr"]) >= 8, env.stats
    assert env.stats["rate_changes"] >= 8, env.stats
    env.finish()


@cocotb.test()
async def test_zq_order(dut):
    """Periodic ZQ, START before LATCH, one rank at a time, with MR4 polling."""
    cfg = Config(zq_en=1, mr4_en=1, zq_interval=500, mr4_interval=333, p_zql_ready=0.05,
                 p_mr_ready=0.4, p_refpb_ready=0.4)
    env = await start(dut, cfg, 5)
    await env.run(6000)
    env.check_service(400)
    for rank in range(2):
        assert env.stats["zqstart"][rank] >= 8, env.stats
        assert abs(env.stats["zqstart"][rank] - env.stats["zqlatch"][rank]) <= 1, env.stats
    env.finish()


@cocotb.test()
async def test_load_and_quiesce(dut):
    """Traffic stops, a new set point is loaded, traffic resumes."""
    cfg = Config(mr4_en=1, zq_en=1, mr4_interval=400, zq_interval=700, p_refpb_ready=0.5)
    env = await start(dut, cfg, 6)
    await env.run(1500)
    for trefi in (40, 100, 24):
        # A busy scheduler leaves a refresh presented when traffic stops.
        cfg.p_sched = 1.0
        await env.run(150)
        cfg.p_sched = 0.5
        env.traffic_en = 0
        await env.run(env.rng.randint(50, 250))
        cfg.trefi = trefi
        cfg.mr4_interval = env.rng.randint(200, 600)
        cfg.zq_interval = env.rng.randint(500, 900)
        env.drive_config()
        env.load_request = True
        await env.run(env.rng.randint(20, 120))
        env.traffic_en = 1
        await env.run(1500)
    env.check_service(600)
    env.finish()


@cocotb.test()
async def test_single_rank(dut):
    """One rank in use: nothing goes to rank 1 and its rate is ignored."""
    script = {0: [RATE_1X, RATE_HALF], 1: [RATE_HOT]}
    cfg = Config(two_ranks=0, mr4_en=1, zq_en=1, mr4_interval=300, zq_interval=450,
                 rate_script=script)
    env = await start(dut, cfg, 7)
    await env.run(4000)
    assert env.stats["refpb"][1] == 0 and env.stats["mrr"][1] == 0
    assert env.stats["refpb"][0] > 50
    env.finish()


async def quarter_rate(dut, sp, cycles, seed, clock=True):
    """Registers of one set point at the quarter and derate rates against the
    bank-state stand-in: the debt stays within POSTPONE under traffic."""
    timing = SP_TIMING[sp]
    script = {r: [RATE_QUARTER, RATE_QUARTER, RATE_QUARTER, RATE_DERATE] for r in (0, 1)}
    cfg = Config(trefi=timing["TREFI"], postpone=56, urgent=48, mr4_en=1,
                 mr4_interval=400, rate_script=script, p_sched=0.9, device=timing)
    env = await start(dut, cfg, seed, clock)
    fast = [RATE_QUARTER, RATE_DERATE]

    def note_rate(env):
        if "quarter_from" not in env.stats and all(r in fast for r in env.model.rate):
            env.stats["quarter_from"] = env.cycle

    await env.run(cycles, note_rate)
    assert env.model.rate == [RATE_DERATE, RATE_DERATE], env.model.rate

    # Every tick after both ranks run fast is refreshed, less POSTPONE
    interval = interval_cycles(cfg.trefi, RATE_QUARTER)
    ticks = (env.cycle - env.stats["quarter_from"]) // interval - 1
    assert ticks > 800, env.stats
    for rank in range(2):
        assert env.stats["refpb"][rank] >= ticks - cfg.postpone, env.stats
    assert env.stats["sched"] > cycles // 3, env.stats
    env.finish()
    return env


@cocotb.test()
async def test_quarter_rate_sp3(dut):
    """SP3 at the quarter rate: one REFPB per rank every six cycles."""
    env = await quarter_rate(dut, 3, 6000, 8)
    assert env.stats["second"] > 0, env.stats


@cocotb.test()
async def test_quarter_rate_sp3_seeds(dut):
    """SP3 at the quarter rate from six further seeds, each from reset."""
    failed = []
    for seed in range(21, 27):
        try:
            await quarter_rate(dut, 3, 6000, seed, clock=seed == 21)
        except AssertionError as error:
            failed.append(f"seed {seed}: {error}")
    assert not failed, failed


@cocotb.test()
async def test_quarter_rate_sp0(dut):
    """SP0 at the quarter rate, over about 900 intervals."""
    await quarter_rate(dut, 0, 45000, 9)


@cocotb.test()
async def test_quarter_rate_sp1(dut):
    """SP1 at the quarter rate, over about 900 intervals."""
    await quarter_rate(dut, 1, 23000, 10)


@cocotb.test()
async def test_quarter_rate_sp2(dut):
    """SP2 at the quarter rate, over about 900 intervals."""
    await quarter_rate(dut, 2, 12000, 11)
