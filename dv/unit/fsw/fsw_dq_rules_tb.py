# =============================================================================
# fsw_dq_rules_tb.py : sequencer cases of retraining refusals and drift limits
# =============================================================================

import cocotb

from fsw_checks import check_status, first
from fsw_dq_tb import DQ_LIMIT, check_training, dq_boot, dq_switch, run_to_outcome
from fsw_env import STATUS, value_of
from fsw_tb import INIT_LIMIT, SWITCH_LIMIT, quick

# Cycles watched for a retraining that must not come, several times the
# length of a whole retraining in this bench
QUIET_WATCH = 3000
# Cycles from a refused pulse to its FSW_REFUSED pulse
REFUSE_WITHIN = 4


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def booted(dut, seed):
    env = await dq_boot(dut, seed=seed)
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT, "initialization")
    await env.run(4)
    return env


def dqt_busy(env):
    """STATUS.DQT_BUSY as the register block forms it."""
    return bool(env.out["dqt_busy"] or value_of(env.dut.fsw_dq_retraining))


def check_refused(env, since, what):
    pulses = env.find("irq_refused", since)
    if len(pulses) != 1 or pulses[0]["cycle"] > since + REFUSE_WITHIN:
        env.error(f"{what} not refused: FSW_REFUSED pulses {pulses} since {since}")
    check_status(env, {"REFUSED": 1})


def check_no_retraining(env, since, what):
    starts = env.find("dqt_start", since)
    stops = env.find("traffic_en", since, value=0)
    if starts or stops:
        env.error(f"{what}: trainer starts {starts[:2]}, traffic stops {stops[:2]}")


async def switch_with_watch(env, target):
    """A switch with DRIFT_EN that ends with its watch open. Every rank is
    measured until the slot write starts, and the measured bits clear ahead
    of the timing load, as the lanes clear them at it."""
    env.drift_en = 1
    env.measured = 0xF
    env.phy.script.append(quick())
    env.request(target)
    await env.step()
    start = env.cycle
    await env.run_until(lambda e: e.find("present", start), SWITCH_LIMIT, "slot write")
    env.measured = 0
    await run_to_outcome(env, f"the switch to SP{target}")
    if not env.find("irq_done", start) or env.out["run_sp"] != target:
        env.error(f"the switch to SP{target} did not end at its target")
    return start


# -----------------------------------------------------------------------------
# RETRAIN and DQT_EN
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_dq_retrain_dqt_en_clear(dut):
    """A RETRAIN pulse while DQT_EN is clear is refused with FSW_REFUSED and
    REFUSED, starts no training, stops no traffic and commits nothing."""
    env = await booted(dut, 81)
    word = env.out["status"]
    env.retrain = 1
    await env.step()
    start = env.cycle
    await env.run(QUIET_WATCH)
    pulses = env.find("irq_refused", start)
    if len(pulses) != 1 or pulses[0]["cycle"] > start + REFUSE_WITHIN:
        env.error(f"RETRAIN with DQT_EN clear not refused: FSW_REFUSED pulses {pulses}")
    if env.find("dqt_start", start) or env.find("dqt_commit", start):
        env.error("RETRAIN with DQT_EN clear trained the running set point")
    if env.find("traffic_en", start, value=0) or env.find("direct", start):
        env.error("RETRAIN with DQT_EN clear stopped traffic or sent a command")
    bit = 1 << STATUS["REFUSED"][0]
    if env.out["status"] != word | bit:
        env.error(f"status {env.out['status']:#x} after the RETRAIN, was {word:#x}")
    env.finish()


@cocotb.test()
async def test_dq_drift_limit_dqt_en_clear(dut):
    """With DRIFT_EN set and DQT_EN clear, a limit in the watch after a switch
    starts no retraining."""
    env = await booted(dut, 82)
    env.valid = 0xF
    await switch_with_watch(env, 1)
    env.limit = 0x1
    env.measured = 0xF
    await env.step()
    limit = env.cycle
    await env.run(QUIET_WATCH)
    starts = env.find("dqt_start", limit)
    if starts or env.find("traffic_en", limit, value=0):
        env.error(f"a drift limit with DQT_EN clear started a retraining, starts {starts[:2]}")
    env.finish()


@cocotb.test()
async def test_dq_retrain_dqt_en_cleared(dut):
    """DQT_EN is read when a training is decided. Clearing it during a
    retraining, or after a switch to an untrained set point was accepted,
    stops neither, and setting it after the accept does not make a switch
    train."""
    env = await booted(dut, 83)
    run = env.out["run_sp"]
    env.dqt_en = 1
    env.retrain = 1
    await env.step()
    start = env.cycle
    await env.run_until(lambda e: e.out["dqt_run"], DQ_LIMIT, "retraining run")
    env.dqt_en = 0
    await env.run_until(lambda e: e.find("dqt_commit", start) and e.out["traffic_en"],
                        DQ_LIMIT, "retraining with DQT_EN cleared")
    await env.run(8)
    check_training(env, start, run)
    if (env.valid >> run) & 1 == 0:
        env.error(f"SP{run} not VALID after its retraining")

    # Cleared in the cycle after the accept of a switch to an untrained point
    env.dqt_en = 1
    env.phy.script.append(quick())
    env.request(2)
    await env.step()
    start = env.cycle
    await env.step()
    env.dqt_en = 0
    await run_to_outcome(env, "the switch to SP2")
    ready = first(env.find("ready", start, tag=2), "tagged ready")["cycle"]
    check_training(env, ready, 2)

    # Set in the cycle after the accept: the switch does not train
    env.phy.script.append(quick())
    env.request(3)
    await env.step()
    start = env.cycle
    await env.step()
    env.dqt_en = 1
    await run_to_outcome(env, "the switch to SP3")
    if env.find("dqt_start", start) or env.find("dqt_busy", start, value=1):
        env.error("DQT_EN set after the accept made the switch to SP3 train")
    if env.out["run_sp"] != 3:
        env.error(f"SP{env.out['run_sp']} runs after the switch to SP3")
    env.finish()


@cocotb.test()
async def test_dq_init_dqt_en_cleared(dut):
    """DQT_EN cleared while initialization trains the boot set point stops
    neither the training nor its commit, and INIT_DONE follows the commit."""
    env = await dq_boot(dut, dqt_en=1, seed=88)
    start = env.cycle
    await env.run_until(lambda e: e.out["dqt_run"], INIT_LIMIT + DQ_LIMIT, "initial training")
    env.dqt_en = 0
    await env.run_until(lambda e: e.out["init_done"], INIT_LIMIT + DQ_LIMIT, "initialization")
    await env.run(8)
    boot = env.cfg["boot_sp"]
    commit = check_training(env, start, boot)
    done = first(env.find("init_done", start, value=1), "INIT_DONE")["cycle"]
    if commit is not None and done <= commit:
        env.error(f"INIT_DONE in {done}, commit in {commit}")
    if env.find("init_fail", start, value=1) or (env.valid >> boot) & 1 == 0:
        env.error(f"initialization with DQT_EN cleared failed or left SP{boot} without VALID")
    env.finish()


# -----------------------------------------------------------------------------
# Switch requests during a retraining
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_dq_switch_refused_in_retrain(dut):
    """A switch request while DQT_BUSY is high is refused, also one for the
    running set point, at the start, during the training and in the paydown
    after it, and the retraining goes on. Once DQT_BUSY is low a request is
    taken."""
    env = await booted(dut, 84)
    run = env.out["run_sp"]
    other = (run + 1) % 4
    env.dqt_en = 1
    env.retrain = 1
    await env.step()
    start = env.cycle

    # In the cycle after the RETRAIN pulse
    mark = env.cycle
    env.request(other)
    await env.step()
    await env.run(REFUSE_WITHIN + 1)
    check_refused(env, mark, "a request after the RETRAIN pulse")
    if not dqt_busy(env):
        env.error("DQT_BUSY low after an accepted RETRAIN")

    # During the training, for the running set point
    await env.run_until(lambda e: e.out["dqt_run"], DQ_LIMIT, "retraining run")
    await env.run(5)
    mark = env.cycle
    env.request(run)
    await env.step()
    await env.run(REFUSE_WITHIN + 1)
    check_refused(env, mark, "a request for the running set point during the retraining")
    if env.find("irq_done", mark):
        env.error("a request for the running set point completed during the retraining")

    # After the commit, in the paydown ahead of the timing load
    await env.run_until(lambda e: e.find("dqt_commit", start), DQ_LIMIT, "commit")
    await env.step()
    mark = env.cycle
    if not dqt_busy(env):
        env.error("DQT_BUSY low right after the commit")
    env.request(other)
    await env.step()
    await env.run(REFUSE_WITHIN + 1)
    check_refused(env, mark, "a request in the paydown after the retraining")

    await env.run_until(lambda e: e.out["traffic_en"] and not dqt_busy(e), DQ_LIMIT,
                        "end of the retraining")
    await env.run(4)
    check_training(env, start, run)
    if env.find("phy_req", start) or env.find("present", start):
        env.error("a refused request reached the PHY or the slot writer")
    check_status(env, {"BUSY": 0, "REFUSED": 1})

    # DQT_BUSY low: the request is taken
    env.valid = 0xF
    start = await dq_switch(env, other, quick())
    if not env.find("irq_done", start) or env.out["run_sp"] != other:
        env.error(f"the request after the retraining did not switch to SP{other}")
    check_status(env, {"DONE": 1, "REFUSED": 0, "LAST_TARGET": other})
    env.finish()


# -----------------------------------------------------------------------------
# Drift limits inside sequences
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_dq_drift_limit_in_sequences(dut):
    """A limit while a switch waits before step 1, and one in the paydown of a
    retraining, start no retraining: the accept of the switch or of the
    retraining ends the watch of the switch before."""
    env = await booted(dut, 85)
    env.dqt_en = 1
    env.valid = 0xF
    await switch_with_watch(env, 1)

    # The next switch waits for the measurement, and the limit comes in the wait
    env.phy.script.append(quick())
    env.request(2)
    await env.step()
    start = env.cycle
    await env.run(40)
    if env.find("present", start):
        env.error("slot write before the measurement")
    env.limit = 0x2
    env.measured = 0xF
    await env.step()
    limit = env.cycle
    await run_to_outcome(env, "the switch to SP2")
    if not env.find("irq_done", limit) or env.out["run_sp"] != 2:
        env.error("the switch with a limit in its wait did not end at SP2")
    done = first(env.find("irq_done", limit), "FSW_DONE")["cycle"]
    await env.run(QUIET_WATCH)
    check_no_retraining(env, done, "a limit in the wait of a switch")

    # A retraining accepted in the watch, and a limit in its paydown
    await switch_with_watch(env, 3)
    env.retrain = 1
    await env.step()
    start = env.cycle
    await env.run(3)
    env.limit = 0x1
    env.measured = 0xF
    await env.step()
    limit = env.cycle
    await env.run_until(lambda e: e.find("dqt_commit", start) and e.out["traffic_en"] and
                        not dqt_busy(e), DQ_LIMIT, "retraining")
    await env.run(4)
    check_training(env, start, 3)
    end = env.cycle
    await env.run(QUIET_WATCH)
    check_no_retraining(env, end, "a limit in the paydown of a retraining")
    env.finish()


@cocotb.test()
async def test_dq_drift_limit_request_same_cycle(dut):
    """A switch request that the sequencer takes in the cycle in which a
    limit in the watch would start a retraining goes first, and no
    retraining follows the switch."""
    env = await booted(dut, 86)
    env.dqt_en = 1
    env.valid = 0xF
    await switch_with_watch(env, 1)
    env.limit = 0x1
    env.measured = 0xF
    await env.step()
    limit = env.cycle
    env.phy.script.append(quick())
    env.request(2)
    await env.step()
    await run_to_outcome(env, "the switch to SP2")
    if not env.find("irq_done", limit) or env.out["run_sp"] != 2:
        env.error("the request in the cycle of the retraining did not switch to SP2")
    done = first(env.find("irq_done", limit), "FSW_DONE")["cycle"]
    early = [e for e in env.find("dqt_start", limit) if e["cycle"] < done]
    if early:
        env.error(f"the retraining ran before the switch, trainer starts {early[:2]}")
    await env.run(QUIET_WATCH)
    starts = env.find("dqt_start", done)
    if starts:
        env.error(f"retraining of SP{starts[0]['sp']} after a switch that took the cycle of "
                  "the drift limit")
    env.finish()


# -----------------------------------------------------------------------------
# DRIFT_EN
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_dq_drift_en_clear_releases_wait(dut):
    """A switch that waits before step 1 for the first measurement goes on
    once DRIFT_EN is cleared, and runs to DONE."""
    env = await booted(dut, 87)
    await switch_with_watch(env, 1)
    env.phy.script.append(quick())
    env.request(2)
    await env.step()
    start = env.cycle
    await env.run(200)
    if env.find("present", start) or not env.out["busy"]:
        env.error("the switch did not wait for the measurement")
    env.drift_en = 0
    await env.step()
    cleared = env.cycle
    await run_to_outcome(env, "the switch to SP2")
    presented = env.find("present", start)
    if not presented or presented[0]["cycle"] <= cleared:
        env.error(f"first slot write {presented[:1]} not after DRIFT_EN cleared in {cleared}")
    elif presented[0]["cycle"] > cleared + 40:
        env.error(f"first slot write in {presented[0]['cycle']}, DRIFT_EN cleared in {cleared}")
    if not env.find("irq_done", start) or env.find("irq_abort", start):
        env.error("the switch did not complete after DRIFT_EN was cleared")
    check_status(env, {"DONE": 1, "ABORTED": 0, "LAST_TARGET": 2})
    env.finish()
