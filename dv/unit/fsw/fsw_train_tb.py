# =============================================================================
# fsw_train_tb.py : cocotb tests of the sequencer's CA training sessions
# =============================================================================

import cocotb

from fsw_checks import Snapshot, check_status, first, ranks_of, tfc_met
from fsw_env import (CBTENTER, CBTEXIT, MR_FIELDS, MRF, MRF_NAME, MRW, PREA, STALL_SESSIONS,
                     Behaviour, BenchError, Env)
from fsw_tb import boot, refused, switch, write_figures

TRAIN_LIMIT = 40000


# -----------------------------------------------------------------------------
# Common sequences
# -----------------------------------------------------------------------------
def cat_field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


async def train(env, target, by_switch=False, *behaviours):
    """Start a training by CAT_CTRL.START, or by a switch to a set point that
    needs it, and run until the sequencer is no longer busy."""
    for behaviour in behaviours:
        env.phy.script.append(behaviour)
    env.train_sp = target
    before = Snapshot(env)
    if by_switch:
        env.request(target)
    else:
        env.cat_start(target)
    await env.step()
    start = env.cycle
    seen_busy = False
    for _ in range(TRAIN_LIMIT):
        await env.step()
        if env.out["busy"]:
            seen_busy = True
        if env.out["irq_fatal"] or (seen_busy and not env.out["busy"]):
            break
    else:
        raise BenchError(f"training of SP{target} not over in {TRAIN_LIMIT} cycles")
    await env.run(8)
    return start, before


def sessions_expected(env):
    counts = []
    for rank in ranks_of(env):
        points, per_session = env.engine[0].plan[rank][:2]
        counts.append((rank, -(-points // per_session)))
    return counts


def failing_channels(fails, rank):
    """Channels on which a rank fails, from a map of rank to one channel or
    a set of channels."""
    chans = fails.get(rank, ())
    return {chans} if isinstance(chans, int) else set(chans)


def slot_fields(env, target, chan, rank):
    """Fields of the first session's slot write to one channel and rank: the
    set point's own, with the default VREF_CA, which is channel 0's code."""
    default = env.sp[target].fields[(0, rank)]["VREF_CA"]
    return dict(env.sp[target].fields[(chan, rank)], VREF_CA=default)


def slot_writes_expected(env, target, slot, chan):
    want = {}
    for rank in ranks_of(env):
        fields = slot_fields(env, target, chan, rank)
        want[rank] = [("FSP_WR", slot)] + [(name, fields[name]) for name in MR_FIELDS]
    return want


# -----------------------------------------------------------------------------
# Completed training
# -----------------------------------------------------------------------------
def check_sessions(env, start, before, target, fails=None):
    """Every session in the order of the specification. Returns the cycle of
    the last resume."""
    fails = fails or {}
    old = before.run_sp
    slot = 1 - before.op_slot
    rises = [e["cycle"] for e in env.find("cat_run", start, value=1)]
    falls = [e["cycle"] for e in env.find("cat_run", start, value=0)]
    plan = [rank for rank, count in sessions_expected(env) for _ in range(count)]
    failed_rank = min(fails) if fails else None
    if failed_rank is not None:
        plan = [rank for rank in plan if rank <= failed_rank]
    if len(rises) != len(plan) or len(falls) != len(plan):
        env.error(f"{len(rises)} sessions ({len(falls)} ends), expected {len(plan)} "
                  f"for ranks {plan}")
        return start
    since = start
    for index, (rise, fall, rank) in enumerate(zip(rises, falls, plan)):
        what = f"session {index} (rank {rank})"
        last_of_rank = index + 1 == len(plan) or plan[index + 1] != rank

        # Paydown, hold-off and drain
        pull = first(env.find("pullin", since, value=1), f"{what} pull-in")["cycle"]
        hold = first(env.find("hold", pull, value=1), f"{what} hold-off")["cycle"]
        stop = first(env.find("traffic_en", hold, value=0), f"{what} traffic stop")["cycle"]
        if stop > rise:
            env.error(f"{what}: traffic stops after the session runs")
        directs = [e for e in env.find("direct", stop) if e["cycle"] < rise]
        preas = [e for e in directs if e["cmd"] == PREA]
        mrws = [e for e in directs if e["cmd"] == MRW]
        enters = [e for e in directs if e["cmd"] == CBTENTER]
        others = [e for e in directs if e["cmd"] not in (PREA, MRW, CBTENTER)]
        if others:
            env.error(f"{what}: direct commands {others} before the clock change")
        if len(enters) != 1 or enters[0]["rank"] != rank:
            env.error(f"{what}: CBTENTER {enters}, expected one to rank {rank}")
            continue
        enter = enters[0]
        if preas and max(e["cycle"] for e in preas) > min(e["cycle"] for e in mrws + enters):
            env.error(f"{what}: PREA after the slot writes or CBTENTER")
        if enter["clocked"] != old:
            env.error(f"{what}: CBTENTER at SP{enter['clocked']}")

        # Slot write of the first session, rank by rank in order
        if index == 0:
            for chan, value in enumerate(("mrv", "mrv1")):
                want = slot_writes_expected(env, target, slot, chan)
                for slot_rank in ranks_of(env):
                    got = [(MRF_NAME[e["mrf"]], e[value]) for e in mrws
                           if e["rank"] == slot_rank]
                    if got != want[slot_rank]:
                        env.error(f"{what}: channel {chan} slot writes to rank {slot_rank} "
                                  f"{got}, expected {want[slot_rank]}")
            if mrws and max(e["cycle"] for e in mrws) > enter["cycle"]:
                env.error(f"{what}: slot write after CBTENTER")
            if any(e["clocked"] != old for e in mrws):
                env.error(f"{what}: slot write away from the old clock")
        elif mrws:
            env.error(f"{what}: slot writes {mrws} in a later session")

        # Clock to the target, then the sweep
        request = first([e for e in env.find("req", enter["cycle"], value=1, sp=target)
                         if e["cycle"] < rise], f"{what} request of SP{target}")["cycle"]
        ready = first([e for e in env.find("ready", request, tag=target) if e["cycle"] < rise],
                      f"{what} ready of SP{target}")["cycle"]
        if not tfc_met(env, request, rise, target):
            env.error(f"{what}: run rises before tFC of SP{target} from the request")
        load = [e for e in env.find("load", ready) if e["cycle"] <= rise]
        if not load or load[-1]["run_sp"] != target:
            env.error(f"{what}: no timing load of SP{target} before the sweep")
        if any(e["cycle"] < fall for e in env.find("port", enter["cycle"])):
            env.error(f"{what}: port command while the target is clocked")

        # Back to the old clock, CBT exit, VREF write
        back = first(env.find("req", fall, value=1, sp=old), f"{what} request of SP{old}")
        back_ready = first(env.find("ready", back["cycle"], tag=old),
                           f"{what} ready of SP{old}")["cycle"]
        exits = [e for e in env.find("direct", fall) if e["cmd"] == CBTEXIT]
        if not exits or exits[0]["rank"] != rank:
            env.error(f"{what}: CBTEXIT {exits[:1]}, expected rank {rank}")
            continue
        exit_cycle = exits[0]["cycle"]
        if exits[0]["clocked"] != old or exit_cycle < back_ready:
            env.error(f"{what}: CBTEXIT in {exit_cycle} at SP{exits[0]['clocked']}, ready of "
                      f"SP{old} in {back_ready}")
        if not tfc_met(env, back["cycle"], exit_cycle, old):
            env.error(f"{what}: CBTEXIT before tFC of SP{old} from its request")
        resume = first(env.find("traffic_en", exit_cycle, value=1), f"{what} resume")["cycle"]
        ports = [e for e in env.find("port", exit_cycle) if e["cycle"] < resume]
        if last_of_rank:
            failed = failing_channels(fails, rank)
            want = sorted((chan, rank, MRF["VREF_CA"], env.engine[chan].result(rank))
                          for chan in (0, 1) if chan not in failed)
            got = sorted((e["chan"], e["rank"], e["mrf"], e["mrv"]) for e in ports)
            if got != want:
                env.error(f"{what}: VREF writes {got}, expected {want}")
        elif ports:
            env.error(f"{what}: port writes {ports} after a session that trained nothing")
        releases = env.find("hold", exit_cycle, value=0)
        if not releases or releases[0]["cycle"] > resume:
            env.error(f"{what}: hold-off not released with the resume")
        since = resume
    return since


def check_trained(env, start, before, target, by_switch=False, fails=None):
    fails = fails or {}
    end = check_sessions(env, start, before, target, fails)
    ranks = ranks_of(env)
    trained_ranks = [r for r in ranks if not fails or r < min(fails)]
    commits = [(e["sp"], e["rank"]) for e in env.find("cat_commit", start)]
    want = [(target, r) for r in ranks if not fails or r <= min(fails)]
    if commits != want:
        env.error(f"commits {commits}, expected {want}")
    starts = [e["rank"] for e in env.find("cat_start", start)]
    if starts != [r for _, r in want]:
        env.error(f"fsw_cat_start for ranks {starts}, expected {[r for _, r in want]}")
    done = env.find("irq_cat_done", start)
    fail = env.find("irq_cat_fail", start)
    if fails:
        if done or len(fail) != 1:
            env.error(f"{len(done)} CAT_DONE and {len(fail)} CAT_FAIL pulses after a failure")
    elif len(done) != 1 or fail:
        env.error(f"{len(done)} CAT_DONE and {len(fail)} CAT_FAIL pulses, expected one done")
    for rank in trained_ranks + list(fails):
        for chan in (0, 1):
            trained = bool(env.trained_flags[target] >> (2 * chan + rank) & 1)
            if trained == (chan in failing_channels(fails, rank)):
                env.error(f"channel {chan} rank {rank} committed with TRAINED {int(trained)}")
    check_fail_log(env, start, target, fails)
    check_margin_stops(env, start)

    # A switch after a successful training writes the slot again from the
    # register views, which this bench does not update with the results.
    if fails or not by_switch:
        check_slot_contents(env, before, target, fails)

    # Status words
    sessions = len(env.find("cat_run", start, value=1))
    word = env.out["cat_status"]
    got = (word & 1, cat_field(word, 1, 2), cat_field(word, 3, 1), cat_field(word, 4, 4))
    last_rank = want[-1][1] if want else 0
    if got != (0, target, last_rank, min(sessions, 15)):
        env.error(f"CAT_STATUS {got}, expected (0, {target}, {last_rank}, {min(sessions, 15)})")
    slot = 1 - before.op_slot
    expect = {f"SLOT{slot}_SP": target, f"SLOT{slot}_VALID": 1, "BUSY": 0, "ABORTED": 0,
              "FATAL": 0, "LAST_TARGET": target}
    if not by_switch:
        expect.update({"DONE": 0, "OP_SLOT": before.op_slot})
    check_status(env, expect)
    if not by_switch and env.out["run_sp"] != before.run_sp:
        env.error(f"SP{env.out['run_sp']} runs after a training started by CAT_CTRL")
    return end


# A channel out of margin has its refresh held for as long as the run stays
# high, so the session must end within the answer path of the sequencer.
MARGIN_STOP_LIMIT = 4


def check_margin_stops(env, start):
    """No channel stays stopped for its margin, with its rank not done, for
    more than MARGIN_STOP_LIMIT cycles while the run is high."""
    for chan in (0, 1):
        cycles = [e["cycle"] for e in env.find("margin_stop", start, chan=chan)]
        length = longest = 0
        for index, cycle in enumerate(cycles):
            length = length + 1 if index and cycle == cycles[index - 1] + 1 else 1
            longest = max(longest, length)
        if longest > MARGIN_STOP_LIMIT:
            env.error(f"channel {chan} stopped for its margin for {longest} cycles with "
                      "the run still high")


# Cycles from chan_cat_attempt_fail to the log pulse of that first attempt
ATTEMPT_LOG_DELAY = 2


def fail_log_expected(env, start, target, fails):
    """Log entries as (sp, chan, rank, retry, cycle) in order: every failed
    first attempt, with the channels whose engines reported it in the same
    cycle, then the failed rank with RETRY set and no fixed cycle."""
    first = {}
    for event in env.find("attempt_fail", start):
        key = (event["cycle"], event["rank"])
        first[key] = first.get(key, 0) | (1 << event["chan"])
    want = [(target, chans, rank, 0, cycle + ATTEMPT_LOG_DELAY)
            for (cycle, rank), chans in first.items()]
    want += [(target, sum(1 << chan for chan in failing_channels(fails, rank)), rank, 1, None)
             for rank in sorted(fails)]
    return sorted(want, key=lambda entry: (entry[2], entry[3], entry[4] or 0))


def check_fail_log(env, start, target, fails):
    """One log pulse per failed first attempt, two cycles after the engine
    reports it, and one per failed rank, inside the rank's last session,
    each naming the failing channels."""
    pulses = env.find("cat_fail", start)
    got = [(e["sp"], e["chan"], e["rank"], e["retry"]) for e in pulses]
    want = fail_log_expected(env, start, target, fails)
    if got != [entry[:4] for entry in want]:
        env.error(f"failure log (sp, chan, rank, retry) {got}, expected "
                  f"{[entry[:4] for entry in want]}")
        return
    rises = [e["cycle"] for e in env.find("cat_run", start, value=1)]
    exits = [e["cycle"] for e in env.find("direct", start) if e["cmd"] == CBTEXIT]
    for pulse, entry in zip(pulses, want):
        if entry[4] is not None:
            if pulse["cycle"] != entry[4]:
                env.error(f"first-attempt log pulse in cycle {pulse['cycle']}, expected "
                          f"{entry[4]}")
        elif not rises or pulse["cycle"] < rises[-1] or not exits or pulse["cycle"] > exits[-1]:
            env.error(f"failure log pulse in cycle {pulse['cycle']} outside the last session "
                      f"(run from {rises[-1:]}, CBTEXIT {exits[-1:]})")


def check_slot_contents(env, before, target, fails):
    """The written slot holds the target's values on every rank of both
    channels, with the engine's code where the rank passed and the default
    code where it failed or was never trained."""
    slot = 1 - before.op_slot
    failed_rank = min(fails) if fails else None
    for chan in (0, 1):
        for rank in ranks_of(env):
            fields = slot_fields(env, target, chan, rank)
            passed = (failed_rank is None or rank < failed_rank or
                      (rank == failed_rank and chan not in failing_channels(fails, rank)))
            if passed:
                fields["VREF_CA"] = env.engine[chan].result(rank)
            held = env.chan[chan].slots[rank].values[slot]
            if not env.chan[chan].slots[rank].holds(slot, fields):
                env.error(f"channel {chan} rank {rank} slot {slot} holds {held}, expected "
                          f"{fields}")


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_train_start(dut):
    """A training started by CAT_CTRL.START: sessions split by the refresh
    margin, rank 0 then rank 1, slot write and CBT commands at the old clock,
    the trained VREF written on the port, one commit per rank."""
    cases = ((3, 0, 1, (7, 3), (2, 4)), (0, 3, 1, (4, 4), (9, 5)), (1, 2, 0, (5, 2), None))
    for index, (boot_sp, target, two_ranks, plan0, plan1) in enumerate(cases):
        env = await boot(dut, seed=200 + index, boot_sp=boot_sp, two_ranks=two_ranks)
        for engine in env.engine:
            engine.plan = {0: plan0 + (False,), 1: (plan1 or (1, 1)) + (False,)}
        start, before = await train(env, target)
        check_trained(env, start, before, target)
        env.finish()

        # A second training of the same set point starts over, slot write
        # included
        start, before = await train(env, target)
        check_trained(env, start, before, target)
        env.finish()

        # The set point is then reached by an ordinary switch
        start, before = await switch(env, target)
        check_status(env, {"DONE": 1, "LAST_TARGET": target})
        if env.out["run_sp"] != target:
            env.error(f"SP{env.out['run_sp']} runs after the switch to SP{target}")
        env.finish()


@cocotb.test()
async def test_train_session_length(dut):
    """Cycles a session spends around the sweep: from the traffic stop to the
    rise of run, and from its fall to the resume, for SP3 to SP0 and back."""
    figures = {}
    for boot_sp, target in ((3, 0), (0, 3)):
        env = await boot(dut, seed=210 + boot_sp, boot_sp=boot_sp, two_ranks=1)
        for engine in env.engine:
            engine.plan = {0: (3, 1, False), 1: (2, 1, False)}
        start, before = await train(env, target)
        check_trained(env, start, before, target)
        rises = [e["cycle"] for e in env.find("cat_run", start, value=1)]
        falls = [e["cycle"] for e in env.find("cat_run", start, value=0)]
        stops = [e["cycle"] for e in env.find("traffic_en", start, value=0)]
        resumes = [e["cycle"] for e in env.find("traffic_en", start, value=1)]
        figures[f"SP{boot_sp}_to_SP{target}"] = {
            "sessions": len(rises),
            "stop_to_run": [rise - stop for stop, rise in zip(stops, rises)],
            "run_to_resume": [resume - fall for fall, resume in zip(falls, resumes)],
        }
        env.finish()
    write_figures(env, "session_overhead", figures)


@cocotb.test()
async def test_train_then_switch(dut):
    """A switch to a set point whose NEEDS bit is set trains it first and is
    then carried out; a second switch to it needs no training."""
    for index, (boot_sp, target) in enumerate(((3, 1), (0, 2))):
        env = await boot(dut, seed=220 + index, boot_sp=boot_sp)
        env.needs = 1 << target
        start, before = await train(env, target, True)
        check_trained(env, start, before, target, by_switch=True)
        check_status(env, {"DONE": 1, "REFUSED": 0, "OP_SLOT": 1 - before.op_slot})
        if env.out["run_sp"] != target:
            env.error(f"SP{env.out['run_sp']} runs after the switch to SP{target}")
        switched = env.find("irq_done", start)
        if len(switched) != 1:
            env.error(f"{len(switched)} FSW_DONE pulses after training and switch")
        env.finish()

        # Back and forth again: trained, so no session
        await switch(env, boot_sp)
        mark = env.cycle
        await switch(env, target)
        if env.find("cat_run", mark, value=1) or env.find("cat_start", mark):
            env.error("a trained set point was trained again")
        check_status(env, {"DONE": 1})
        env.finish()


@cocotb.test()
async def test_train_fail(dut):
    """A rank that fails on one channel ends the training after its commit with
    CAT_FAIL, clears USABLE and refuses the switch that asked for it."""
    for index, (by_switch, fail_rank) in enumerate(((True, 0), (False, 1), (True, 1))):
        env = await boot(dut, seed=230 + index, boot_sp=3)
        target = 1
        env.needs = 1 << target
        env.engine[1].plan = {0: (5, 3, fail_rank == 0), 1: (4, 3, fail_rank == 1)}
        env.engine[0].plan = {0: (5, 3, False), 1: (4, 3, False)}
        start, before = await train(env, target, by_switch)
        check_trained(env, start, before, target, by_switch=True, fails={fail_rank: 1})
        if by_switch:
            check_status(env, {"REFUSED": 1, "DONE": 0})
            refusals = env.find("irq_refused", start)
            if len(refusals) != 1:
                env.error(f"{len(refusals)} FSW_REFUSED pulses for the failed training")
        if int(env.dut.cfg_fsw_usable.value) >> target & 1:
            env.error("USABLE still set after the failed commit")
        if env.out["run_sp"] != before.run_sp:
            env.error("the clock stayed away after a failed training")
        env.finish()

        # The switch is now refused for USABLE
        await refused(env, target)
        env.finish()


@cocotb.test()
async def test_train_fail_one_channel(dut):
    """A rank that fails on one channel and passes on the other gets the
    passing channel's VREF(CA) write after its CBTEXIT, its TRAINED flag on
    that channel, one failure log entry, and a slot that holds what the
    record says."""
    cases = ((3, 1, {1: 0}), (0, 2, {0: 1}), (3, 0, {0: (0, 1)}))
    for index, (boot_sp, target, fails) in enumerate(cases):
        env = await boot(dut, seed=270 + index, boot_sp=boot_sp)
        for chan, engine in enumerate(env.engine):
            engine.plan = {rank: (4 + rank, 3, chan in failing_channels(fails, rank))
                           for rank in (0, 1)}
        start, before = await train(env, target)
        check_trained(env, start, before, target, fails=fails)
        check_status(env, {"DONE": 0, "ABORTED": 0, "OP_SLOT": before.op_slot})
        if int(env.dut.cfg_fsw_usable.value) >> target & 1:
            env.error("USABLE still set after the failed commit")
        env.finish()


@cocotb.test()
async def test_train_fail_log(dut):
    """The failure log pulses for the failed first attempt and again for the
    failed rank, in the rank's last session, holds its fields until the next
    pulse, stays quiet for ranks that pass, and still reports a rank whose
    return to the old clock then times out."""
    env = await boot(dut, seed=280, boot_sp=3)

    # Rank 0 fails on channel 1 after three sessions
    env.engine[0].plan = {0: (7, 3, False), 1: (2, 3, False)}
    env.engine[1].plan = {0: (7, 3, True), 1: (2, 3, False)}
    start, before = await train(env, 0)
    check_trained(env, start, before, 0, fails={0: 1})
    env.finish()
    await env.run(40)
    held = tuple(env.out[f"cat_fail_{name}"] for name in ("sp", "chan", "rank", "retry"))
    if held != (0, 2, 0, 1):
        env.error(f"failure log fields {held} between trainings, expected (0, 2, 0, 1)")

    # Rank 1 fails on both channels, rank 0 passes
    for engine in env.engine:
        engine.plan = {0: (3, 3, False), 1: (5, 2, True)}
    start, before = await train(env, 2)
    check_trained(env, start, before, 2, fails={1: (0, 1)})
    env.finish()

    # Every rank passes
    for engine in env.engine:
        engine.plan = {0: (3, 2, False), 1: (3, 2, False)}
    start, before = await train(env, 1)
    check_trained(env, start, before, 1)
    env.finish()

    # The return after the failed rank's session times out
    env = await boot(dut, seed=281, boot_sp=3)
    env.set_timeout("ACK", 2)
    env.engine[0].plan = {0: (2, 3, True), 1: (2, 3, False)}
    env.engine[1].plan = {0: (2, 3, False), 1: (2, 3, False)}
    start, before = await train(env, 0, False, Behaviour(ack=2, clock=1, ready=4),
                                Behaviour(ack=None), Behaviour(ack=2, clock=1, ready=4))
    check_status(env, {"ABORTED": 1, "FATAL": 0, "BUSY": 0})
    got = [(e["sp"], e["chan"], e["rank"], e["retry"]) for e in env.find("cat_fail", start)]
    if got != [(0, 1, 0, 0), (0, 1, 0, 1)]:
        env.error(f"failure log {got} for a failed rank whose return timed out, "
                  "expected [(0, 1, 0, 0), (0, 1, 0, 1)]")
    if env.find("cat_commit", start):
        env.error("commit after an aborted return")
    env.finish()


@cocotb.test()
async def test_train_margin_one_channel(dut):
    """A channel whose margin runs out ends the session although the other
    channel could sweep on, and the point cut off there is swept again in the
    next session, so both channels still train in full."""
    cases = ((3, 0, (6, 2), (6, 6)), (0, 3, (9, 9), (9, 3)), (3, 1, (5, 2), (7, 4)))
    for index, (boot_sp, target, plan0, plan1) in enumerate(cases):
        env = await boot(dut, seed=290 + index, boot_sp=boot_sp, two_ranks=0)
        env.engine[0].plan = {0: plan0 + (False,), 1: (1, 1, False)}
        env.engine[1].plan = {0: plan1 + (False,), 1: (1, 1, False)}
        start, before = await train(env, target)
        check_margin_stops(env, start)
        commits = [(e["sp"], e["rank"]) for e in env.find("cat_commit", start)]
        if commits != [(target, 0)]:
            env.error(f"commits {commits}, expected [({target}, 0)]")
        for chan in (0, 1):
            if not env.trained_flags[target] >> (2 * chan) & 1:
                env.error(f"channel {chan} rank 0 not committed as trained")
        sessions = len(env.find("cat_run", start, value=1))
        fewest = max(-(-plan0[0] // plan0[1]), -(-plan1[0] // plan1[1]))
        if sessions < fewest:
            env.error(f"{sessions} sessions, at least {fewest} needed by the margins")
        check_status(env, {"BUSY": 0, "ABORTED": 0, "FATAL": 0})
        env.finish()


@cocotb.test()
async def test_train_first_attempt_log(dut):
    """A failed first attempt is logged with RETRY clear as soon as the engine
    reports it, for each channel on its own or for both together, whether
    the retry then passes or fails."""
    # Plans per channel and rank as (points, per_session, fail, first)
    cases = (
        ("retry passes on channel 0", 0,
         {0: (6, 3, False, 2), 1: (2, 3, False)}, {0: (6, 3, False), 1: (2, 3, False)}),
        ("both channels in one cycle", 0,
         {0: (6, 3, False, 3), 1: (2, 3, False)}, {0: (6, 3, False, 3), 1: (2, 3, False)}),
        ("channels apart, rank 1", 1,
         {0: (2, 3, False), 1: (7, 3, False, 1)}, {0: (2, 3, False), 1: (7, 3, True, 4)}),
        ("before the first session", 1,
         {0: (4, 2, True, 0), 1: (2, 3, False)}, {0: (4, 2, False), 1: (2, 3, False)}),
        ("channels one cycle apart", 0,
         {0: (6, 3, True, 2), 1: (2, 3, False)}, {0: (6, 3, True, 2), 1: (2, 3, False)}),
    )
    for index, (label, two_ranks, plan0, plan1) in enumerate(cases):
        env = await boot(dut, seed=300 + index, boot_sp=3, two_ranks=two_ranks)
        env.engine[0].plan = plan0
        env.engine[1].plan = plan1
        if label == "channels one cycle apart":
            env.engine[1].settle = env.engine[0].settle + 1
        fails = {}
        for rank in ranks_of(env):
            chans = tuple(chan for chan in (0, 1) if env.engine[chan].plan[rank][2])
            if chans:
                fails[rank] = chans
                break
        reported = sum(1 for engine in (plan0, plan1) for rank in ranks_of(env)
                       if (not fails or rank <= min(fails)) and
                       (len(engine[rank]) > 3 or engine[rank][2]))
        start, before = await train(env, 0)
        check_trained(env, start, before, 0, fails=fails)
        seen = len(env.find("attempt_fail", start))
        if seen != reported:
            env.error(f"{label}: {seen} first attempts reported by the engines, {reported} "
                      "planned")
        firsts = [e for e in env.find("cat_fail", start) if e["retry"] == 0]
        if not firsts:
            env.error(f"{label}: no first-attempt entry in the failure log")
        if label == "channels one cycle apart":
            cycles = [e["cycle"] for e in firsts]
            if len(cycles) != 2 or cycles[1] != cycles[0] + 1:
                env.error(f"{label}: first-attempt entries in cycles {cycles}, expected two "
                          "back to back")
        dut._log.info("%s: log entries %s", label,
                      [(e["cycle"], e["chan"], e["rank"], e["retry"])
                       for e in env.find("cat_fail", start)])
        env.finish()


@cocotb.test()
async def test_train_margin_done_channel(dut):
    """A channel whose rank is done still ends the session when its own margin
    runs out while the other channel sweeps on."""
    # (two_ranks, channel done first, its plan, plan of the other channel)
    cases = ((0, 0, (2, 9), (14, 14)), (0, 1, (3, 9), (12, 12)), (1, 0, (2, 9), (10, 10)))
    for index, (two_ranks, early, plan_early, plan_late) in enumerate(cases):
        env = await boot(dut, seed=320 + index, boot_sp=3, two_ranks=two_ranks)
        late = 1 - early
        env.engine[early].plan = {0: plan_early + (False,), 1: plan_early + (False,)}
        env.engine[late].plan = {0: plan_late + (False,), 1: plan_late + (False,)}
        env.engine[early].margin_after_done = 6
        start, before = await train(env, 0)
        check_margin_stops(env, start)
        check_fail_log(env, start, 0, {})
        commits = [(e["sp"], e["rank"]) for e in env.find("cat_commit", start)]
        want = [(0, rank) for rank in ranks_of(env)]
        if commits != want:
            env.error(f"commits {commits}, expected {want}")
        for chan in (0, 1):
            for rank in ranks_of(env):
                if not env.trained_flags[0] >> (2 * chan + rank) & 1:
                    env.error(f"channel {chan} rank {rank} not committed as trained")
        sessions = len(env.find("cat_run", start, value=1))
        if sessions < 2 * len(ranks_of(env)):
            env.error(f"{sessions} sessions, the margin of the finished channel never ended one")
        check_status(env, {"BUSY": 0, "ABORTED": 0, "FATAL": 0})
        env.finish()


# A rank end that the sequencer can take with its session end reaches it a
# cycle after the engine reports it, and the run falls in the next cycle.
RANK_END_LAG = 1


@cocotb.test()
async def test_train_fail_after_margin_end(dut):
    """A rank whose failed second attempt ends just after the sequencer has
    taken a session end for the other channel's margin is still logged with
    RETRY 1 before its CBTEXIT. The margin of the finished channel is moved
    over a range, so that some of its session ends meet the last point."""
    races = 0
    for index, margin in enumerate(range(4, 20)):
        env = await boot(dut, seed=340 + index, boot_sp=0, two_ranks=0)
        env.engine[0].plan = {0: (2, 20, False), 1: (1, 1, False)}
        env.engine[1].plan = {0: (14, 20, True, 5), 1: (1, 1, False)}
        env.engine[0].margin_after_done = margin
        start, before = await train(env, 3)
        check_fail_log(env, start, 3, {0: 1})
        commits = [(e["sp"], e["rank"]) for e in env.find("cat_commit", start)]
        if commits != [(3, 0)]:
            env.error(f"margin {margin}: commits {commits}, expected [(3, 0)]")
        done = first(env.find("engine_done", start, chan=1), "channel 1 rank done")["cycle"]
        falls = [e["cycle"] for e in env.find("cat_run", start, value=0) if e["cycle"] > done]
        if not falls or falls[0] - done <= RANK_END_LAG:
            races += 1
        env.finish()
    if races == 0:
        raise BenchError("no session end met the last point of the failing channel")


@cocotb.test()
async def test_train_stalled_sessions(dut):
    """Sessions that begin with the margin out on both channels fail the
    attempt, then its retry, so the training ends with the rank failed,
    USABLE cleared, two log entries and CAT_FAIL, and traffic runs on at the
    old set point."""
    cases = ((3, 0, 1, False), (0, 2, 0, True), (1, 3, 1, True))
    for index, (boot_sp, target, two_ranks, by_switch) in enumerate(cases):
        env = await boot(dut, seed=330 + index, boot_sp=boot_sp, two_ranks=two_ranks)
        env.needs = 1 << target
        for engine in env.engine:
            engine.stalled = True
        start, before = await train(env, target, by_switch)
        label = f"SP{boot_sp} to SP{target}"
        sessions = len(env.find("cat_run", start, value=1))
        if sessions != 2 * STALL_SESSIONS + 1:
            env.error(f"{label}: {sessions} sessions, expected {2 * STALL_SESSIONS + 1}")
        commits = [(e["sp"], e["rank"]) for e in env.find("cat_commit", start)]
        if commits != [(target, 0)]:
            env.error(f"{label}: commits {commits}, expected [({target}, 0)]")
        starts = [e["rank"] for e in env.find("cat_start", start)]
        if starts != [0]:
            env.error(f"{label}: training starts for ranks {starts}, expected [0]")
        log = [(e["sp"], e["chan"], e["rank"], e["retry"]) for e in env.find("cat_fail", start)]
        if log != [(target, 3, 0, 0), (target, 3, 0, 1)]:
            env.error(f"{label}: failure log {log}, expected "
                      f"{[(target, 3, 0, 0), (target, 3, 0, 1)]}")
        if len(env.find("irq_cat_fail", start)) != 1 or env.find("irq_cat_done", start):
            env.error(f"{label}: CAT_FAIL {len(env.find('irq_cat_fail', start))} times, "
                      f"CAT_DONE {len(env.find('irq_cat_done', start))} times")
        if int(env.dut.cfg_fsw_usable.value) >> target & 1:
            env.error(f"{label}: USABLE still set after the failed commit")
        if env.trained(target):
            env.error(f"{label}: set point committed as trained")
        if env.out["run_sp"] != before.run_sp or not env.out["traffic_en"]:
            env.error(f"{label}: SP{env.out['run_sp']} running, traffic "
                      f"{env.out['traffic_en']}, expected SP{before.run_sp} with traffic")
        want = {"BUSY": 0, "ABORTED": 0, "FATAL": 0}
        if by_switch:
            want["REFUSED"] = 1
        check_status(env, want)
        env.finish()


@cocotb.test()
async def test_train_refused(dut):
    """START is refused before initialization, while a switch or a training
    runs, and after a fatal failure."""
    env = await boot(dut, seed=240, boot_sp=3)
    # During a switch
    env.request(0)
    await env.step()
    mark = env.cycle
    await env.run(6)
    env.cat_start(1)
    await env.step()
    refusal = env.cycle
    for _ in range(20000):
        await env.step()
        if env.out["irq_done"]:
            break
    if [e["cycle"] for e in env.find("irq_refused", refusal)] != [refusal + 1]:
        env.error("START during a switch not refused at once")
    if env.find("cat_start", mark) or env.find("cat_run", mark, value=1):
        env.error("START during a switch reached the engines")
    check_status(env, {"DONE": 1, "REFUSED": 1})
    env.finish()

    # During a training
    env.train_sp = 1
    env.cat_start(1)
    await env.run(12)
    env.cat_start(2)
    await env.step()
    refusal = env.cycle
    await env.run(3)
    if [e["cycle"] for e in env.find("irq_refused", refusal)] != [refusal + 1]:
        env.error("START during a training not refused")
    for _ in range(30000):
        await env.step()
        if not env.out["busy"]:
            break
    if any(e["sp"] != 1 for e in env.find("cat_commit", refusal)):
        env.error("the refused START changed the training's target")
    env.finish()

    # Before initialization
    env = Env(dut, seed=241)
    await env.reset()
    await env.run(2)
    env.cat_start(1)
    await env.step()
    start = env.cycle
    await env.run(10)
    if [e["cycle"] for e in env.find("irq_refused", start)] != [start + 1]:
        env.error("START before initialization not refused")
    if env.find("direct", start) or env.find("cat_start", start):
        env.error("START before initialization sent something")
    env.finish()


@cocotb.test()
async def test_train_abort(dut):
    """A handshake time-out in a session withdraws, returns to the old clock
    with its tFC, exits CBT, resumes with ABORTED and leaves the set point
    untrained."""
    cases = (
        ("ACK", "ACK", (Behaviour(ack=None), Behaviour(ack=2, clock=1, ready=4))),
        ("READY", "READY", (Behaviour(ack=3, clock=2, ready=None, ack_low=2),
                            Behaviour(ack=2, clock=1, ready=5))),
        ("back_ACK", "ACK", (Behaviour(ack=2, clock=1, ready=4), Behaviour(ack=None),
                             Behaviour(ack=2, clock=1, ready=4))),
    )
    for index, (name, step, behaviours) in enumerate(cases):
        env = await boot(dut, seed=250 + index, boot_sp=3)
        env.set_timeout("ACK", 2)
        env.set_timeout("READY", 2)
        target = 0
        dut._log.info("session abort case %s", name)
        start, before = await train(env, target, False, *behaviours)
        check_status(env, {"ABORTED": 1, "DONE": 0, "FATAL": 0, "BUSY": 0,
                           "ABORT_STEP": {"ACK": 5, "READY": 6}[step]})
        if len(env.find("irq_abort", start)) != 1:
            env.error("no single FSW_ABORT pulse")
        for kind in ("cat_commit", "irq_cat_done", "irq_cat_fail"):
            if env.find(kind, start):
                env.error(f"{kind} after an aborted session")
        exits = [e for e in env.find("direct", start) if e["cmd"] == CBTEXIT]
        enters = [e for e in env.find("direct", start) if e["cmd"] == CBTENTER]
        if len(exits) != len(enters) or not exits:
            env.error(f"{len(enters)} CBTENTER and {len(exits)} CBTEXIT")
        else:
            withdraw = [e for e in env.find("req", enters[-1]["cycle"], value=0)]
            back = [e for e in env.find("req", withdraw[0]["cycle"], value=1,
                                        sp=before.run_sp)]
            if not back:
                env.error("the old clock was not requested")
            elif exits[-1]["clocked"] != before.run_sp or not tfc_met(
                    env, back[-1]["cycle"], exits[-1]["cycle"], before.run_sp):
                env.error("CBTEXIT away from the old clock or before its tFC")
        if env.out["run_sp"] != before.run_sp or not env.out["traffic_en"]:
            env.error("traffic not resumed at the old set point")
        if env.trained(target):
            env.error("the aborted set point reads trained")
        env.finish()

        # A later training of the same set point completes
        start, before = await train(env, target)
        check_trained(env, start, before, target)
        env.finish()


@cocotb.test()
async def test_train_fatal(dut):
    """A time-out on the return of an aborted session is fatal."""
    env = await boot(dut, seed=260, boot_sp=3)
    env.set_timeout("ACK", 1)
    start, before = await train(env, 0, False, Behaviour(ack=None), Behaviour(ack=None))
    check_status(env, {"FATAL": 1, "FATAL_STEP": 1, "BUSY": 0})
    if len(env.find("irq_fatal", start)) != 1:
        env.error("no single FSW_FATAL pulse")
    await env.run(100)
    if env.out["traffic_en"] or not env.out["hold"] or env.out["cat_run"]:
        env.error("traffic resumed, hold released or sweep running after the fatal failure")
    if env.out["cat_status"] & 1:
        env.error("CAT_STATUS.BUSY after the fatal failure")
    env.cat_start(1)
    await env.step()
    refusal = env.cycle
    await env.run(4)
    if [e["cycle"] for e in env.find("irq_refused", refusal)] != [refusal + 1]:
        env.error("START after a fatal failure not refused")
    env.finish()
