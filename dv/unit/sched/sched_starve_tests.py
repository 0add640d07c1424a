# =============================================================================
# sched_starve_tests.py : starvation bound at the set points
# =============================================================================

import cocotb

from pdm_tb import figures
from pdm_tb.starve import bench_timing, set_point_terms
from sched_env import SchedEnv, TestFailure
from sched_model import ACT, MRR, MRW, PREA, READ, REFPB, RMW, WRITE
from sched_starve import StarveEnv

RESET_POSTPONE = 56
RESET_URGENT = 48


# -----------------------------------------------------------------------------
# Row misses on every bank of both ranks
# -----------------------------------------------------------------------------
def miss_source(mix=(2, 2, 1), depth=2):
    """Every line opens a row its bank does not hold, the banks and ranks
    taken in turn."""
    state = {"next": 0, "row": 0x100}

    def source(env):
        if len(env.pending) >= depth:
            return
        slot = state["next"]
        state["next"] += 1
        rank = slot & 1
        bank = (slot >> 1) & 7
        state["row"] = (state["row"] + 0x11) & 0x3FFF | 0x100
        kind = env.rng.choices((READ, WRITE, RMW), weights=mix)[0]
        env.queue(kind, rank, bank, state["row"], env.rng.randrange(32))

    return source


def summary(env, name):
    waits = sorted(env.waits)
    refresh = env.refresh
    env.dut._log.info(
        f"{name}: SP{env.sp}, {env.completed} lines, longest wait {env.max_wait}, "
        f"bound {env.figure}, {env.model.checked} commands checked, "
        f"REFPB and REFAB {[state.issued for state in refresh.ranks]}, forced "
        f"{[state.forced for state in refresh.ranks]}, head bank refreshes {refresh.head_hits}, "
        f"peak debt {refresh.peak}, maintenance {env.maintenance.issued}, "
        f"median wait {waits[len(waits) // 2] if waits else 0}")
    figures.report(f"{name}_lines={env.completed} worst_wait={env.max_wait} bound={env.figure} "
                   f"quiesce_term={env.quiesce_term} quiesces={env.quiesces}")


def require_figure(env):
    if env.figure is None:
        raise TestFailure(f"the starvation bound has no finite value at SP{env.sp} "
                          f"(POSTPONE {env.postpone}, URGENT {env.urgent})")
    loaded = int(env.dut.u_sched.u_pdm_sched_checker.starve_full.value)
    expect = env.figure + getattr(env, "quiesces", 0) * getattr(env, "quiesce_term", 0)
    if loaded != expect:
        raise TestFailure(f"bound checker holds {loaded}, expected {expect}")


async def worst_case(dut, sp, seed, cycles):
    """Row misses on every bank of both ranks at the quarter rate with
    derating, the debt starting at URGENT, the head's bank refreshed second
    in every round, and MR4 reads and ZQ calibrations as often as their
    intervals allow."""
    env = StarveEnv(dut, sp, RESET_POSTPONE, RESET_URGENT,
                    debt=(RESET_URGENT, RESET_URGENT), seed=seed, starve=64)
    await env.start()
    env.source = miss_source()
    await env.run(cycles)
    await env.drain(20000)
    summary(env, f"starve_sp{sp}_row_misses")
    require_figure(env)
    env.check()
    assert env.completed > 200, "too few lines completed"
    assert sum(state.forced for state in env.refresh.ranks) > 0, "no refresh was forced"
    assert env.refresh.head_hits > 0, "no refresh reached the head's bank"
    assert env.max_wait <= env.figure


@cocotb.test()
async def starve_sp1_row_misses(dut):
    await worst_case(dut, 1, seed=81, cycles=12000)


@cocotb.test()
async def starve_sp2_row_misses(dut):
    await worst_case(dut, 2, seed=82, cycles=12000)


@cocotb.test()
async def starve_sp3_row_misses(dut):
    await worst_case(dut, 3, seed=83, cycles=12000)


# -----------------------------------------------------------------------------
# Catch-up after a training session
# -----------------------------------------------------------------------------
async def training_session(env, end_debt, limit=20000):
    """The channel's side of a session. Refresh is pulled in to a debt of -8
    with traffic running, held off until quiet, traffic stops and both
    ranks are closed by PREA, and the session lasts until the debt of a rank
    has grown to end_debt. Traffic and refresh then resume with the queued
    lines urgent. The quiesce begins with the pull-in."""
    refresh = env.refresh
    env.quiesced()
    refresh.pull_in = True
    start = env.cyc
    while any(state.debt > -8 for state in refresh.ranks):
        if env.cyc - start > limit:
            raise TestFailure("watchdog: paydown not reached")
        await env.step()
    refresh.pull_in = False
    refresh.quiet = True
    env.maintenance.hold = True
    saved = await env._quiet(limit)
    start = env.cyc
    while any(env.maintenance.latch):
        if env.cyc - start > limit:
            raise TestFailure("watchdog: ZQ calibration still open")
        await env.step()
    env.traffic_en = 0
    env.stop_held.append(len(env.entries))
    await env._drain(limit)
    for rank in range(2):
        await env._wait_ready(18 + rank, f"PREA rank {rank}")
        await env._seq(PREA, rank)
    while max(state.debt for state in refresh.ranks) < end_debt:
        await env.step()
    await env._load(env.tim, env.tzqcal)
    refresh.quiet = False
    env.maintenance.hold = False
    env.traffic_en = 1
    for name, value in saved.items():
        setattr(env, name, value)
    env.switches += 1
    return [state.debt for state in refresh.ranks]


async def catch_up_case(dut, sp, seed, urgent):
    """Two sessions under row misses end with each rank's debt near POSTPONE
    and the queued lines urgent, so every refresh of the catch-up is forced
    and reaches the head's bank."""
    postpone = RESET_POSTPONE
    env = StarveEnv(dut, sp, postpone, urgent, seed=seed, starve=16)
    await env.start()
    env.source = miss_source()
    for end_debt in (postpone - 5, postpone - 3):
        await env.run(2000)
        debts = await training_session(env, end_debt)
        hits = env.refresh.head_hits
        forced = [state.forced for state in env.refresh.ranks]
        queued = len(env.entries)
        urgent_left = sum(1 for line in env.entries.values()
                          if env.enabled - line.adm_enabled >= env.starve)
        await env.run(3000)
        caught = [state.forced - before for state, before in zip(env.refresh.ranks, forced)]
        dut._log.info(f"session to debt {end_debt}: debts {debts}, {queued} lines queued, "
                      f"{urgent_left} urgent, forced refreshes of a bank since {caught}, "
                      f"head bank refreshes {env.refresh.head_hits - hits}")
        if urgent_left == 0:
            raise TestFailure("no urgent line queued at the end of the session")
        if min(caught) < end_debt - urgent:
            raise TestFailure(f"catch-up forced only {caught} refreshes of a bank")
        if env.refresh.head_hits - hits < 1:
            raise TestFailure("no refresh of the head's bank in the catch-up")
    await env.drain(20000)
    summary(env, f"starve_sp{sp}_training_catch_up")
    require_figure(env)
    env.check()
    assert env.refresh.head_hits >= 8, f"only {env.refresh.head_hits} refreshes of the head's bank"
    assert env.max_wait <= env.figure + env.quiesces * env.quiesce_term


@cocotb.test()
async def starve_sp3_training_catch_up(dut):
    await catch_up_case(dut, 3, seed=84, urgent=RESET_URGENT)


@cocotb.test()
async def starve_sp0_training_catch_up(dut):
    """Per-bank refresh with URGENT at zero, so the catch-up is POSTPONE + 1
    forced PRE and REFPB pairs per rank and more, spaced by tPBR2PBR."""
    await catch_up_case(dut, 0, seed=85, urgent=0)


# -----------------------------------------------------------------------------
# Held head command against stolen slots
# -----------------------------------------------------------------------------
class HoldEnv(SchedEnv):
    """The bench with the command accepted in the current cycle kept for the
    case, which drives every stolen slot itself."""

    acc_now = None
    taken = 0
    figure = None

    def _set_full_bound(self):
        self.dut.u_sched.u_pdm_sched_checker.starve_full.value = self.figure or 0

    def _process(self, obs, tobs, done, merge_line):
        # An ACT presented in a cycle whose slot a steal takes
        if obs & 1 and (obs >> 1) & 15 == ACT and not (obs >> 41) & 1 and obs >> 42 & 1:
            self.taken += 1
        super()._process(obs, tobs, done, merge_line)

    def _competitor(self, cyc, acc, tobs, race_bank=None):
        self.acc_now = acc
        super()._competitor(cyc, acc, tobs, race_bank)


HELD_BANK = 2
OTHER_BANK = 5
CHAINS = [
    ("refpb_other",),
    ("refpb_held",),
    ("mrw0",),
    ("mrr0",),
    ("refpb_other", "mrw0"),
    ("refpb_other", "mrw1", "mrr0"),
    ("mrr0", "mrw1", "refpb_other"),
    ("mrw0", "mrr1", "mrw1"),
]
STEALS = {
    "refpb_other": (REFPB, 0, OTHER_BANK),
    "refpb_held": (REFPB, 0, HELD_BANK),
    "mrw0": (MRW, 0, 0),
    "mrw1": (MRW, 1, 0),
    "mrr0": (MRR, 0, 0),
    "mrr1": (MRR, 1, 0),
}


def steal_ready(env, cand, tobs):
    cmd, rank, bank = cand
    if cmd == REFPB:
        ready = tobs >> (8 * rank + bank) & 1
    elif cmd == MRW:
        ready = tobs >> (20 + rank) & 1
    else:
        ready = tobs >> (22 + rank) & 1
    return ready and not env._conflict(cand, env.acc_now) and \
        not env._conflict(cand, env.acc_prev)


async def held_trial(env, chain, offset, urgent, lead, row):
    """One line to a closed bank, made urgent at once, with the slot taken
    in each cycle of a chain of stolen commands placed offset cycles after
    the line's ACT would first be presented. A REFPB comes lead cycles after
    its bank enters ref_block and, when urgent is set, rank 0 turns urgent
    with it. Returns the gap from the last REFPB to the line's ACT."""
    state = {"start": None, "refpb": None, "act": None, "done": None, "sent": None,
             "pending": [STEALS[name] for name in chain]}
    refpbs = [cand for cand in state["pending"] if cand[0] == REFPB]

    def source(e):
        cyc = e.cyc
        if state["start"] is None:
            state["start"] = cyc
            state["line"] = e.queue(READ, 0, HELD_BANK, row, 3)
        at = cyc - state["start"] - e.present_at
        if e.acc_now is not None and e.acc_now[0] == ACT and e.acc_now[1:] == (0, HELD_BANK):
            state["act"] = cyc
        if e.acc_now is not None and e.acc_now[0] == REFPB:
            state["refpb"] = cyc
            e.ref_urgent = 0
        if state["done"] is None and state["line"].wait is not None:
            state["done"] = cyc
        if at + 1 == offset - lead:
            for _, _, bank in refpbs:
                e.ref_block |= 1 << bank
            if urgent and refpbs:
                e.ref_urgent |= 1

        # A steal dropped against the command accepted in this cycle is sent again
        pending = state["pending"]
        if state["sent"] is not None and e.st_drive != state["sent"]:
            pending.insert(0, state["sent"])
        state["sent"] = None
        if pending and at + 2 >= offset and e.st1 is None:
            cand = pending[0]
            if steal_ready(e, cand, e.tobs):
                e.st1 = cand
                state["sent"] = pending.pop(0)

    env.source = source
    start = env.cyc
    while state["done"] is None or (state["pending"] and env.cyc - state["done"] < 40):
        if env.cyc - start > 2000:
            raise TestFailure(f"watchdog: chain {chain} offset {offset} not finished")
        await env.step()
    state["pending"].clear()
    env.source = None
    await env.run(20)
    env.ref_urgent = 0
    env.ref_block = 0
    await env._wait_ready(18, "PREA rank 0")
    await env._seq(PREA, 0)
    await env.run(80)
    if state["refpb"] is None or state["act"] is None:
        return None
    return state["act"] - state["refpb"]


@cocotb.test()
async def dr19_held_head(dut):
    """The head's ACT to rank 0 bank 2 is held presented while an urgent
    REFPB to bank 5 or bank 2, a sequencer MRW and an MRR take the slot in
    each cycle of the hold. Every accepted command is checked against the
    spacing model and the bound timing checker."""
    tim, tzqcal, wl, _ = bench_timing(0)
    env = HoldEnv(dut, seed=91, tim=tim, tzqcal=tzqcal, wl=wl, starve=2)
    env.sp, env.postpone, env.urgent = 0, RESET_POSTPONE, RESET_URGENT
    terms = set_point_terms(0, env.starve, RESET_POSTPONE, RESET_URGENT, all_bank=False,
                            merge=env.merge_latency)
    env.figure = None if terms is None else terms["B"]
    env.bound = env.figure if env.figure is not None else env.bound
    await env.start()
    env.derate = 1

    # Presentation cycle of the ACT with no stolen slot
    env.present_at = 0
    found = {}

    def probe(e):
        if "start" not in found:
            found["start"] = e.cyc
            found["line"] = e.queue(READ, 0, HELD_BANK, 0x40, 3)
        elif "act" not in found and e.acc_now is not None and e.acc_now[0] == ACT:
            found["act"] = e.cyc

    env.source = probe
    while "act" not in found:
        if env.cyc > 2000:
            raise TestFailure("watchdog: the probe ACT never issued")
        await env.step()
    env.present_at = found["act"] - found["start"]
    await env.drain(2000)
    await env._wait_ready(18, "PREA rank 0")
    await env._seq(PREA, 0)
    await env.run(80)

    trials = 0
    gaps = []
    row = 0x41
    held = {}
    for chain in CHAINS:
        for offset in range(-3, 4):
            for urgent, lead in ((True, 1), (True, 3), (False, 2)):
                before = env.taken
                gap = await held_trial(env, chain, offset, urgent, lead, row)
                held[chain] = held.get(chain, 0) + int(env.taken > before)
                row += 1
                trials += 1
                if gap is not None and gap > 0:
                    gaps.append(gap)
    await env.drain(2000)
    dut._log.info(f"dr19_held_head: {trials} trials, ACT presented {env.present_at} cycles "
                  f"after its line was offered, shortest REFPB to ACT gap "
                  f"{min(gaps, default=None)} (tRRD with derating {tim['trrd'] + tim['derate']}), "
                  f"{env.taken} presented ACTs lost their slot, trials with one per chain "
                  f"{list(held.values())}, {env.model.checked} commands checked, "
                  f"counts {env.cmd_counts}, longest wait {env.max_wait}, bound {env.figure}")
    figures.report(f"dr19_held_head_trials={trials} shortest_refpb_to_act={min(gaps, default=0)} "
                   f"worst_wait={env.max_wait} bound={env.figure}")
    require_figure(env)
    env.check()
    assert trials == len(CHAINS) * 7 * 3
    assert gaps, "no REFPB came before a held ACT"
    # An ACT to a bank entering ref_block is withdrawn, so a REFPB of the
    # held bank never finds it presented
    never = [chain for chain, count in held.items() if not count and "refpb_held" not in chain]
    assert not never, f"no presented ACT lost its slot to the chains {never}"
