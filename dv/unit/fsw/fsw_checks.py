# =============================================================================
# fsw_checks.py : expected switch outcomes from the interface specification
# =============================================================================

from fsw_env import (MR_FIELDS, MRF, MRF_NAME, MRW, PREA, STEP, CAUSE_TIMEOUT, FATAL_STEP,
                     TICK_PS, BenchError, status_field)


def first(events, what):
    if not events:
        raise BenchError(f"no {what}")
    return events[0]


def last(events, what):
    if not events:
        raise BenchError(f"no {what}")
    return events[-1]


def tfc_met(env, start_edge, end_edge, sp):
    """The interval between two rising edges covers tFC of the set point."""
    return (env.edge(end_edge) - env.edge(start_edge)) * 256 >= env.sp[sp].tfc * 1000


def tfc_end(env, start_edge, sp):
    """First edge at which tFC from start_edge has passed."""
    cycle = start_edge
    while not tfc_met(env, start_edge, cycle, sp):
        cycle += 1
    return cycle


class Snapshot:
    """State before a request, taken from the DUT's own status word."""

    def __init__(self, env):
        out = env.out
        self.cycle = env.cycle
        self.status = out["status"]
        self.run_sp = out["run_sp"]
        self.op_slot = status_field(out["status"], "OP_SLOT")
        self.slot = [(status_field(out["status"], "SLOT0_SP"),
                      status_field(out["status"], "SLOT0_VALID")),
                     (status_field(out["status"], "SLOT1_SP"),
                      status_field(out["status"], "SLOT1_VALID"))]


def ranks_of(env):
    return [0, 1] if env.cfg["two_ranks"] else [0]


def expected_port_writes(env, chan, target, slot):
    want = []
    for rank in ranks_of(env):
        fields = env.sp[target].fields[(chan, rank)]
        want.append((rank, "FSP_WR", slot))
        want += [(rank, name, fields[name]) for name in MR_FIELDS]
    return want


def port_writes(env, chan, since):
    return [(e["rank"], MRF_NAME[e["mrf"]], e["mrv"]) for e in env.find("port", since, chan=chan)]


def check_status(env, expect):
    word = env.out["status"]
    for name, value in expect.items():
        if value is None:
            continue
        got = status_field(word, name)
        if got != value:
            env.error(f"FSW_STATUS.{name} is {got}, expected {value}")


def slot_expect(before, slot, value):
    fields = {}
    for index in (0, 1):
        sp, valid = value if index == slot else before.slot[index]
        fields[f"SLOT{index}_SP"] = sp
        fields[f"SLOT{index}_VALID"] = valid
    return fields


def fspop_writes(env, since, until=None):
    return [e for e in env.find("direct", since) if e["cmd"] == MRW and
            e["mrf"] == MRF["FSP_OP"] and (until is None or e["cycle"] <= until)]


def check_once(env, kind, since, what):
    found = env.find(kind, since)
    if len(found) != 1:
        env.error(f"{len(found)} {what} pulses, expected one")
    return found[0]["cycle"] if found else None


def check_none(env, kind, since, what):
    found = env.find(kind, since)
    if found:
        env.error(f"unexpected {what} in cycle {found[0]['cycle']}")


# -----------------------------------------------------------------------------
# Completed switch
# -----------------------------------------------------------------------------
def check_done(env, start, before, target):
    """Steps 1 to 5 in order, tFC in real time and the DONE outcome."""
    slot = 1 - before.op_slot
    ranks = ranks_of(env)
    for chan in (0, 1):
        got = port_writes(env, chan, start)
        want = expected_port_writes(env, chan, target, slot)
        if got != want:
            env.error(f"channel {chan} slot writes {got}, expected {want}")
    last_port = last(env.find("port", start), "slot write")["cycle"]

    pull = first(env.find("pullin", start, value=1), "pull-in request")["cycle"]
    hold = first(env.find("hold", start, value=1), "refresh hold")["cycle"]
    pull_off = first(env.find("pullin", pull, value=0), "pull-in release")["cycle"]
    stop = first(env.find("traffic_en", start, value=0), "traffic stop")["cycle"]
    if not last_port < pull < hold < stop or pull_off > hold:
        env.error(f"step order: last slot write {last_port}, pull-in {pull}, hold {hold}, "
                  f"pull-in off {pull_off}, traffic stop {stop}")

    directs = env.find("direct", start)
    preas = [e for e in directs if e["cmd"] == PREA]
    fspops = fspop_writes(env, start)
    if len(preas) + len(fspops) != len(directs):
        env.error(f"direct commands other than PREA and FSP-OP: {directs}")
    if sorted(e["rank"] for e in preas) != ranks or sorted(e["rank"] for e in fspops) != ranks:
        env.error(f"PREA ranks {[e['rank'] for e in preas]}, FSP-OP ranks "
                  f"{[e['rank'] for e in fspops]}, expected {ranks} each")
    if any(e["mrv"] != slot for e in fspops):
        env.error(f"FSP-OP values {[e['mrv'] for e in fspops]}, expected slot {slot}")
    if preas and fspops and (min(e["cycle"] for e in preas) <= stop or
                             min(e["cycle"] for e in fspops) <= max(e["cycle"] for e in preas)):
        env.error("PREA before the traffic stop or FSP-OP before the last PREA")
    last_fspop = last(fspops, "FSP-OP write")["cycle"]

    reqs = env.find("req", start, value=1)
    if len(reqs) != 1 or reqs[0]["sp"] != target or reqs[0]["cycle"] <= last_fspop:
        env.error(f"requests {reqs}, expected one for SP{target} after cycle {last_fspop}")
    ack = first(env.find("ack", start, value=1), "acknowledge")["cycle"]
    ready = first(env.find("ready", ack, tag=target), "tagged ready")["cycle"]
    loads = env.find("load", start)
    resume = first(env.find("traffic_en", stop, value=1), "resume")["cycle"]
    req_off = first(env.find("req", start, value=0), "withdrawal")["cycle"]
    if (len(loads) != 1 or loads[0]["run_sp"] != target
            or not ready < loads[0]["cycle"] < resume - 1):
        env.error(f"timing loads {loads}, expected one of SP{target} after the ready "
                  f"{ready} and at least two cycles before the resume {resume}")
    if req_off > resume:
        env.error(f"request withdrawn in {req_off}, after the resume {resume}")

    # tFC from the FSP-OP write on the PHY port to the resume
    if not tfc_met(env, last_fspop + 1, resume, target):
        env.error(f"resume {env.edge(resume) - env.edge(last_fspop + 1)} ps after FSP-OP, "
                  f"tFC is {env.sp[target].tfc * 1000 // 256} ps")

    # The running set point follows the tagged ready
    runs = env.find("run_sp", start)
    if len(runs) != 1 or runs[0]["value"] != target or not ready < runs[0]["cycle"] <= ready + 3:
        env.error(f"fsw_run_sp changes {runs}, expected SP{target} just after the ready {ready}")
    windows = env.find("window", start)
    if [e["value"] for e in windows] != [1, 0] or not ack < windows[0]["cycle"] <= ack + 2 or \
            not ready < windows[1]["cycle"] <= ready + 2:
        env.error(f"frequency window {windows}, acknowledge {ack}, ready {ready}")

    done = check_once(env, "irq_done", start, "FSW_DONE")
    if done is not None and done != resume:
        env.error(f"FSW_DONE in cycle {done}, resume in {resume}")
    check_none(env, "irq_abort", start, "FSW_ABORT")
    check_none(env, "irq_fatal", start, "FSW_FATAL")
    busy = env.find("busy", start)
    if [e["value"] for e in busy] != [1, 0] or busy[0]["cycle"] != start + 1 or \
            busy[1]["cycle"] != resume:
        env.error(f"BUSY changes {busy}, request in {start}, resume in {resume}")
    expect = {"BUSY": 0, "DONE": 1, "ABORTED": 0, "FATAL": 0, "LAST_TARGET": target,
              "ABORT_STEP": 0, "ABORT_CAUSE": 0, "OP_SLOT": slot}
    expect.update(slot_expect(before, slot, (target, 1)))
    check_status(env, expect)
    for name, value in (("traffic_en", 1), ("hold", 0), ("pullin", 0), ("window", 0),
                        ("req", 0), ("run_sp", target)):
        if env.out[name] != value:
            env.error(f"{name} is {env.out[name]} after the switch, expected {value}")

    # Blackout share of the sequencer
    end = max(tfc_end(env, last_fspop + 1, target), ready + 1)
    return {"to_fspop": last_fspop - stop, "after_tfc": resume - end, "stop": stop,
            "fspop": last_fspop, "resume": resume, "ready": ready}


# -----------------------------------------------------------------------------
# Abort before FSP-OP
# -----------------------------------------------------------------------------
# Event that starts each step's time-out, and the edge offset at which the
# sequencer sees it: its own outputs count from their edge, PHY inputs from
# the edge that samples them.
STEP_START = {"MRW": ("busy", 1, 0), "PAYDOWN": ("pullin", 1, 0), "REF_WAIT": ("hold", 1, 0),
              "DRAIN": ("traffic_en", 0, 0), "ACK": ("req", 1, 0), "READY": ("ack", 1, 1)}


def abort_cycle(env, start):
    for event in env.find("status", start):
        if status_field(event["value"], "ABORT_STEP"):
            return event["cycle"]
    raise BenchError("no abort step recorded")


def check_window(env, start_cycle, end_cycle, ticks, what, known_clock=True):
    """A step with field k ends after more than 256 k ns and at most 256 (k + 1)
    ns plus three cycles of the bench's observation latency. While the clock
    is not known the shorter period is counted, so only the lower bound
    holds."""
    elapsed = env.edge(end_cycle) - env.edge(start_cycle)
    period = env.edge(end_cycle) - env.edge(end_cycle - 1)
    upper = (ticks + 1) * TICK_PS + 3 * period if known_clock else None
    if elapsed <= ticks * TICK_PS or (upper is not None and elapsed > upper):
        env.error(f"{what} time-out after {elapsed} ps with field {ticks}")
    return elapsed


def step_start(env, start, step):
    kind, value, offset = STEP_START[step]
    return first(env.find(kind, start, value=value), f"start of {step}")["cycle"] + offset


def check_abort_before(env, start, before, target, step, ticks=None):
    slot = 1 - before.op_slot
    abort_at = abort_cycle(env, start)
    abort = check_once(env, "irq_abort", start, "FSW_ABORT")
    check_none(env, "irq_done", start, "FSW_DONE")
    check_none(env, "req", start + 1, "frequency request")
    check_none(env, "load", start, "timing load")
    if fspop_writes(env, start):
        env.error("FSP-OP written in an abort before FSP-OP")
    if ticks is not None:
        check_window(env, step_start(env, start, step), abort_at, ticks, step)
    resume = env.find("traffic_en", start, value=1)
    if env.find("traffic_en", start, value=0) and not resume:
        env.error("traffic not resumed")
    if abort is not None and resume and resume[-1]["cycle"] != abort:
        env.error(f"traffic resumes in {resume[-1]['cycle']}, FSW_ABORT in {abort}")
    expect = {"BUSY": 0, "DONE": 0, "ABORTED": 1, "FATAL": 0, "LAST_TARGET": target,
              "ABORT_STEP": STEP[step], "ABORT_CAUSE": CAUSE_TIMEOUT, "OP_SLOT": before.op_slot}
    written = len(port_writes(env, 0, start)) == len(expected_port_writes(env, 0, target, slot))
    written = written and len(port_writes(env, 1, start)) == len(
        expected_port_writes(env, 1, target, slot))
    if step == "MRW":
        # The slot is invalid from its first write, whatever SP field it shows
        began = bool(env.find("present", start))
        value = (None, 0) if began else before.slot[slot]
        expect.update(slot_expect(before, slot, value))
    else:
        if not written:
            env.error("slot write incomplete before a later step")
        expect.update(slot_expect(before, slot, (target, 1)))
    check_status(env, expect)
    for name, value in (("traffic_en", 1), ("hold", 0), ("pullin", 0), ("window", 0),
                        ("req", 0), ("run_sp", before.run_sp)):
        if env.out[name] != value:
            env.error(f"{name} is {env.out[name]} after the abort, expected {value}")
    return abort_at


# -----------------------------------------------------------------------------
# Abort after FSP-OP
# -----------------------------------------------------------------------------
def check_abort_after(env, start, before, target, step, cause, skip, ticks=None,
                      known_clock=True):
    """Recovery order of the subsection Abort and recovery."""
    old = before.run_sp
    rec = env.cfg["recovery"]
    slot = 1 - before.op_slot
    ranks = ranks_of(env)
    abort_at = abort_cycle(env, start)
    if ticks is not None:
        check_window(env, step_start(env, start, step), abort_at, ticks, step, known_clock)
    writes = fspop_writes(env, start)
    forward = [e for e in writes if e["cycle"] < abort_at]
    back = [e for e in writes if e["cycle"] > abort_at]
    if any(e["mrv"] != slot for e in forward) or any(e["mrv"] != 1 - slot for e in back):
        env.error(f"FSP-OP values {[(e['cycle'], e['mrv']) for e in writes]}, abort in {abort_at}")
    if sorted(e["rank"] for e in back) != ranks:
        env.error(f"write-back ranks {[e['rank'] for e in back]}, expected {ranks}")
    if not back:
        raise BenchError("no FSP-OP write-back")
    first_back = back[0]["cycle"]
    last_back = back[-1]["cycle"]

    # Withdrawal, then the recovery request unless the PHY still runs the old
    # set point and it is the recovery set point.
    reqs = [e for e in env.find("req", abort_at) if e["value"] == 1]
    if skip:
        if any(e["cycle"] < first_back for e in reqs):
            env.error("recovery request although the old set point is the recovery one")
        if not tfc_met(env, abort_at, first_back, rec):
            env.error("write-back sooner than tFC after the abort")
    else:
        rec_req = first(reqs, "recovery request")
        if rec_req["sp"] != rec:
            env.error(f"recovery request for SP{rec_req['sp']}, expected SP{rec}")
        lows = env.find("ack", abort_at, value=0)
        acked = [e for e in env.find("ack", start, value=1) if e["cycle"] < abort_at]
        if acked and (not lows or lows[0]["cycle"] >= rec_req["cycle"]):
            env.error("recovery request before the acknowledge was seen low")
        rec_ready = first(env.find("ready", rec_req["cycle"], tag=rec), "recovery ready")
        loads = env.find("load", rec_req["cycle"])
        if not loads or loads[0]["run_sp"] != rec or loads[0]["cycle"] <= rec_ready["cycle"]:
            env.error(f"no load of SP{rec} after its ready: {loads}")
        elif first_back <= loads[0]["cycle"] + 1:
            env.error("write-back before or just after the recovery timing load")
        if not tfc_met(env, rec_req["cycle"], first_back, rec):
            env.error("write-back sooner than tFC after the recovery request")

    # tFC again from the last write-back, then the old clock
    if rec != old:
        back_req = [e for e in reqs if e["cycle"] > last_back]
        withdraw = [e for e in env.find("req", last_back, value=0)]
        if not withdraw or not tfc_met(env, last_back + 1, withdraw[0]["cycle"], rec):
            env.error("recovery request withdrawn sooner than tFC after the write-back")
        ret = first(back_req, "request of the old set point")
        if ret["sp"] != old:
            env.error(f"return request for SP{ret['sp']}, expected SP{old}")
        ready = first(env.find("ready", ret["cycle"], tag=old), "ready of the old set point")
        end_from = ready["cycle"]
    else:
        end_from = last_back
    resume = first(env.find("traffic_en", end_from, value=1), "resume")["cycle"]
    if rec == old and not tfc_met(env, last_back + 1, resume, rec):
        env.error("resume sooner than tFC after the write-back")
    # Each channel takes the load a cycle late, and traffic follows a cycle
    # after that.
    final = [e for e in env.find("load", end_from) if e["cycle"] < resume]
    if not final or final[-1]["run_sp"] != old or final[-1]["cycle"] != resume - 2:
        env.error(f"final timing loads {final}, expected SP{old} two cycles before the resume")
    abort = check_once(env, "irq_abort", start, "FSW_ABORT")
    if abort is not None and abort != resume:
        env.error(f"FSW_ABORT in {abort}, resume in {resume}")
    check_none(env, "irq_done", start, "FSW_DONE")
    check_none(env, "irq_fatal", start, "FSW_FATAL")
    expect = {"BUSY": 0, "DONE": 0, "ABORTED": 1, "FATAL": 0, "LAST_TARGET": target,
              "ABORT_STEP": STEP[step], "ABORT_CAUSE": cause, "OP_SLOT": before.op_slot}
    expect.update(slot_expect(before, slot, (target, 1)))
    check_status(env, expect)
    for name, value in (("traffic_en", 1), ("hold", 0), ("pullin", 0), ("window", 0),
                        ("req", 0), ("run_sp", old)):
        if env.out[name] != value:
            env.error(f"{name} is {env.out[name]} after the abort, expected {value}")
    return abort_at


# -----------------------------------------------------------------------------
# Fatal failure
# -----------------------------------------------------------------------------
def check_fatal(env, start, step):
    fatal = check_once(env, "irq_fatal", start, "FSW_FATAL")
    check_none(env, "irq_done", start, "FSW_DONE")
    check_none(env, "irq_abort", start, "FSW_ABORT")
    if fatal is not None:
        check_none(env, "direct", fatal, "direct command after the fatal failure")
        check_none(env, "port", fatal, "port command after the fatal failure")
        check_none(env, "load", fatal, "timing load after the fatal failure")
    check_status(env, {"BUSY": 0, "DONE": 0, "ABORTED": 0, "FATAL": 1,
                       "FATAL_STEP": FATAL_STEP[step]})
    for name, value in (("traffic_en", 0), ("hold", 1), ("req", 0), ("window", 0)):
        if env.out[name] != value:
            env.error(f"{name} is {env.out[name]} after the fatal failure, expected {value}")
    return fatal
