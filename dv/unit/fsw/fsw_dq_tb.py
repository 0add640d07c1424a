# =============================================================================
# fsw_dq_tb.py : cocotb tests of the sequencer's DQ training and drift retraining
# =============================================================================

import cocotb

from fsw_checks import check_status, first, ranks_of
from fsw_env import CBTENTER, MRF, MRF_NAME, MRW, PREA, STEP, BenchError, Env, value_of
from fsw_tb import INIT_LIMIT, SWITCH_LIMIT, outcome, quick
from fsw_train_tb import check_trained, train

DQ_LIMIT = 20000
TRAIN_CYCLES = 40
STEP_WRITE = 3


# -----------------------------------------------------------------------------
# Trainer stand-in and register fields
# -----------------------------------------------------------------------------
class DqTrainer:
    """Answers of one channel's trainer: done some cycles of run after the
    start, and the failures of a plan of (rank, attempt) pairs."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.fails = set()
        self.step_of_fail = STEP_WRITE
        self.lane_of_fail = index
        self.rank = 0
        self.busy = False
        self.count = 0
        self.attempt = 1
        self.done = 0
        self.fail = 0

    def step(self, out):
        attempt_fail = 0
        if out["dqt_start"]:
            self.rank = out["dqt_rank"]
            self.busy = True
            self.count = TRAIN_CYCLES
            self.attempt = 1
            self.done = 0
            self.fail = 0
        elif self.busy and out["dqt_run"]:
            self.count -= 1
            if self.count == 0:
                if (self.rank, self.attempt) in self.fails:
                    attempt_fail = 1
                    if self.attempt == 2:
                        self.busy = False
                        self.done = 1
                        self.fail = 1
                    else:
                        self.attempt = 2
                        self.count = TRAIN_CYCLES
                else:
                    self.busy = False
                    self.done = 1
        return {"done": self.done, "fail": self.fail, "attempt_fail": attempt_fail}


class DqEnv(Env):
    """The sequencer bench with the DQ training inputs of the register block
    and two trainer stand-ins."""

    def __init__(self, dut, **settings):
        super().__init__(dut, **settings)
        self.dqt_en = 0
        self.drift_en = 0
        self.valid = 0
        self.stale = 0
        self.dq_valid_view = [0, 0, 0, 0]
        self.vref_dq = {sp: [0x40 + 8 * sp + index for index in range(4)] for sp in range(4)}
        self.trainer = [DqTrainer(self, 0), DqTrainer(self, 1)]
        self.measured = 0
        self.limit = 0
        self.retrain = 0

    def sample(self):
        out = super().sample()
        dut = self.dut
        for name in ("dqt_start", "dqt_rank", "dqt_run", "dqt_busy", "dqt_hold", "dqt_commit",
                     "dqt_stale", "dqt_unusable", "dqt_sp", "init_fail", "irq_dqt_fail",
                     "dqt_fail_valid", "dqt_fail_sp", "dqt_fail_chan", "dqt_fail_rank",
                     "dqt_fail_step", "dqt_fail_lane", "dqt_fail_retry"):
            out[name] = value_of(getattr(dut, "fsw_" + name))
        return out

    def log_changes(self, cycle, out):
        super().log_changes(cycle, out)
        prev = self.prev
        for name in ("dqt_run", "dqt_busy", "init_fail"):
            if prev is None or prev[name] != out[name]:
                self.log_event(cycle, name, value=out[name])
        for name in ("dqt_start", "dqt_hold", "dqt_commit", "dqt_stale", "irq_dqt_fail"):
            if out[name]:
                self.log_event(cycle, name, rank=out["dqt_rank"], sp=out["dqt_sp"])
        if out["dqt_unusable"]:
            self.log_event(cycle, "dqt_unusable", value=out["dqt_unusable"])
        if out["dqt_fail_valid"]:
            self.log_event(cycle, "dqt_fail", sp=out["dqt_fail_sp"], chan=out["dqt_fail_chan"],
                           rank=out["dqt_fail_rank"], step=out["dqt_fail_step"],
                           lane=out["dqt_fail_lane"], retry=out["dqt_fail_retry"])

    def drive_views(self):
        super().drive_views()
        latency = self.cfg["view_latency"]
        tgt = self.tgt_history[-latency]
        word = 0
        for index, code in enumerate(self.vref_dq[tgt]):
            word |= code << (7 * index)
        self.dut.cfg_tgt_vref_dq.value = word
        self.dut.cfg_tgt_dq_valid.value = self.dq_valid_view[tgt]

    def check_direct(self, cycle, direct):
        if self.out["dqt_busy"] and direct["cmd"] == MRW and \
                MRF_NAME.get(direct["mrf"]) == "FSP_WR":
            self.log_event(cycle, "dq_fsp_wr", rank=direct["rank"], mrv=direct["mrv"])
            return
        super().check_direct(cycle, direct)

    async def step(self):
        await super().step()
        dut, out = self.dut, self.out

        # A VREF(DQ) write-back becomes the code the set point runs with
        if out["dqt_busy"]:
            for event in self.find("port", self.cycle):
                if MRF_NAME[event["mrf"]] == "VREF_DQ":
                    fields = self.sp[out["run_sp"]].fields[(event["chan"], event["rank"])]
                    fields["VREF_DQ"] = event["mrv"]
        answers = [trainer.step(out) for trainer in self.trainer]
        dut.chan_dqt_rank_done.value = answers[0]["done"] | (answers[1]["done"] << 1)
        dut.chan_dqt_rank_fail.value = answers[0]["fail"] | (answers[1]["fail"] << 1)
        dut.chan_dqt_attempt_fail.value = (answers[0]["attempt_fail"] |
                                           (answers[1]["attempt_fail"] << 1))
        dut.chan_dqt_fail_step.value = (self.trainer[0].step_of_fail |
                                        (self.trainer[1].step_of_fail << 2))
        dut.chan_dqt_fail_lane.value = (self.trainer[0].lane_of_fail |
                                        (self.trainer[1].lane_of_fail << 1))
        if out["dqt_run"] and (out["traffic_en"] or out["req"] or
                               self.phy.clocked != out["run_sp"]):
            self.error("fsw_dqt_run high with traffic, a request or another clock")
        if out["traffic_en"] and out["dqt_busy"]:
            self.error("traffic enabled during DQ training")

        # Register block: VALID and STALE follow the commit and the stale mark
        if out["dqt_commit"]:
            self.valid |= 1 << out["dqt_sp"]
            self.stale &= ~(1 << out["dqt_sp"])
        if out["dqt_stale"]:
            self.stale |= 1 << out["dqt_sp"]
        if out["dqt_unusable"]:
            usable = value_of(dut.cfg_fsw_usable) & ~out["dqt_unusable"]
            dut.cfg_fsw_usable.value = usable
        dut.cfg_dqt_en.value = self.dqt_en
        dut.cfg_drift_en.value = self.drift_en
        dut.cfg_dqt_valid.value = self.valid
        dut.cfg_dqt_stale.value = self.stale
        dut.chan_drift_measured.value = self.measured
        dut.chan_drift_limit.value = self.limit
        dut.regs_dqt_retrain.value = self.retrain
        self.limit = 0
        self.retrain = 0


async def dq_boot(dut, dqt_en=0, fails=(), **settings):
    env = DqEnv(dut, **settings)
    env.dqt_en = dqt_en
    for chan, rank, attempt in fails:
        env.trainer[chan].fails.add((rank, attempt))
    await env.reset()
    await env.run(2)
    env.init_start()
    await env.step()
    return env


async def run_to_outcome(env, what, limit=SWITCH_LIMIT):
    for _ in range(limit):
        await env.step()
        if outcome(env):
            break
    else:
        raise BenchError(f"no outcome of {what} in {limit} cycles")
    await env.run(8)


async def dq_switch(env, target, *behaviours):
    for behaviour in behaviours:
        env.phy.script.append(behaviour)
    env.request(target)
    await env.step()
    start = env.cycle
    await run_to_outcome(env, f"the switch to SP{target}")
    return start


def check_training(env, start, sp, first_rank_cycle=None):
    """FSP_WR at the operating slot on every rank, then each rank in turn with
    rank 0 held before rank 1 starts, the commit, a timing load of the running
    set point and traffic."""
    ranks = ranks_of(env)
    writes = env.find("dq_fsp_wr", start)
    op_slot = (env.out["status"] >> 28) & 1
    if sorted(e["rank"] for e in writes) != ranks or any(e["mrv"] != op_slot for e in writes):
        env.error(f"FSP_WR writes {writes}, expected slot {op_slot} on ranks {ranks}")
    starts = env.find("dqt_start", start)
    if [e["rank"] for e in starts] != ranks:
        env.error(f"trainer starts {starts}, expected ranks {ranks}")
    if writes and starts and starts[0]["cycle"] <= max(e["cycle"] for e in writes):
        env.error("training started before FSP_WR")
    holds = env.find("dqt_hold", start)
    commits = env.find("dqt_commit", start)
    if len(commits) != 1 or commits[0]["sp"] != sp:
        env.error(f"commits {commits}, expected one of SP{sp}")
        return None
    if len(ranks) == 2 and (len(holds) != 1 or len(starts) != 2 or
                            not starts[0]["cycle"] < holds[0]["cycle"] <= starts[1]["cycle"]):
        env.error(f"rank 0 held in {holds}, starts {starts}")
    run_on = first(env.find("dqt_run", start, value=1), "trainer run")["cycle"]
    if run_on > starts[0]["cycle"]:
        env.error("trainer started before run")
    commit = commits[0]["cycle"]
    loads = [e for e in env.find("load", commit) if e["run_sp"] == sp]
    resume = first(env.find("traffic_en", commit, value=1), "resume after training")["cycle"]
    if not loads or not commit < loads[0]["cycle"] < resume:
        env.error(f"commit {commit}, loads {loads}, resume {resume}")
    if env.find("traffic_en", run_on, value=1) and \
            env.find("traffic_en", run_on, value=1)[0]["cycle"] < commit:
        env.error("traffic enabled before the commit")
    return commit


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_dq_switch(dut):
    """A switch to a set point without valid or with stale results trains it
    after the clock change and before traffic; a valid one does not."""
    env = await dq_boot(dut, seed=71)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    if env.find("dqt_start"):
        env.error("initialization trained DQ with DQT_EN clear")
    env.dqt_en = 1
    for target, train in ((2, True), (0, True), (2, False), (1, True), (2, False)):
        start = await dq_switch(env, target, quick())
        if not env.find("irq_done", start) or env.out["run_sp"] != target:
            env.error(f"switch to SP{target} did not end at its target")
        ready = first(env.find("ready", start, tag=target), "tagged ready")["cycle"]
        if train:
            check_training(env, ready, target)
        elif env.find("dqt_start", start) or env.find("dqt_busy", start, value=1):
            env.error(f"switch to the valid SP{target} trained DQ")
        if len(env.find("irq_done", start)) != 1:
            env.error("FSW_DONE raised other than once")

    # A stale set point is trained again
    env.stale |= 1 << 0
    start = await dq_switch(env, 0, quick())
    check_training(env, start, 0)
    env.finish()


async def failed_switch(dut, seed, fails):
    """Boot, then a switch to SP2 whose DQ training fails twice, until traffic
    runs again at the old set point."""
    env = await dq_boot(dut, seed=seed, fails=fails, recovery=0)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.dqt_en = 1
    old = env.out["run_sp"]
    start = await dq_switch(env, 2, quick(), quick(), quick())
    for _ in range(DQ_LIMIT):
        await env.step()
        if env.out["traffic_en"] and env.out["run_sp"] == old:
            break
    else:
        raise BenchError("no return to the old set point")
    await env.run(8)
    return env, old, start


@cocotb.test()
async def test_dq_switch_fail(dut):
    """A second failure on any rank marks the target unusable and returns to
    the old set point by the abort path, with every attempt logged."""
    env, old, start = await failed_switch(dut, 72, ((1, 1, 1), (1, 1, 2)))
    fails = env.find("dqt_fail", start)
    want = [dict(sp=2, chan=1, rank=1, step=STEP_WRITE, lane=1, retry=0),
            dict(sp=2, chan=1, rank=1, step=STEP_WRITE, lane=1, retry=1)]
    got = [{k: e[k] for k in ("sp", "chan", "rank", "step", "lane", "retry")} for e in fails]
    if got != want:
        env.error(f"failure log {got}, expected {want}")
    if len(env.find("irq_dqt_fail", start)) != 2:
        env.error("DQT_FAIL not raised for each attempt")
    unusable = env.find("dqt_unusable", start)
    if [e["value"] for e in unusable] != [1 << 2]:
        env.error(f"unusable marks {unusable}, expected SP2")
    if env.find("dqt_commit", start):
        env.error("failed training committed")
    if not env.find("irq_abort", start) or env.find("irq_done", start):
        env.error("no abort interrupt, or a done one")
    check_status(env, {"ABORTED": 1, "DONE": 0, "BUSY": 0, "ABORT_STEP": 7, "ABORT_CAUSE": 3,
                       "LAST_TARGET": 2})
    reqs = [e["sp"] for e in env.find("req", start, value=1)]
    if reqs[:2] != [2, 0] or reqs[-1] != old:
        env.error(f"requests {reqs}, expected SP2, the recovery SP0 and back to SP{old}")
    fspop = [e for e in env.find("direct", start) if e["cmd"] == MRW and
             e["mrf"] == MRF["FSP_OP"]]
    if len(fspop) != 2 * len(ranks_of(env)):
        env.error(f"FSP-OP writes {fspop}, expected the switch's and the return's")
    if value_of(dut.cfg_fsw_usable) & (1 << 2):
        env.error("SP2 still usable")
    env.finish()


@cocotb.test()
async def test_dq_init(dut):
    """With DQT_EN, INIT_DONE and traffic wait for the training of the boot set
    point; a second failure ends initialization with INIT_FAIL."""
    env = await dq_boot(dut, dqt_en=1, seed=73)
    start = env.cycle
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT + DQ_LIMIT, "initialization")
    await env.run(8)
    boot = env.cfg["boot_sp"]
    commit = check_training(env, start, boot)
    done = first(env.find("init_done", start, value=1), "INIT_DONE")["cycle"]
    if commit is not None and done <= commit:
        env.error(f"INIT_DONE in {done}, commit in {commit}")
    if env.find("irq_done", start) or env.find("init_fail", start, value=1):
        env.error("initialization training raised FSW_DONE or INIT_FAIL")
    busy_off = first(env.find("init_busy", start + 2, value=0), "INIT_BUSY fall")["cycle"]
    if busy_off < done - 1:
        env.error(f"INIT_BUSY fell in {busy_off}, INIT_DONE rose in {done}")
    env.finish()

    env = await dq_boot(dut, dqt_en=1, seed=74, two_ranks=0, fails=((0, 0, 1), (0, 0, 2)))
    start = env.cycle
    await env.run_until(lambda e: e.out["init_fail"], INIT_LIMIT + DQ_LIMIT, "INIT_FAIL")
    await env.run(200)
    if env.out["init_done"] or env.out["traffic_en"] or env.out["init_busy"]:
        env.error("initialization did not end with traffic off")
    if len(env.find("dqt_fail", start)) != 2 or env.find("dqt_commit", start):
        env.error("failed initialization training logged or committed wrongly")
    if env.find("dqt_unusable", start) or env.find("irq_abort", start):
        env.error("initialization failure marked a set point unusable or aborted")
    env.finish()


@cocotb.test()
async def test_dq_retrain(dut):
    """RETRAIN stops traffic, closes the banks, trains the running set point and
    resumes; a second failure writes VREF(DQ) back on both ranks and marks the
    set point stale."""
    env = await dq_boot(dut, seed=75)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.dqt_en = 1
    run = env.out["run_sp"]
    status = env.out["status"]
    env.retrain = 1
    await env.step()
    start = env.cycle
    await env.run_until(lambda e: e.find("dqt_commit", start) and e.out["traffic_en"],
                        DQ_LIMIT, "retraining")
    await env.run(8)
    stop = first(env.find("traffic_en", start, value=0), "traffic stop")["cycle"]
    preas = [e for e in env.find("direct", start) if e["cmd"] == PREA]
    if sorted(e["rank"] for e in preas) != ranks_of(env) or preas[0]["cycle"] <= stop:
        env.error(f"PREA {preas} after the traffic stop in {stop}")
    check_training(env, start, run)
    if env.find("req", start, value=1) or env.find("irq_done", start) or \
            env.out["status"] != status:
        env.error("retraining changed the clock or the switch status")

    # Both attempts of rank 0 fail on channel 0
    env.trainer[0].fails = {(0, 1), (0, 2)}
    env.dq_valid_view[run] = 1
    env.retrain = 1
    await env.step()
    start = env.cycle
    await env.run_until(lambda e: e.find("dqt_stale", start) and e.out["traffic_en"],
                        DQ_LIMIT, "failed retraining")
    await env.run(8)
    stale = env.find("dqt_stale", start)
    if [e["sp"] for e in stale] != [run] or not (env.stale >> run) & 1:
        env.error(f"stale marks {stale}, expected SP{run}")
    if env.find("dqt_commit", start) or env.find("dqt_unusable", start):
        env.error("failed retraining committed or marked the set point unusable")
    fail = stale[0]["cycle"] if stale else start
    for chan in (0, 1):
        got = [(e["rank"], MRF_NAME[e["mrf"]]) for e in env.find("port", fail, chan=chan)]
        want = [(rank, "VREF_DQ") for rank in ranks_of(env)]
        if got != want:
            env.error(f"channel {chan} writes {got} after the failure, expected {want}")
    for chan in (0, 1):
        for rank in ranks_of(env):
            code = env.vref_dq[run][2 * chan + rank]
            held = env.chan[chan].slots[rank].values[(env.out["status"] >> 28) & 1]
            if held.get("VREF_DQ") != code:
                env.error(f"channel {chan} rank {rank} holds VREF_DQ {held.get('VREF_DQ')}, "
                          f"saved code {code}")
    env.finish()


@cocotb.test()
async def test_dq_retrain_zq_latch(dut):
    """A ZQ calibration that the refresh engine latches on channel 0 just before
    its quiet answer at the end of a retraining still runs its tZQLAT, so the
    timing load that ends the retraining waits until that rule has run out."""
    env = DqEnv(dut, seed=79)
    run = env.cfg["boot_sp"]
    env.sp[run].tzqlat = 14
    await env.reset()
    await env.run(2)
    env.init_start()
    await env.step()
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.dqt_en = 1
    for _ in range(4):
        env.retrain = 1
        await env.step()
        start = env.cycle
        await env.run_until(lambda e: e.out["dqt_busy"], DQ_LIMIT, "retraining start")
        env.chan[0].zq_at_quiet = True
        await env.run_until(lambda e: e.find("dqt_commit", start) and e.out["traffic_en"],
                            DQ_LIMIT, "retraining")
        await env.run(8)
        check_training(env, start, run)
        latch = first(env.find("zqlatch", start), "ZQLATCH before the quiet answer")
        loads = env.find("load", latch["cycle"])
        if not loads:
            env.error(f"no timing load after the ZQLATCH in {latch['cycle']}")
        elif loads[0]["cycle"] + 1 < latch["cycle"] + env.sp[run].tzqlat:
            env.error(f"timing load reaches the channels in {loads[0]['cycle'] + 1}, "
                      f"ZQLATCH in {latch['cycle']} with tZQLAT {env.sp[run].tzqlat}")
    env.finish()


@cocotb.test()
async def test_dq_drift_retrain(dut):
    """After a switch with DRIFT_EN, a correction at LIMIT before every rank is
    measured retrains the set point; a later one does not."""
    env = await dq_boot(dut, seed=76)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.dqt_en = 1
    env.drift_en = 1
    env.valid = 0xF
    start = await dq_switch(env, 1, quick())
    if env.find("dqt_start", start):
        env.error("switch to a valid set point trained DQ")
    env.limit = 0x2
    await env.step()
    limit = env.cycle
    await env.run_until(lambda e: e.find("dqt_commit", limit) and e.out["traffic_en"],
                        DQ_LIMIT, "drift retraining")
    check_training(env, limit, 1)

    # Every rank measured: a later limit only marks the set point stale. The
    # bits are set ahead of the request, because a switch waits for the
    # measurement that follows the load of the retraining.
    env.measured = 0xF
    start = await dq_switch(env, 2, quick())
    await env.run(4)
    env.limit = 0x1
    await env.step()
    limit = env.cycle
    await env.run(400)
    if env.find("dqt_start", limit) or env.find("traffic_en", limit, value=0):
        env.error("a limit after every rank was measured retrained the set point")
    env.finish()


@cocotb.test()
async def test_dq_slot_vref(dut):
    """A set point with DQ results writes its trained VREF(DQ) of each channel
    and rank in the slot writes of a switch."""
    env = await dq_boot(dut, seed=77)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.dq_valid_view[2] = 1
    env.sp[2].keep_register_vref_dq()
    for chan in (0, 1):
        for rank in (0, 1):
            env.sp[2].fields[(chan, rank)]["VREF_DQ"] = env.vref_dq[2][2 * chan + rank]
    start = await dq_switch(env, 2, quick())
    for chan in (0, 1):
        got = [(e["rank"], e["mrv"]) for e in env.find("port", start, chan=chan)
               if MRF_NAME[e["mrf"]] == "VREF_DQ"]
        want = [(rank, env.vref_dq[2][2 * chan + rank]) for rank in ranks_of(env)]
        if got != want:
            env.error(f"channel {chan} VREF_DQ slot writes {got}, expected {want}")
    start = await dq_switch(env, 0, quick())
    for chan in (0, 1):
        got = [(e["rank"], e["mrv"]) for e in env.find("port", start, chan=chan)
               if MRF_NAME[e["mrf"]] == "VREF_DQ"]
        want = [(rank, env.sp[0].fields[(0, rank)]["VREF_DQ"]) for rank in ranks_of(env)]
        if got != want:
            env.error(f"channel {chan} VREF_DQ slot writes {got} without results, "
                      f"expected {want}")
    env.finish()


@cocotb.test()
async def test_dq_init_vref(dut):
    """With VALID set for the boot set point, initialization writes its trained
    VREF(DQ) code of each channel and rank, not the MR_RANKn field."""
    for two_ranks in (1, 0):
        env = DqEnv(dut, seed=78 + two_ranks, two_ranks=two_ranks)
        boot = env.cfg["boot_sp"]
        env.valid = 1 << boot
        env.dq_valid_view[boot] = 1
        env.sp[boot].keep_register_vref_dq()
        for chan in (0, 1):
            for rank in (0, 1):
                env.sp[boot].fields[(chan, rank)]["VREF_DQ"] = env.vref_dq[boot][2 * chan + rank]
        await env.reset()
        await env.run(2)
        env.init_start()
        await env.step()
        start = env.cycle
        await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
        await env.run(4)
        writes = [e for e in env.find("direct", start)
                  if e["cmd"] == MRW and MRF_NAME[e["mrf"]] == "VREF_DQ"]
        for chan, name in enumerate(("mrv", "mrv1")):
            got = [(e["rank"], e[name]) for e in writes]
            want = [(rank, env.vref_dq[boot][2 * chan + rank]) for rank in ranks_of(env)]
            if got != want:
                env.error(f"channel {chan} initialization VREF_DQ writes {got}, expected {want}")
        env.finish()


@cocotb.test()
async def test_dq_train_slot_vref(dut):
    """With VALID set for the target, the slot write of a CA training writes
    the trained VREF(DQ) code of each channel and rank, not the MR_RANKn
    field, whether CAT_CTRL.START or a switch asked for the training."""
    for index, (two_ranks, target, by_switch) in enumerate(((1, 1, False), (0, 2, True))):
        env = await dq_boot(dut, seed=93 + index, two_ranks=two_ranks)
        await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
        await env.run(4)
        env.valid = 1 << target
        env.dq_valid_view[target] = 1
        env.sp[target].keep_register_vref_dq()
        for chan in (0, 1):
            for rank in (0, 1):
                env.sp[target].fields[(chan, rank)]["VREF_DQ"] = \
                    env.vref_dq[target][2 * chan + rank]
        if by_switch:
            env.needs = 1 << target
        start, before = await train(env, target, by_switch)
        check_trained(env, start, before, target, by_switch=by_switch)

        # Session slot writes, before the first CBTENTER
        enter = first([e for e in env.find("direct", start) if e["cmd"] == CBTENTER],
                      "CBTENTER")["cycle"]
        writes = [e for e in env.find("direct", start) if e["cycle"] < enter and
                  e["cmd"] == MRW and MRF_NAME[e["mrf"]] == "VREF_DQ"]
        for chan, name in enumerate(("mrv", "mrv1")):
            got = [(e["rank"], e[name]) for e in writes]
            want = [(rank, env.vref_dq[target][2 * chan + rank]) for rank in ranks_of(env)]
            if got != want:
                env.error(f"channel {chan} session VREF_DQ writes {got}, expected {want}")
        if by_switch and env.out["run_sp"] != target:
            env.error(f"SP{env.out['run_sp']} runs after the switch to SP{target}")
        env.finish()


@cocotb.test()
async def test_dq_switch_after_abort(dut):
    """A switch that follows the abort of a failed DQ training trains its own
    untrained target."""
    # Both attempts of rank 0 fail on channel 0 at SP2
    env, old, start = await failed_switch(dut, 91, ((0, 0, 1), (0, 0, 2)))
    if not env.find("irq_abort", start) or env.find("dqt_commit", start):
        env.error("failed training of SP2 did not abort, or committed")

    # The next target has no valid results either
    env.trainer[0].fails.clear()
    target = 1 if old != 1 else 0
    start = await dq_switch(env, target, quick())
    if not env.find("irq_done", start) or env.out["run_sp"] != target:
        env.error(f"switch to SP{target} did not end at its target")
    if not env.find("dqt_start", start):
        env.error(f"switch to the untrained SP{target} after the abort trained no DQ")
    else:
        check_training(env, start, target)
    env.finish()


def check_end_paydown(env, end, before, what):
    """From the end of a DQ training refresh is pulled in while it still runs
    beside the training, and only then held off, all before the cycle given."""
    pulls = env.find("pullin", end, value=1)
    if not pulls or pulls[0]["cycle"] >= before:
        env.error(f"{what}: no pull-in from {end} to {before}")
        return
    pull = pulls[0]["cycle"]
    holds = env.find("hold", end, value=1)
    if not holds or not pull < holds[0]["cycle"] < before:
        env.error(f"{what}: hold-off {holds[:1]} not between the pull-in in {pull} "
                  f"and {before}")
        return
    hold = holds[0]["cycle"]
    ends = env.find("pullin", pull + 1, value=0)
    if not ends or ends[0]["cycle"] != hold:
        env.error(f"{what}: pull-in ended in {ends[:1]}, hold-off in {hold}")
    if [e for e in env.find("dqt_busy", end, value=0) if e["cycle"] <= hold]:
        env.error(f"{what}: DQ training ended before the hold-off in {hold}")


@cocotb.test()
async def test_dq_end_paydown(dut):
    """Refresh is paid down before the hold-off that ends a DQ training, after
    a pass before the timing load, after a failed retraining once VREF(DQ) is
    written back, and after a failed training of a switch target before the
    abort path requests the recovery set point."""
    env = await dq_boot(dut, seed=79)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.dqt_en = 1
    start = await dq_switch(env, 2, quick())
    commit = first(env.find("dqt_commit", start), "commit")["cycle"]
    load = first([e for e in env.find("load", commit) if e["run_sp"] == 2], "load")["cycle"]
    check_end_paydown(env, commit, load, "passed training")

    env.trainer[1].fails = {(0, 1), (0, 2)}
    env.retrain = 1
    await env.step()
    start = env.cycle
    await env.run_until(lambda e: e.find("dqt_stale", start) and e.out["traffic_en"],
                        DQ_LIMIT, "failed retraining")
    stale = first(env.find("dqt_stale", start), "stale mark")["cycle"]
    writes = [e["cycle"] for e in env.find("port", stale) if MRF_NAME[e["mrf"]] == "VREF_DQ"]
    load = first(env.find("load", stale), "load")["cycle"]
    check_end_paydown(env, max(writes, default=stale), load, "failed retraining")

    env.trainer[1].fails = {(0, 1), (0, 2)}
    start = await dq_switch(env, 1, quick(), quick(), quick())
    await env.run_until(lambda e: e.out["traffic_en"], DQ_LIMIT, "return")
    fail = env.find("dqt_fail", start, retry=1)
    fail = fail[-1]["cycle"] if fail else start
    request = first(env.find("req", fail, value=1), "recovery request")["cycle"]
    check_end_paydown(env, fail, request, "failed switch training")
    env.finish()


@cocotb.test()
async def test_dq_switch_waits_for_measurement(dut):
    """With DRIFT_EN, a switch requested before the first drift measurement
    after the last timing load writes no slot field until every rank in use
    of both channels is measured, and then runs to DONE. A measurement that
    outlasts the MRW time-out aborts the switch in step 1."""
    env = await dq_boot(dut, seed=78)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    env.drift_en = 1
    env.measured = 0xF
    await dq_switch(env, 1, quick())
    # The lanes clear the measured bits at the load
    env.measured = 0
    await env.run(20)

    env.phy.script.append(quick())
    env.request(2)
    await env.step()
    start = env.cycle
    await env.run(300)
    env.measured = 0x3
    await env.run(100)
    if env.find("present", start) or env.find("port", start):
        env.error("slot write before every rank was measured")
    if not env.out["busy"] or env.find("irq_abort", start):
        env.error("the waiting switch ended before the measurement")
    env.finish()
    env.measured = 0xF
    await env.step()
    measured = env.cycle
    await run_to_outcome(env, "the switch to SP2")
    presented = env.find("present", start)
    if not presented or presented[0]["cycle"] <= measured:
        env.error(f"first slot write {presented[:1]} not after the measurement at {measured}")
    if not env.find("irq_done", start) or env.find("irq_abort", start):
        env.error("the switch after the measurement did not complete")
    check_status(env, {"DONE": 1, "ABORTED": 0, "LAST_TARGET": 2})

    # No measurement: the MRW time-out ends the wait before any command
    env.measured = 0
    env.set_timeout("MRW", 2)
    await env.run(20)
    start = await dq_switch(env, 3, quick())
    if env.find("present", start) or env.find("port", start) or env.find("phy_req", start):
        env.error("a switch aborted in its wait sent a command or a request")
    check_status(env, {"ABORTED": 1, "ABORT_STEP": STEP["MRW"]})
    env.finish()
