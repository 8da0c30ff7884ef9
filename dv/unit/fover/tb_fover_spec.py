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


def link_states(env):
    parts = []
    for path, link in enumerate(env.links):
        split = " split" if link.split else ""
        parts.append(f"UP{path} {link.state}{split} link_up {int(link.mac_up)} "
                     f"last link {len(link.last_link) + len(link.last_rest)} held {len(link.held)}")
    return f"{', '.join(parts)}, FO_STS {status_fields(env)}, resumes {env.resumes}"


def fail_now(env, what):
    env.error(f"{what}: {link_states(env)}")
    assert False, "\n".join(env.errors[:20])


async def expect(env, condition, limit, what):
    if not await env.wait_for(condition, limit, what):
        fail_now(env, f"no {what}")


def copies_since(env, path, cycle):
    return sum(1 for when, _, kind in env.copies[path] if kind == "copy" and when >= cycle)


def tracked_on(env, path):
    return [entry for entry in env.tracker.entries.values()
            if entry["path"] == path and not entry["quarantined"] and not entry["written_off"]]


def sources_held(env):
    return env.out["fo_xb_hold"] >> 6


def check_down_status(env, dead):
    status = status_fields(env)
    if status["up"] or status["dead"] != dead:
        env.error(f"both paths down: FO_STS {status}, DEAD {dead} expected")


def check_answered(env, entries):
    for entry in entries:
        if entry["kind"] == 0:
            if not any(done is entry for done in env.reissued_entries):
                env.error(f"read {entry['tlp'].describe()} tracked on a dead path was never re-issued")
        elif sum(1 for done in env.written_off_entries if done is entry) != 1:
            env.error(f"{entry['tlp'].describe()} tracked on a dead path was not written off once")


async def both_down_up1_empty(env):
    env.standby_holds = True
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    env.links[0].ack_enabled = False
    await env.cycles(150)
    env.links[0].mac_up = False
    await env.cycles(20)
    env.links[1].mac_up = False
    await env.cycles(200)
    if env.links[1].kept() or not env.links[0].kept():
        fail_now(env, "setup: UP0 should hold TLPs and UP1 nothing")


async def returns_and_dies(env, path, copies, limit=3000):
    """The path comes back and dies once the given number of copies have committed on its new link."""
    start = env.cycle
    env.links[path].mac_up = True
    await expect(env, lambda: copies_since(env, path, start) >= copies, limit,
                 f"{copies} copies committed on the new link of UP{path}")
    env.links[path].mac_up = False
    await env.cycles(200)


async def recovers_alone(env, path, limit=4000):
    """The path sends what was held, answers the tracked requests and carries new traffic, the other
    path still down."""
    issued = len(env.issued)
    await expect(env, lambda: env.links[path].active and not env.owed and status_fields(env)["busy"] == 0
                 and not any(env.tracker.due_on(index) for index in range(2)) and not sources_held(env)
                 and len(env.issued) > issued + 20, limit, f"new traffic on UP{path} alone")
    status = status_fields(env)
    if status["up"] != 1 << path or status["dead"] or status["wait"]:
        env.error(f"UP{path} recovered alone: FO_STS {status}")
    for source in range(2, SOURCES):
        if (env.out["fo_xb_bind"] >> source & 1) != path:
            env.error(f"source {source} not bound to UP{path} once it recovered alone")


async def all_back(env):
    for link in env.links:
        link.mac_up = True
    await quiet(env, 8000)
    finish(env, None)


async def up0_returns_alone(env, tracked):
    """UP0's link returns while UP1 stays down: UP0 must carry everything
    owed, answer every tracked request, and both paths then come back."""
    env.links[0].mac_up = True
    await recovers_alone(env, 0)
    check_answered(env, tracked)
    await all_back(env)


async def both_down_after_copies(env, copies):
    """No ACKs from either host; UP0 goes down, and UP1 goes down once the
    given number of UP0's copies have committed on it."""
    env.standby_holds = True
    await env.start()
    await both_up(env)
    env.traffic_rate = 0.06
    await env.cycles(300)
    for link in env.links:
        link.ack_enabled = False
    await env.cycles(150)
    env.links[0].mac_up = False
    await expect(env, lambda: copies_since(env, 1, 0) >= copies, 2000, f"{copies} copies committed on UP1")
    env.links[1].mac_up = False


@cocotb.test()
async def spec_split_resumed_other_empty(dut):
    env = Env(dut, SEED)
    await both_down_up1_empty(env)
    await returns_and_dies(env, 0, copies=4)
    if not env.links[0].split:
        fail_now(env, "setup: UP0 should be split")
    check_down_status(env, dead=1)
    await up0_returns_alone(env, tracked_on(env, 0))


@cocotb.test()
async def spec_split_held_after_other(dut):
    env = Env(dut, SEED + 3)
    await both_down_after_copies(env, 10)
    await env.cycles(200)
    other_held = {item.number for item in env.links[1].kept()}
    await returns_and_dies(env, 0, copies=3)
    last_link = list(env.links[0].last_link) + list(env.links[0].last_rest)
    if not env.links[0].split or not env.links[1].kept() or any(
            item.number not in other_held for item in last_link):
        fail_now(env, "setup: UP0 should be split with copies of UP1's held TLPs only, UP1 still holding TLPs")
    check_down_status(env, dead=3)
    await up0_returns_alone(env, tracked_on(env, 0) + tracked_on(env, 1))


@cocotb.test()
async def spec_split_other_returns_dies(dut):
    env = Env(dut, SEED + 4)
    await both_down_up1_empty(env)
    await returns_and_dies(env, 0, copies=6)
    if not env.links[0].split:
        fail_now(env, "setup: UP0 should be split")
    await env.cycles(env.rng.randint(100, 300))
    env.links[1].ack_enabled = False
    env.links[1].mac_up = True
    await expect(env, lambda: env.links[1].active, 400, "return of UP1")
    active_at = env.cycle
    await expect(env, lambda: copies_since(env, 1, active_at) >= 1, 40,
                 "copy of UP0's last link committed on UP1 within 40 cycles of its return")
    await env.cycles(max(env.rng.randint(0, 2), 2 - (env.cycle - active_at)))
    env.links[1].mac_up = False
    env.dut._log.info(f"UP1 died {env.cycle - active_at} cycles after its return")
    await env.cycles(200)
    if not env.links[1].kept():
        fail_now(env, "setup: UP1 should hold the copies it took")
    env.dut._log.info(f"both down: {link_states(env)}")
    await up0_returns_alone(env, tracked_on(env, 0) + tracked_on(env, 1))


@cocotb.test()
async def spec_both_split(dut):
    env = Env(dut, SEED + 5)
    await both_down_after_copies(env, 12)
    await env.cycles(200)
    await returns_and_dies(env, 0, copies=3)
    if not env.links[0].split:
        fail_now(env, "setup: UP0 should be split")
    env.links[1].mac_up = True
    await expect(env, lambda: env.links[1].active, 400, "return of UP1")
    active_at = env.cycle
    await expect(env, lambda: copies_since(env, 1, active_at) >= 1, 200, "copy of UP0's last link on UP1")
    env.links[1].mac_up = False
    await env.cycles(200)
    if not (env.links[0].split and env.links[1].split):
        fail_now(env, "setup: both paths should be split")
    check_down_status(env, dead=3)
    await up0_returns_alone(env, tracked_on(env, 0) + tracked_on(env, 1))


@cocotb.test()
async def spec_split_resumed_dies_in_last_link(dut):
    env = Env(dut, SEED + 6)
    await both_down_up1_empty(env)
    await returns_and_dies(env, 0, copies=12)
    if not env.links[0].split:
        fail_now(env, "setup: UP0 should be split")
    await returns_and_dies(env, 0, copies=3)
    if env.links[0].free_range != "rest":
        fail_now(env, "setup: UP0 should die during the read of its last link's range")
    check_down_status(env, dead=1)
    await up0_returns_alone(env, tracked_on(env, 0))
