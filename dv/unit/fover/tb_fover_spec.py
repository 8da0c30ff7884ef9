import cocotb

from spec_env import FAILOVER_BOUND, MGMT, SOURCES, Env

SEED = int(cocotb.RANDOM_SEED)


def status_fields(env):
    status = env.out["fo_cfg_status"]
    return {"busy": status & 1, "wait": status >> 1 & 1, "up": status >> 2 & 3, "dead": status >> 4 & 3,
            "unanswered": status >> 6 & 3, "drain_waits": status >> 8 & 0xFF, "count": status >> 16}


def configured_path(env, source):
    if not env.mode_aa:
        return env.active_path
    if source == MGMT:
        return env.mgmt_path
    return env.affinity >> (source - 2) & 1


async def both_up(env, limit=400):
    await env.wait_for(lambda: all(link.active for link in env.links) and status_fields(env)["up"] == 3,
                       limit, "both paths in DL_Active")


async def runs_done(env, count, limit):
    await env.wait_for(lambda: env.done_pulses >= count, limit, f"{count} failover runs done")


async def quiet(env, limit=6000):
    """Stop the traffic and wait until every queue, answer and run has finished."""
    env.traffic_rate = 0
    for link in env.links:
        link.ack_enabled = True
    await env.wait_for(lambda: env.queued() == 0 and not env.host_answers and not env.ca_due
                       and not any(egress.inflight for egress in env.egresses)
                       and all(link.active for link in env.links)
                       and not any(link.unacked for link in env.links)
                       and status_fields(env)["busy"] == 0 and not env.out["fo_xb_hold"]
                       and not env.out["fo_cfg_move_busy"], limit, "quiescence")
    await env.cycles(20)


def check_bindings(env, moved=()):
    for source in range(2, SOURCES):
        path = env.out["fo_xb_bind"] >> source & 1
        if source in dict(moved):
            if path != dict(moved)[source]:
                env.error(f"moved source {source} bound to UP{path}")
        elif path != configured_path(env, source):
            env.error(f"source {source} bound to UP{path}, configured UP{configured_path(env, source)}")


def finish(env, runs, quiescent=True, replayed=None, moved=()):
    status = status_fields(env)
    if quiescent:
        check_bindings(env, moved)
        if status["busy"] or status["wait"] or status["dead"] or env.out["fo_xb_hold"]:
            env.error(f"engine not idle at the end: {status}, holds {env.out['fo_xb_hold']:x}")
    if runs is None:
        runs = env.done_pulses
    if env.done_pulses != runs:
        env.error(f"{env.done_pulses} failover-done pulses, {runs} runs expected")
    if status["count"] != runs:
        env.error(f"FO_STS COUNT {status['count']}, {runs} runs expected")
    if quiescent and env.owed:
        oldest = env.owed[0]
        env.error(f"{len(env.owed)} held TLPs never sent, the oldest {oldest.tlp.describe()} "
                  f"(TLP {oldest.number} of source {oldest.source})")
    for latency in env.first_replay:
        if latency > FAILOVER_BOUND:
            env.error(f"first replayed TLP {latency} cycles after DL-down, bound {FAILOVER_BOUND}")
    model = env.run_model(quiescent)
    env.dut._log.info(f"model counts {dict(model.counts)}")
    env.dut._log.info(f"first replay latencies {env.first_replay}, re-issues {len(env.reissues)}, "
                      f"write-offs {len(env.write_offs)}, copies in owed order {env.owed_checked}, runs {env.run_log}")
    for text in model.violations[:20]:
        env.error(f"model: {text}")
    if replayed is not None and model.counts["replayed"] < replayed:
        env.error(f"model counted {model.counts['replayed']} replayed TLPs, at least {replayed} expected")
    assert not env.errors, "\n".join(env.errors[:20])
    return model


def unacked_owed(env, path):
    return sum(1 for _, item, _ in env.links[path].unacked if item.cls != 1)


async def standby_failover(dut, seed, dead=0, mix=None):
    env = Env(dut, seed, active=dead)
    if mix:
        env.traffic_mix = mix
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    env.links[dead].ack_enabled = False
    await env.cycles(env.rng.randint(60, 160))
    owed = unacked_owed(env, dead)
    env.links[dead].mac_up = False
    await runs_done(env, 1, 4000)
    await env.cycles(200)
    env.links[dead].mac_up = True
    await env.cycles(400)
    await quiet(env)
    finish(env, 1, replayed=owed)


@cocotb.test()
async def spec_standby_failover(dut):
    await standby_failover(dut, SEED)


@cocotb.test()
async def spec_standby_failover_up1(dut):
    await standby_failover(dut, SEED + 1, dead=1, mix=(0.4, 0.4, 0.15, 0.05))


@cocotb.test()
async def spec_active_active(dut):
    env = Env(dut, SEED, mode_aa=1, affinity=0x5A, mgmt_path=1)
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    env.links[1].ack_enabled = False
    await env.cycles(120)
    owed = unacked_owed(env, 1)
    env.links[1].mac_up = False
    await runs_done(env, 1, 4000)
    for source in range(2, SOURCES):
        if env.out["fo_xb_bind"] >> source & 1:
            env.error(f"source {source} still bound to dead UP1 after the run")
    await env.cycles(200)
    env.links[1].mac_up = True
    await env.cycles(300)
    await quiet(env)
    finish(env, 1, replayed=owed)


async def survivor_dies(dut, seed, first_back):
    env = Env(dut, seed)
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    for link in env.links:
        link.ack_enabled = False
    await env.cycles(150)
    env.links[0].mac_up = False
    await env.wait_for(lambda: len(env.copies[1]) >= 6, 2000, "copies committed on UP1")
    env.links[1].mac_up = False
    await env.cycles(300)
    status = status_fields(env)
    if status["dead"] != 3 or status["up"] != 0:
        env.error(f"both paths down: FO_STS {status}")
    env.links[first_back].mac_up = True
    await env.cycles(env.rng.randint(0, 300))
    env.links[1 - first_back].mac_up = True
    await env.cycles(1500)
    await quiet(env, 8000)
    finish(env, None)


@cocotb.test()
async def spec_survivor_dies_destination_returns(dut):
    await survivor_dies(dut, SEED, first_back=1)


@cocotb.test()
async def spec_survivor_dies_source_returns(dut):
    await survivor_dies(dut, SEED + 2, first_back=0)


@cocotb.test()
async def spec_return_dies_again(dut):
    env = Env(dut, SEED)
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    for round_index in range(2):
        await env.cycles(300)
        env.links[0].ack_enabled = False
        await env.cycles(100)
        env.links[0].mac_up = False
        await runs_done(env, round_index + 1, 4000)
        await env.cycles(100)
        env.links[0].mac_up = True
        await env.wait_for(lambda: all(not env.out["fo_xb_bind"] >> source & 1 for source in range(2, SOURCES)),
                           3000, "failback to UP0")
    await quiet(env)
    finish(env, 2)


@cocotb.test()
async def spec_resumed_dies_in_own_run(dut):
    env = Env(dut, SEED)
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    env.links[0].ack_enabled = False
    await env.cycles(150)
    env.links[1].mac_up = False
    env.links[0].mac_up = False
    await env.cycles(200)
    env.links[0].mac_up = True
    await env.wait_for(lambda: len(env.copies[0]) >= 4, 3000, "own-run copies on UP0")
    env.links[0].mac_up = False
    await env.cycles(200)
    if not env.links[0].split:
        env.dut._log.info("UP0 died after its own transfer ended")
    env.links[1].mac_up = True
    await env.cycles(1500)
    env.links[0].mac_up = True
    await quiet(env, 8000)
    finish(env, None)


@cocotb.test()
async def spec_backpressure(dut):
    env = Env(dut, SEED)
    for link in env.links:
        link.read_gaps = 0.3
    for egress in env.egresses:
        egress.ready_gaps = 0.3
        egress.fo_stall = 0.3
        egress.issue_rate = 0.3
        egress.np_credits = 2
    env.tracker.walk_gaps = 0.3
    env.wo_ready_rate = 0.4
    env.traffic_mix = (0.4, 0.4, 0.15, 0.05)
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.05
    await env.cycles(400)
    env.links[0].ack_enabled = False
    await env.cycles(150)
    owed = unacked_owed(env, 0)
    env.links[0].mac_up = False
    await runs_done(env, 1, 8000)
    env.links[0].mac_up = True
    await quiet(env, 8000)
    finish(env, 1, replayed=owed)


async def random_episodes(dut, seed):
    env = Env(dut, seed)
    rng = env.rng
    env.mode_aa = rng.randint(0, 1)
    env.affinity = rng.randrange(256)
    env.mgmt_path = rng.randint(0, 1)
    env.active_path = rng.randint(0, 1)
    env._setup_trace()
    env.redirect_rate = 0.3
    env.traffic_mix = (rng.uniform(0.3, 0.7), rng.uniform(0.1, 0.4), rng.uniform(0, 0.2), rng.uniform(0, 0.1))
    for egress in env.egresses:
        egress.ready_gaps = rng.choice((0, 0.2))
        egress.fo_stall = rng.choice((0, 0.3))
    await env.start()
    await both_up(env)
    for _ in range(3):
        env.traffic_rate = rng.uniform(0.02, 0.08)
        await env.cycles(rng.randint(100, 400))
        dead = rng.randint(0, 1)
        env.links[dead].ack_enabled = rng.random() < 0.5
        await env.cycles(rng.randint(0, 150))
        env.links[dead].mac_up = False
        if rng.random() < 0.3:
            await env.cycles(rng.randint(0, 200))
            env.links[1 - dead].mac_up = False
            await env.cycles(rng.randint(50, 300))
            env.links[rng.randint(0, 1)].mac_up = True
        await env.cycles(rng.randint(0, 800))
        for link in env.links:
            link.mac_up = True
        await quiet(env, 8000)
    finish(env, None)


@cocotb.test()
async def spec_random_seed1(dut):
    await random_episodes(dut, 1)


@cocotb.test()
async def spec_random_seed2(dut):
    await random_episodes(dut, 2)


@cocotb.test()
async def spec_random_seed3(dut):
    await random_episodes(dut, 3)


@cocotb.test()
async def spec_random_seed4(dut):
    await random_episodes(dut, 4)


@cocotb.test()
async def spec_reset_mid_failover(dut):
    env = Env(dut, SEED)
    await env.start()
    for phase in ("rd_start", "walk"):
        await both_up(env)
        env.traffic_rate = 0.06
        await env.cycles(300)
        env.links[0].ack_enabled = False
        await env.cycles(100)
        env.links[0].mac_up = False
        await env.wait_for(lambda: any(entry[1] == phase for entry in env.run_log[-3:]), 3000, f"the {phase}")
        await env.cycles(env.rng.randint(1, 12))
        env.move = (4, 1)
        env.reset_request = 3
        resets = len(env.resets)
        await env.wait_for(lambda: len(env.resets) > resets and env.cycle > env.resets[-1], 20, "the reset")
        out = env.out
        status = status_fields(env)
        if out["fo_egr_valid"] or out["fo_ort_walk_en"] or out["fo_cont_wo_valid"] or out["fo_dll_rd_start"]:
            env.error(f"transfer outputs active in the first cycle after reset: {out}")
        if status["count"] or status["busy"] or status["drain_waits"] or status["unanswered"]:
            env.error(f"FO_STS {status} in the first cycle after reset")
        await env.cycles(3)
        if not env.reject_pulses:
            env.error("move command in the first cycle after reset, with no path up, was not rejected")
        env.reject_pulses = 0
        env.done_pulses = 0
        env.links[0].mac_up = True
        env.links[0].ack_enabled = True
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    env.links[0].ack_enabled = False
    await env.cycles(100)
    owed = unacked_owed(env, 0)
    env.links[0].mac_up = False
    await runs_done(env, 1, 4000)
    env.links[0].mac_up = True
    await quiet(env)
    finish(env, 1, replayed=owed)


@cocotb.test()
async def spec_directed_failover(dut):
    env = Env(dut, SEED, auto=0)
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    env.links[0].ack_enabled = False
    await env.cycles(100)
    env.links[0].mac_up = False
    await env.wait_for(lambda: env.wait_pulses == 1, 2000, "the PROCEED wait")
    await env.cycles(100)
    if not status_fields(env)["wait"]:
        env.error("FO_STS WAIT clear while the run waits for PROCEED")
    if any(entry[1] == "rd_start" for entry in env.run_log):
        env.error("transfer started before PROCEED")
    env.proceed = 1
    await runs_done(env, 1, 4000)
    if status_fields(env)["wait"]:
        env.error("FO_STS WAIT still set after PROCEED")
    env.links[0].mac_up = True
    await quiet(env)
    finish(env, 1)


@cocotb.test()
async def spec_directed_move(dut):
    env = Env(dut, SEED)
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(200)
    for source, path in ((0, 1), (12, 1)):
        env.move = (source, path)
        await env.cycles(4)
    if env.reject_pulses != 2:
        env.error(f"{env.reject_pulses} rejects for moves of sources 0 and 12")
    env.move = (4, 1)
    env.trace({"ev": "bind", "source": "DS2", "path": 1})
    await env.wait_for(lambda: env.move_done_pulses == 1, 3000, "the move of source 4")
    await env.cycles(2)
    if not env.out["fo_xb_bind"] >> 4 & 1:
        env.error("source 4 not bound to UP1 after its move")
    env.links[1].mac_up = False
    await env.cycles(40)
    env.reject_pulses = 0
    env.move = (5, 1)
    await env.cycles(4)
    if env.reject_pulses != 1:
        env.error("move to a path not in DL_Active was not rejected")
    await runs_done(env, 1, 4000)
    env.links[1].mac_up = True
    await env.cycles(500)
    await quiet(env)
    finish(env, 1, moved=((4, 1),))


@cocotb.test()
async def spec_stuck_ingress(dut):
    env = Env(dut, SEED)
    env.links[0].ing_stuck = True
    env.discard_cycles = 6
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    env.links[0].ack_enabled = False
    await env.cycles(100)
    env.links[0].mac_up = False
    await runs_done(env, 1, 4000)
    status = status_fields(env)
    if status["drain_waits"] != 1:
        env.error(f"FO_STS DRAIN_WAITS {status['drain_waits']} after one run that gave up on the ingress")
    if not env.out["fo_ing_discard"] & 1:
        env.error("fo_ing_discard of the dead UP0 low while it is down")
    env.links[0].ing_stuck = False
    env.links[0].mac_up = True
    await both_up(env)
    await env.cycles(10)
    if env.out["fo_ing_discard"] & 1:
        env.error("fo_ing_discard of UP0 still high once it is up again")
    await quiet(env)
    finish(env, 1)
