"""Clock-level reference of the acquisition sequencer, written from the sequencer page."""

IDLE, SIGNAL, SCAN, TIMING, CMA, FREQ, RADIUS, DD, LOCKED = range(9)
NAMES = ["IDLE", "SIGNAL_DETECT", "CD_SCAN", "TIMING_LOCK", "CMA", "FREQ_ACQ", "RADIUS", "DD", "LOCKED"]

TIMEOUT_KEY = {SIGNAL: "to_signal", SCAN: "to_scan", TIMING: "to_timing", CMA: "to_cma", FREQ: "to_freq",
               RADIUS: "to_radius", DD: "to_dd"}

# effective fields per state: tr, mimo mode, foe, cpr, llr
FIELDS = {
    IDLE: (0, 0, 0, 0, 0), SIGNAL: (0, 0, 0, 0, 0), SCAN: (0, 0, 0, 0, 0), TIMING: (1, 0, 0, 0, 0),
    CMA: (1, 1, 0, 0, 0), FREQ: (1, 1, 1, 0, 0), RADIUS: (1, 2, 1, 1, 0), DD: (1, 3, 1, 1, 0),
    LOCKED: (1, 3, 1, 1, 1),
}

INPUTS = ["auto", "valid", "los", "stall", "power0", "power1", "power2", "power3", "thresh", "clip_xi",
          "clip_xq", "clip_yi", "clip_yq", "freeze", "bin_valid", "bin_half", "tr_err", "slip_x", "slip_y",
          "cma_restart", "snr_low", "log2_avg", "format", "format_done", "to_signal", "to_scan", "to_timing",
          "to_cma", "to_freq", "to_radius", "to_dd", "slip_max", "tr_err_max", "host_start", "scan_done",
          "scan_est", "bank_done"]
OUTPUTS = ["scan_start", "scan_abort", "scan_host_done", "bank_req", "llr_en", "tr_en", "foe_en", "cpr_en",
           "mimo_mode", "mimo_init", "seq_est", "state", "locked", "reacq", "lock_lost", "ev_locked"]


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Sequencer:
    def __init__(self, lanes):
        self.clip_delay = lanes.bit_length()  # log2(L) + 1
        self.state = IDLE
        self.words = 0
        self.dwell = 0
        self.signal = 0
        self.timing = 0
        self.timing_sum = 0
        self.clip_run = 0
        self.tr_run = 0
        self.window = 0
        self.slips = 0
        self.valid_history = [0] * self.clip_delay
        self.waiting = False
        self.host = False
        self.est = 0
        self.bank_req = 0
        self.pulses = dict(scan_start=0, host_start=0, scan_abort=0, mimo_init=0, reacq=0, lock_lost=0,
                           ev_locked=0)
        self.fields = FIELDS[IDLE]
        self.sampled = dict.fromkeys(INPUTS, 0)
        self.host_done = 0

    def outputs(self, inp):
        """Outputs in the current clock, all registered."""
        tr, mode, foe, cpr, llr = self.fields
        scan_start = int(self.pulses["scan_start"] or self.pulses["host_start"])
        return dict(scan_start=scan_start, scan_abort=self.pulses["scan_abort"],
                    scan_host_done=self.host_done, bank_req=self.bank_req, llr_en=llr,
                    tr_en=tr, foe_en=foe, cpr_en=cpr, mimo_mode=mode, mimo_init=self.pulses["mimo_init"],
                    seq_est=self.est & 0xFFFF, state=self.state, locked=int(self.state == LOCKED),
                    reacq=self.pulses["reacq"], lock_lost=self.pulses["lock_lost"],
                    ev_locked=self.pulses["ev_locked"])

    def decide(self, inp):
        """Next state and the kind of transition in this clock."""
        state = self.state
        signal_loss = inp["los"] or inp["stall"]
        lock_loss = (signal_loss or self.clip_run >= 16 or self.slips > inp["slip_max"] or self.tr_run >= 16
                     or inp["snr_low"])
        timeout = inp[TIMEOUT_KEY[state]] if state in TIMEOUT_KEY else 0
        if not inp["auto"]:
            return IDLE, state != IDLE, False, False
        if state == IDLE:
            return SIGNAL, True, False, False
        if state == LOCKED and lock_loss:
            return SIGNAL, True, True, True
        if SCAN <= state <= DD and signal_loss:
            return SIGNAL, True, False, False
        if CMA <= state <= LOCKED and inp["format_done"]:
            return CMA, True, False, False
        if timeout and self.words >= timeout:
            return SIGNAL, True, True, False
        nxt = state
        if state == SIGNAL and self.signal >= 128:
            nxt = SCAN
        elif state == SCAN and inp["bank_done"]:
            nxt = TIMING
        elif state == TIMING and self.timing == 64 and self.timing_sum <= 32 * inp["tr_err_max"]:
            nxt = CMA
        elif state == CMA and self.dwell == 4096:
            nxt = FREQ
        elif state == FREQ and self.dwell == 1 << (inp["log2_avg"] + 4):
            nxt = RADIUS if inp["format"] in (1, 2) else DD
        elif state == RADIUS and self.dwell == 2048:
            nxt = DD
        elif state == DD and self.dwell == 2048:
            nxt = LOCKED
        return nxt, nxt != state, False, False

    def step(self, inp):
        out = self.outputs(inp)
        nxt, enter, reacq, lost = self.decide(inp)

        # counts of the current state
        if enter:
            self.words = self.dwell = self.signal = self.timing = self.timing_sum = 0
            self.clip_run = self.tr_run = self.window = self.slips = 0
        else:
            if inp["valid"]:
                self.words = min(self.words + 1, 0xFFFF)
            if (self.state == CMA and inp["cma_restart"]) or (
                    self.state == DD and (inp["slip_x"] or inp["slip_y"] or inp["snr_low"])):
                self.dwell = 0
            elif inp["valid"]:
                self.dwell = min(self.dwell + 1, 0xFFFFF)
            present = (not inp["los"] and not inp["stall"]
                       and any(inp[f"power{lane}"] >= inp["thresh"] for lane in range(4)))
            if not present:
                self.signal = 0
            elif inp["valid"]:
                self.signal = min(self.signal + 1, 128)
            if inp["bin_valid"] and inp["bin_half"]:
                error = abs(signed16(inp["tr_err"]))
                if self.timing == 64:
                    self.timing, self.timing_sum = 1, error
                else:
                    self.timing, self.timing_sum = self.timing + 1, self.timing_sum + error
                self.tr_run = min(self.tr_run + 1, 16) if error > inp["tr_err_max"] else 0
            if self.valid_history[-1]:
                total = inp["clip_xi"] + inp["clip_xq"] + inp["clip_yi"] + inp["clip_yq"]
                self.clip_run = min(self.clip_run + 1, 16) if total > inp["freeze"] else 0
            if self.state == LOCKED:
                step = inp["slip_x"] + inp["slip_y"]
                if inp["valid"] and self.window == 0xFFFF:
                    self.slips = step
                elif self.slips < (1 << 16):
                    self.slips += step
                if inp["valid"]:
                    self.window = (self.window + 1) & 0xFFFF
        self.valid_history = [inp["valid"]] + self.valid_history[:-1]

        # scan, estimate and bank request
        started = bool(self.pulses["scan_start"])
        if self.pulses["scan_start"]:
            self.waiting = True
        elif inp["scan_done"] or self.pulses["scan_abort"]:
            self.waiting = False
        if enter and nxt == SCAN:
            self.host = False
        elif self.state == IDLE and inp["host_start"] and not inp["auto"]:
            self.host = True
        stays = nxt == SCAN and not enter
        if inp["scan_done"] and self.waiting_before and self.state == SCAN:
            self.est = signed16(inp["scan_est"])
            self.bank_req = int(stays)
        elif inp["bank_done"] or not stays:
            self.bank_req = 0

        # entry pulses and fields registered with the next state
        self.pulses = dict(scan_start=int(enter and nxt == SCAN),
                           host_start=int(self.state == IDLE and not inp["auto"] and inp["host_start"]),
                           scan_abort=int(enter and self.state == SCAN
                                          and ((self.waiting_before and not inp["scan_done"]) or started)),
                           mimo_init=int(enter and nxt == CMA), reacq=int(reacq), lock_lost=int(lost),
                           ev_locked=int(enter and nxt == LOCKED))
        self.fields = FIELDS[nxt]
        self.state = nxt
        return out

    def run_clock(self, inp):
        """One clock at the ports. The decisions take the inputs sampled in the clock before, and
        scan_host_done is registered from scan_done itself."""
        sampled, self.sampled = self.sampled, dict(inp)
        host_done = int(inp["scan_done"] and self.host)
        self.waiting_before = self.waiting
        out = self.step(sampled)
        self.host_done = host_done
        return out
