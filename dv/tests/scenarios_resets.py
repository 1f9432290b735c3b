import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
import ovf_model as om  # noqa: E402
import scenarios as sc  # noqa: E402
import scenarios_late as sl  # noqa: E402
import scenarios_multi as sm  # noqa: E402
from scenarios import World, client_reg  # noqa: E402
from scenarios_buffers import SkipTrials  # noqa: E402
from scenarios_multi import Flooder, MultiScene  # noqa: E402

# Cycles from the end of a push to the reset, swept over the frame phases
SOFT_DELAYS = (0, 6, 12, 18, 24, 30, 36, 42, 48, 56, 64, 80, 100, 130, 170, 220, 280, 360,
               460, 580, 720, 900) + tuple(range(1000, 3400, 40))
HARD_DELAYS = (2, 10, 20, 30, 40, 55, 70, 90, 120, 160, 220, 300, 400, 520, 680, 880, 1100,
               1400, 1750, 2150) + tuple(range(2600, 8000, 450))
SLOW_DELAYS = (56, 80, 130, 220, 360, 580, 900) + tuple(range(1300, 3400, 300))
SLOW_LATENCY = (120, 160)
BASE_LATENCY = (20, 30)

# Write responses this slow stretch DRAIN to hundreds of cycles, and the
# clutter of the reset frame gives it a BIRTH step per detection.
LATE_LATENCY = (400, 450)
LATE_CLUTTER = 6
LATE_SOFT_DELAYS = tuple(range(2600, 6200, 200))
LATE_HARD_DELAYS = tuple(range(1500, 7000, 350))


class ResetScene(SkipTrials, MultiScene):
    pass


def small_world(c, targets=3):
    w = World(ego_speed=3.0, ego_yaw_rate=0.02)
    for j in range(targets):
        w.add_target(20 + 18 * j + 3 * c, -0.4 + 0.35 * j + 0.05 * c, speed=1 + j, course=j + c)
    return w


def next_frame(s, c, world, clutter=1):
    return sc.run_world(s, c, world, 1, clutter=clutter)[0]


# SOFT RESET SWEEP
def soft_sweep(name="reset_soft_sweep", seed=361):
    """Each step resets one client a set time after a push, while the next
    client runs a frame beside it. The frame pushed at once after the reset
    is retried until the reset ends, and is checked against the model."""
    s = ResetScene(name, seed, latency=BASE_LATENCY, stall=0)
    worlds = [small_world(c) for c in range(s.cfg.clients)]
    for c in range(s.cfg.clients):
        s.setup_client(c)
        next_frame(s, c, worlds[c])
    s.settle()

    s.comment("soft reset of idle clients")
    for c in range(s.cfg.clients):
        s.soft_reset(c)
        next_frame(s, c, worlds[c])
    s.settle()

    for latency, delays in ((BASE_LATENCY, SOFT_DELAYS), (SLOW_LATENCY, SLOW_DELAYS)):
        s.cmds.append(f"axi_latency {latency[0]} {latency[1]}")
        for k, delay in enumerate(delays):
            victim = k % s.cfg.clients
            other = (victim + 1) % s.cfg.clients
            s.comment(f"soft reset of client {victim} {delay} cycles after its push")
            next_frame(s, other, worlds[other])
            next_frame(s, victim, worlds[victim])
            s.cmds.append(f"wait {delay}")
            s.soft_reset(victim)
            next_frame(s, victim, worlds[victim])
            s.wait_client(victim)
            next_frame(s, victim, worlds[victim])
            s.settle()
    s.cmds.append(f"axi_latency {BASE_LATENCY[0]} {BASE_LATENCY[1]}")

    for k, delay in enumerate(LATE_SOFT_DELAYS):
        victim = k % s.cfg.clients
        other = (victim + 1) % s.cfg.clients
        s.comment(f"soft reset of client {victim} {delay} cycles after a slow push")
        next_frame(s, other, worlds[other])
        s.cmds.append(f"axi_latency {LATE_LATENCY[0]} {LATE_LATENCY[1]}")
        next_frame(s, victim, worlds[victim], LATE_CLUTTER)
        s.cmds.append(f"wait {delay}")
        s.soft_reset(victim)
        s.cmds.append(f"axi_latency {BASE_LATENCY[0]} {BASE_LATENCY[1]}")
        next_frame(s, victim, worlds[victim])
        s.wait_client(victim)
        next_frame(s, victim, worlds[victim])
        s.settle()

    s.comment("soft reset with a running frame and two queued")
    c = 2
    for _ in range(3):
        next_frame(s, c, worlds[c])
    s.cmds.append("wait 300")
    s.soft_reset(c)
    next_frame(s, c, worlds[c])
    s.settle()
    return s


# RST SWEEP
def hard_sweep(name="reset_hard_sweep", seed=362):
    """rst_ni with a frame of every client in flight, at a sweep of times
    after the last push. The tracks of every client are rebuilt and checked
    after each reset."""
    s = ResetScene(name, seed, latency=BASE_LATENCY, stall=0)
    worlds = [small_world(c, targets=3 + c % 2) for c in range(s.cfg.clients)]
    for k, delay in enumerate(HARD_DELAYS):
        latency = SLOW_LATENCY if k % 3 == 2 else BASE_LATENCY
        s.cmds.append(f"axi_latency {latency[0]} {latency[1]}")
        for c in range(s.cfg.clients):
            s.setup_client(c)
        for c in range(s.cfg.clients):
            next_frame(s, c, worlds[c])
        s.settle()
        # A frame that completes before the reset must stay unread, because
        # the reset clears its completion.
        s.comment(f"rst {delay} cycles after the last push")
        for c in range(s.cfg.clients):
            s.cmds.append(f"collect {c} 0")
            if k % 5 != 4 or c != k % s.cfg.clients:
                next_frame(s, c, worlds[c])
        s.cmds.append(f"wait {delay}")
        s.hard_reset(2 + k % 3)
        for c in range(s.cfg.clients):
            s.cmds.append(f"collect {c} 1")
        s.read(om.REG_ENABLE, 0)
        s.enable(1)

    for k, delay in enumerate(LATE_HARD_DELAYS):
        pair = (2 * (k % 2), 2 * (k % 2) + 1)
        s.cmds.append(f"axi_latency {BASE_LATENCY[0]} {BASE_LATENCY[1]}")
        for c in pair:
            s.setup_client(c)
            next_frame(s, c, worlds[c])
        s.settle()
        s.comment(f"rst {delay} cycles after slow pushes of clients {pair[0]} and {pair[1]}")
        s.cmds.append(f"axi_latency {LATE_LATENCY[0]} {LATE_LATENCY[1]}")
        for c in range(s.cfg.clients):
            s.cmds.append(f"collect {c} 0")
        for c in pair:
            next_frame(s, c, worlds[c], LATE_CLUTTER)
        s.cmds.append(f"wait {delay}")
        s.hard_reset(3)
        for c in range(s.cfg.clients):
            s.cmds.append(f"collect {c} 1")
        s.read(om.REG_ENABLE, 0)
        s.enable(1)

    s.cmds.append(f"axi_latency {BASE_LATENCY[0]} {BASE_LATENCY[1]}")
    for c in range(s.cfg.clients):
        s.read(client_reg(c, om.REG_FRAMES), 0)
        s.setup_client(c)
    for c in range(s.cfg.clients):
        next_frame(s, c, worlds[c])
        next_frame(s, c, worlds[c])
    s.settle()
    return s


# ERRORS ON EVERY CLIENT
RESET_PARAMS = {name: om.f32(bits) for name, bits in zip(om.PARAM_NAMES, om.PARAM_RESET)
                if name != "mnk"}


def npd_frames(s, c):
    """A track born with zero covariance, then predicted with zero process
    and measurement noise, so that its innovation covariance is zero."""
    zero = ("p0_pos", "p0_vel", "p0_acc")
    quiet = ("var_range", "var_azimuth", "var_doppler", "q")
    s.set_params(c, **{p: 0.0 for p in zero})
    r = 160.0 + 6 * c
    s.frame(c, [(r, 0.9, 0.5)], margins=False)
    s.set_params(c, **{p: 0.0 for p in quiet})
    res = s.frame(c, [(r + 0.05, 0.9, 0.5)], margins=False)
    s.set_params(c, **{p: RESET_PARAMS[p] for p in zero + quiet})
    return res


def below_rmin_frame(fl):
    s, c = fl.s, fl.c
    s.set_params(c, r_min=60.0)
    res = fl.s.frame(c, lambda rng: fl.world.scan(rng, **fl.scan), ego=fl.world.step(0.1),
                     margins=False)
    s.set_params(c, r_min=RESET_PARAMS["r_min"])
    return res


def budget_frame(fl):
    s, c = fl.s, fl.c
    tracks = len(s.model.tracks[c].tracks)
    return s.budget_frame(c, lambda rng: fl.world.scan(rng, **fl.scan), max(1, tracks // 2),
                          ego=fl.world.step(0.1))


def client_errors(name="client_errors", seed=363):
    """Every client takes every error of the error table while the other
    clients run, and a good frame after each is checked."""
    s = ResetScene(name, seed, latency=(0, 40), stall=20)
    clients = range(s.cfg.clients)
    flooders = [Flooder(s, c, 700 + c, targets=4, clutter=2) for c in clients]
    for fl in flooders:
        fl.good()
    for fl in flooders:
        fl.good()
    s.settle()
    faults = ("desc_outside", "desc_slverr", "magic", "param", "det_slverr", "bad_dets",
              "npd", "below_rmin", "out_slverr", "budget", "desc_decerr", "det_decerr",
              "out_decerr")
    for k, fault in enumerate(faults):
        for c in clients:
            fl = flooders[(c + k) % len(flooders)]
            if fault == "npd":
                npd_frames(s, fl.c)
            elif fault == "below_rmin":
                below_rmin_frame(fl)
            elif fault == "budget":
                budget_frame(fl)
            else:
                fl.fault(fault)
            fl.good()
        s.settle()
    s.comment("aborted frames")
    for fl in flooders:
        fl.good(margins=False)
        fl.good(margins=False)
        s.soft_reset(fl.c)
    for fl in flooders:
        fl.good()
    s.settle()
    return s


GROUPS = {
    "resets": {
        "reset_soft_sweep": lambda: [soft_sweep()],
        "reset_hard_sweep": lambda: [hard_sweep()],
        "client_errors": lambda: [client_errors()],
        **sl.GROUPS["resets"],
    },
    "resets-min": sl.GROUPS["resets-min"],
    "resets-mixed": sl.GROUPS["resets-mixed"],
}


def main(argv):
    import run_multi
    sm.GROUPS.update(GROUPS)
    return run_multi.main(argv)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
