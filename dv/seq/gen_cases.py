#!/usr/bin/env python3
"""Writes the sequencer test cases into build/cases/seq: inputs and expected outputs of every clock."""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import seq_model as sm  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "cases", "seq")
LANES = 16

IN_FIELDS = [("auto", 1), ("valid", 1), ("los", 1), ("stall", 1), ("power0", 20), ("power1", 20),
             ("power2", 20), ("power3", 20), ("thresh", 16), ("clip_xi", 9), ("clip_xq", 9), ("clip_yi", 9),
             ("clip_yq", 9), ("freeze", 8), ("bin_valid", 1), ("bin_half", 1), ("tr_err", 16), ("slip_x", 9),
             ("slip_y", 9), ("cma_restart", 1), ("snr_low", 1), ("log2_avg", 4), ("format", 2),
             ("format_done", 1), ("to_signal", 16), ("to_scan", 16), ("to_timing", 16), ("to_cma", 16),
             ("to_freq", 16), ("to_radius", 16), ("to_dd", 16), ("slip_max", 16), ("tr_err_max", 16),
             ("host_start", 1), ("scan_done", 1), ("scan_est", 16), ("bank_done", 1)]
OUT_FIELDS = [("scan_start", 1), ("scan_abort", 1), ("scan_host_done", 1), ("bank_req", 1), ("llr_en", 1),
              ("tr_en", 1), ("foe_en", 1), ("cpr_en", 1), ("mimo_mode", 2), ("mimo_init", 1), ("seq_est", 16),
              ("state", 4), ("locked", 1), ("reacq", 1), ("lock_lost", 1), ("ev_locked", 1)]

DEFAULTS = dict(auto=1, los=0, stall=0, power0=2000, power1=1500, power2=0, power3=0, thresh=256, freeze=4,
                tr_err_max=0x2000, log2_avg=4, format=0, to_signal=512, to_scan=9000, to_timing=6000,
                to_cma=10000, to_freq=2000, to_radius=5000, to_dd=5000, slip_max=16)


def pack(fields, values):
    word, shift = 0, 0
    for name, width in fields:
        word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << shift
        shift += width
    return word


class Driver:
    """Runs the reference clock by clock; settings and one-clock events come from the scenario."""

    def __init__(self, seed, gap=20):
        self.model = sm.Sequencer(LANES)
        self.rng = random.Random(seed)
        self.gap = gap
        self.settings = dict(DEFAULTS)
        self.lines = []
        self.clock = 0
        self.half = 0
        self.scan_due = None
        self.bank_due = None
        self.scan_delay = 300
        self.bank_delay = 40
        self.error_mode = "small"
        self.events = {}
        self.seen = {name: 0 for name, _ in OUT_FIELDS}

    def event(self, **values):
        """Values for the next clock only."""
        self.events.update(values)

    def tick(self):
        inp = {name: 0 for name, _ in IN_FIELDS}
        inp.update(self.settings)
        inp["valid"] = int(self.rng.randrange(100) >= self.gap)
        inp["bin_valid"] = inp["valid"]
        inp["bin_half"] = self.half if inp["valid"] else 0
        if inp["valid"]:
            self.half ^= 1
        limit = inp["tr_err_max"]
        if self.error_mode == "small":
            error = self.rng.randrange(-(limit // 2), limit // 2 + 1)
        elif self.error_mode == "large":
            error = self.rng.choice([-1, 1]) * self.rng.randrange(limit + 1, 0x7FFF)
        elif self.error_mode == "high":
            error = self.rng.choice([-1, 1]) * self.rng.randrange(0x4000, limit + 1)
        else:
            error = self.rng.randrange(-0x7FFF, 0x8000)
        inp["tr_err"] = error & 0xFFFF
        inp.update(self.events)
        self.events = {}

        # scan and bank answers follow the reference's requests
        if self.scan_due is not None and self.clock == self.scan_due:
            inp["scan_done"] = 1
            inp["scan_est"] = self.rng.randrange(-8400, 8401) & 0xFFFF
            self.scan_due = None
        if self.bank_due is not None and self.clock == self.bank_due:
            inp["bank_done"] = 1
            self.bank_due = None

        out = self.model.run_clock(inp)
        if out["scan_start"] and inp["auto"]:
            self.scan_due = self.clock + self.scan_delay
        if out["scan_abort"]:
            self.scan_due = None
        if out["bank_req"] and self.bank_due is None and not inp.get("bank_done"):
            self.bank_due = self.clock + self.bank_delay
        if not out["bank_req"]:
            self.bank_due = None
        for name in self.seen:
            self.seen[name] += out[name] if name not in ("seq_est", "state", "mimo_mode") else 0
        self.lines.append(f"{pack(IN_FIELDS, inp):x} {pack(OUT_FIELDS, out):x}")
        self.clock += 1
        return out

    def run(self, clocks):
        for _ in range(clocks):
            self.tick()

    def run_until(self, state, limit=60000):
        for _ in range(limit):
            if self.model.state == state:
                return
            self.tick()
        raise RuntimeError(f"state {sm.NAMES[state]} not reached by clock {self.clock}")

    def write(self, name):
        with open(os.path.join(CASES, f"{name}.txt"), "w") as handle:
            handle.write(f"{len(self.lines)}\n")
            handle.write("\n".join(self.lines) + "\n")


def case_walk():
    drv = Driver(1)
    drv.settings["auto"] = 0
    drv.run(20)
    drv.event(host_start=1)
    drv.run(50)
    drv.event(scan_done=1, scan_est=1234)
    drv.run(20)
    drv.settings["auto"] = 1
    drv.run_until(sm.CMA)
    drv.run(1500)
    drv.event(cma_restart=1)
    drv.run_until(sm.DD)
    drv.run(700)
    drv.event(slip_x=1)
    drv.run(600)
    drv.event(snr_low=1)
    drv.run_until(sm.LOCKED)
    drv.run(3000)
    drv.settings["auto"] = 0
    drv.run(100)
    drv.settings["auto"] = 1
    drv.settings["format"] = 1
    drv.settings["log2_avg"] = 2
    drv.run_until(sm.RADIUS)
    drv.run_until(sm.LOCKED)
    drv.run(500)
    drv.settings["format"] = 2
    drv.settings["to_scan"] = 0
    drv.scan_delay = 12000
    drv.settings["auto"] = 0
    drv.run(10)
    drv.settings["auto"] = 1
    drv.run_until(sm.LOCKED, limit=90000)
    drv.run(200)
    return drv


def case_timeouts():
    drv = Driver(2)
    drv.scan_delay = 200
    order = [("to_signal", sm.SIGNAL), ("to_scan", sm.SCAN), ("to_timing", sm.TIMING), ("to_cma", sm.CMA),
             ("to_freq", sm.FREQ), ("to_radius", sm.RADIUS), ("to_dd", sm.DD)]
    drv.settings["format"] = 1
    for key, state in order:
        drv.run_until(sm.SIGNAL)
        if key == "to_signal":
            drv.settings.update(power0=10, power1=10)
        drv.run_until(state)
        drv.settings[key] = {"to_signal": 300, "to_scan": 150, "to_timing": 200, "to_cma": 1000,
                             "to_freq": 100, "to_radius": 700, "to_dd": 600}[key]
        if key == "to_scan":
            drv.scan_due = None
        if key == "to_timing":
            drv.error_mode = "large"
        if key == "to_cma":
            drv.settings["to_cma"] = 5000
            for _ in range(6):
                drv.run(800)
                drv.event(cma_restart=1)
        before = drv.seen["reacq"]
        for _ in range(20000):
            if drv.seen["reacq"] != before:
                break
            drv.tick()
        assert drv.seen["reacq"] == before + 1 and drv.model.state == sm.SIGNAL, key
        drv.settings.update(power0=2000, power1=1500)
        drv.settings.update({k: DEFAULTS[k] for k, _ in order})
        drv.error_mode = "small"
        drv.scan_delay = 200
    # a zero time-out never fires
    drv.settings["to_timing"] = 0
    drv.error_mode = "large"
    drv.run_until(sm.TIMING)
    drv.run(8000)
    assert drv.model.state == sm.TIMING
    drv.error_mode = "small"
    drv.run_until(sm.CMA)
    drv.run(100)
    return drv


def to_locked(drv):
    drv.run_until(sm.LOCKED, limit=90000)
    drv.run(300)


def case_loss():
    drv = Driver(3)
    drv.scan_delay = 100
    causes = []

    def clip_burst(count):
        for _ in range(count):
            while True:
                drv.event(clip_xi=3, clip_xq=2, clip_yi=0, clip_yq=0)
                out_valid = drv.model.valid_history[-1]
                drv.tick()
                if out_valid:
                    break
        drv.event(clip_xi=1)

    to_locked(drv)
    # near misses first: 15 heavy words, slips up to the limit, 15 bad timing blocks
    clip_burst(15)
    drv.run(200)
    drv.event(slip_x=10, slip_y=6)
    drv.run(200)
    assert drv.model.state == sm.LOCKED
    causes.append("near misses")
    to_locked(drv)
    drv.event(slip_x=1)
    drv.run(50)
    assert drv.model.state != sm.LOCKED
    to_locked(drv)
    for cause in ("los", "stall", "snr_low", "clip", "slip", "timing"):
        if cause in ("los", "stall", "snr_low"):
            drv.settings[cause] = 1
            drv.run(30)
            drv.settings[cause] = 0
        elif cause == "clip":
            clip_burst(16)
        elif cause == "slip":
            drv.event(slip_x=9, slip_y=8)
        else:
            drv.error_mode = "large"
            drv.run(60)
            drv.error_mode = "small"
        drv.run(40)
        assert drv.model.state != sm.LOCKED, cause
        to_locked(drv)
    return drv


def case_format():
    drv = Driver(4)
    drv.scan_delay = 120
    drv.settings["format"] = 1
    drv.run_until(sm.DD)
    drv.run(100)
    drv.event(format_done=1)
    drv.run(5)
    assert drv.model.state == sm.CMA
    drv.run_until(sm.LOCKED)
    drv.run(200)
    drv.settings["format"] = 0
    drv.event(format_done=1)
    drv.run(5)
    assert drv.model.state == sm.CMA
    to_locked(drv)
    # a format commit completing before CMA changes nothing
    drv.settings["auto"] = 0
    drv.run(5)
    drv.settings["auto"] = 1
    drv.run_until(sm.TIMING)
    drv.event(format_done=1)
    drv.run(3)
    assert drv.model.state == sm.TIMING
    drv.run(100)
    return drv


def case_abort():
    drv = Driver(5)
    drv.scan_delay = 500
    drv.run_until(sm.SCAN)
    drv.run(100)
    drv.settings["los"] = 1
    drv.run(20)
    drv.settings["los"] = 0
    drv.run_until(sm.SCAN)
    drv.run(50)
    drv.settings["auto"] = 0
    drv.run(20)
    drv.settings["auto"] = 1
    drv.run_until(sm.SCAN)
    drv.settings["stall"] = 1
    drv.run(10)
    drv.settings["stall"] = 0
    drv.run_until(sm.TIMING)
    drv.run(50)
    assert drv.seen["scan_abort"] == 3
    return drv


def case_tr_range():
    # with SEQ_TR_ERR_MAX above 2^14, errors of 2^14 and more in either sign keep the lock
    drv = Driver(6)
    drv.scan_delay = 100
    drv.settings["tr_err_max"] = 0x6000
    to_locked(drv)
    drv.error_mode = "high"
    drv.run(4000)
    assert drv.model.state == sm.LOCKED
    drv.error_mode = "large"
    drv.run(100)
    assert drv.model.state != sm.LOCKED
    drv.error_mode = "small"
    to_locked(drv)
    return drv


def case_lanes():
    # each lane alone at ING_LOS.THRESH is a signal, and one below it is none
    drv = Driver(7)
    drv.scan_delay = 100
    drv.settings.update(power0=0, power1=0, power2=0, power3=0)
    thresh = drv.settings["thresh"]
    for lane in range(4):
        drv.settings["auto"] = 0
        drv.run(5)
        drv.settings["auto"] = 1
        drv.settings[f"power{lane}"] = thresh - 1
        drv.run(400)
        assert drv.model.state == sm.SIGNAL, lane
        drv.settings[f"power{lane}"] = thresh
        drv.run_until(sm.SCAN, limit=400)
        drv.run(20)
        drv.settings[f"power{lane}"] = 0
    drv.settings.update(power0=2000, power1=1500)
    to_locked(drv)
    return drv


def case_edges():
    drv = Driver(8)
    drv.scan_delay = 150

    # a START write in the clock in which CTRL.AUTO is set starts nothing
    drv.settings["auto"] = 0
    drv.run(10)
    drv.settings["auto"] = 1
    drv.event(host_start=1)
    drv.tick()
    drv.run(3)
    assert drv.seen["scan_start"] == 0

    # scan_done in the clock of leaving CD_SCAN loads SCAN_EST and raises no bank request or abort
    aborts = drv.seen["scan_abort"]
    for cause in ("los", "auto"):
        drv.run_until(sm.SCAN)
        while drv.clock != drv.scan_due:
            drv.tick()
        if cause == "los":
            drv.event(los=1)
        else:
            drv.settings["auto"] = 0
        drv.tick()
        drv.settings["auto"] = 1
        # the sampled inputs are decided in the next clock
        drv.tick()
        assert drv.model.state != sm.SCAN and drv.model.bank_req == 0, cause
        drv.run(5)
    assert drv.seen["scan_abort"] == aborts

    # a time-out written below the running count ends the state at once
    drv.error_mode = "large"
    drv.run_until(sm.TIMING)
    drv.run(400)
    reacq = drv.seen["reacq"]
    drv.settings["to_timing"] = 100
    drv.run(3)
    assert drv.model.state == sm.SIGNAL and drv.seen["reacq"] == reacq + 1

    # the word count holds at 65,535, where the largest time-out still fires
    drv.settings["to_timing"] = 0
    drv.run_until(sm.TIMING)
    while drv.model.words != 0xFFFF:
        drv.tick()
    drv.run(200)
    assert drv.model.state == sm.TIMING
    drv.settings["to_timing"] = 0xFFFF
    drv.run(2)
    assert drv.model.state == sm.SIGNAL
    drv.settings["to_timing"] = DEFAULTS["to_timing"]
    drv.error_mode = "small"
    to_locked(drv)
    return drv


def main():
    os.makedirs(CASES, exist_ok=True)
    for name, build in (("walk", case_walk), ("timeouts", case_timeouts), ("loss", case_loss),
                        ("format", case_format), ("abort", case_abort), ("tr_range", case_tr_range),
                        ("lanes", case_lanes), ("edges", case_edges)):
        build().write(name)


if __name__ == "__main__":
    main()
