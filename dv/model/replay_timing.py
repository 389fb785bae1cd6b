"""Timing recovery and acquisition check of one end, replayed from the timing records of a probe log."""
import numpy as np

from alphard_model.timing import CODES, ONE_CODE, PAIRS, RETRY_CODES

# Offset fraction of codes B to D: 12 fractional bits of a code
OFFSET_ONE = 1 << 12
OFFSET_BITS = 13
STEP_BITS = 16
F_BITS = 24
D_BITS = 12
TILT_REF_BITS = 16
HOLDOFF_CLOCKS = 1024
# Steps that an offset loop may take either way from its pair's start
WALK_LIMIT = 112
# Fraction bits below the anchor term by which the steered pair's reference leaks, and its dither count
LEAK_BITS = 3
AVERAGE_SHIFT = 12
PHASE_W = 7
# Timing record fields that the replay reads, by name
TIMING_FIELDS = ("seen", "role_master", "mode_100tx", "rx_pair", "tilt_a", "tilt_b", "tilt_c", "tilt_d", "kp", "ki",
                 "ko", "ka", "loop_run", "loop_hold", "common_mask", "offset_run", "pair_start", "pair_retry",
                 "energy_det", "held_load", "held_phase", "held_freq", "phase_code", "code_walking", "loop_freq",
                 "sat_event", "acq_status", "acq_log2", "acq_zero_band", "acq_retries", "acq_dd_windows",
                 "acq_check", "gear_ko", "gear_manual", "gear_force", "err_shift_gear", "gear_0", "gear_1", "gear_2",
                 "gear_3", "t_acq", "loop_clear", "cursor_hold")
SEEN_TIMING = 1
SEEN_ACQ = 2
# Timing outputs compared every clock, and the fields that the timing unit takes in every clock
OUTPUTS = ("phase_code", "code_walking", "loop_freq", "sat_event")
CLOCKED_FIELDS = ("role_master", "mode_100tx", "rx_pair", "kp", "ki", "ko", "ka", "loop_run", "loop_hold",
                  "common_mask", "offset_run", "pair_start", "pair_retry", "energy_det", "loop_clear", "held_load",
                  "held_phase", "held_freq", "cursor_hold") + OUTPUTS
ERROR_CLAMP = 31


def codes_of(packed):
    """The four 7-bit codes of a packed phase code, pair A in the low bits."""
    return [(int(packed) >> (PHASE_W * p)) & (CODES - 1) for p in range(PAIRS)]


def pack_codes(codes):
    return sum(int(code) << (PHASE_W * p) for p, code in enumerate(codes))


def bits_of(value):
    return [(int(value) >> p) & 1 for p in range(PAIRS)]


def scalar_sat(value, bits):
    limit = 1 << (bits - 1)
    return -limit if value < -limit else limit - 1 if value >= limit else value


def scalar_shift(value, shift):
    """value * 2^shift, floored."""
    return value << shift if shift >= 0 else value >> -shift


class SpecTiming:
    """alp_timing of one end as *Timing recovery* gives it, one clock per call, in Python integers.

    The step of a fractional register and the floored power-of-two scaling are those of the model's timing loop.
    """

    def __init__(self):
        self.reset()
        self.kp = self.ki = self.ko = 15
        self.last_dec = [0] * PAIRS
        self.last_err = [0] * PAIRS
        self.detector = [0] * PAIRS

    def reset(self, codes=None):
        """Core reset: start codes, fractions, anchor references and hold-offs, the leak's clock count and integral
        term. With codes, the codes of the clock of the reset, each code takes one step on toward 0 and walks there,
        as a core reset alone does. Without, every code is 0, as a reset of both domains leaves it."""
        if codes is None:
            self.code = [0] * PAIRS
        else:
            self.code = [(code + 1) % CODES if code else 0 for code in codes]
        self.start_code = [0] * PAIRS
        self.walking = [True] * PAIRS
        self.offset = [0] * PAIRS
        self.phase = 0
        self.freq = 0
        self.tilt_ref = [0] * PAIRS
        self.holdoff = [0] * PAIRS
        self.bound = [False] * PAIRS
        self.leak_count = 0
        self.walk = [0] * PAIRS
        self.started = [False] * PAIRS
        self.sat_event = 0
        self.average = 0
        self.held = False

    def loop_freq(self):
        return self.freq >> 8

    def outputs(self):
        walking = [int(self.walking[p] and self.code[p] != self.start_code[p]) for p in range(PAIRS)]
        return dict(phase_code=pack_codes(self.code), code_walking=sum(w << p for p, w in enumerate(walking)),
                    loop_freq=self.loop_freq(), sat_event=self.sat_event)

    @staticmethod
    def step_fraction(value, one):
        if value >= one:
            return value - one, 1
        if value <= -one:
            return value + one, -1
        return value, 0

    @staticmethod
    def legal(dec):
        return [d if -2 <= d <= 2 else 0 for d in dec]

    def mm_detector(self, pair, dec, err):
        """Mueller-Muller term of one pair from this clock's decisions and errors and the last odd ones."""
        legal = self.legal(dec)
        reduced = [e >> 4 for e in err]
        even = reduced[0] * self.last_dec[pair] - self.last_err[pair] * legal[0]
        odd = reduced[1] * legal[0] - reduced[0] * legal[1]
        self.last_dec[pair] = legal[1]
        self.last_err[pair] = reduced[1]
        return even + odd

    def clock(self, port):
        """Return the outputs of this clock, then take its inputs (a dict of timing record fields).

        port also carries dec and err, the (4, 2) decisions and slicer errors at the unit's inputs.
        """
        out = self.outputs()
        walking = bits_of(out["code_walking"])
        slave = not port["role_master"]
        mode_100tx = bool(port["mode_100tx"])
        rx_pair = int(port["rx_pair"])
        used = [p == rx_pair for p in range(PAIRS)] if mode_100tx else [True] * PAIRS
        mask = bits_of(port["common_mask"])
        run_bits = [bit and used[p] for p, bit in enumerate(bits_of(port["offset_run"]))]
        energy = bits_of(port["energy_det"])
        detector = self.detector
        step = [0] * PAIRS
        freq_saturated = False

        # Common loop of code A in slave role, turning at the held frequency with loop_run low
        hold_start = slave and bool(port["loop_hold"]) and not self.held
        self.held = bool(port["loop_hold"])
        if slave and (port["loop_run"] or port["loop_hold"]):
            included = [mask[p] and not run_bits[p] and used[p] for p in range(PAIRS)]
            total = sum(detector[p] for p in range(PAIRS) if included[p])
            hold = bool(port["loop_hold"]) or any(included[p] and not energy[p] for p in range(PAIRS))
            moved = self.phase + self.loop_freq()
            if not hold:
                moved += scalar_sat(total << (16 - self.kp), STEP_BITS)
                wide = self.freq + scalar_shift(total, 12 - self.ki)
                # Average loop_freq over the adapting clocks, from before this clock's update
                self.average += ((self.loop_freq() << AVERAGE_SHIFT) - self.average) >> AVERAGE_SHIFT
                self.freq = scalar_sat(wide, F_BITS)
                freq_saturated = self.freq != wide
            self.phase, step[0] = self.step_fraction(moved, ONE_CODE)
        # The hold starts at the average
        if hold_start:
            self.freq = self.average >> (AVERAGE_SHIFT - 8)

        # Offset loop of code A in master role, in the common loop's phase register
        if not slave and run_bits[0]:
            moved = self.phase + scalar_sat(scalar_shift(detector[0], 16 - self.ko), STEP_BITS)
            self.phase, step[0] = self.step_fraction(moved, ONE_CODE)

        # Offset loops of codes B to D
        for p in range(1, PAIRS):
            if run_bits[p]:
                moved = self.offset[p] + scalar_sat(scalar_shift(detector[p], 12 - self.ko), OFFSET_BITS)
                self.offset[p], step[p] = self.step_fraction(moved, OFFSET_ONE)

        # Drop an offset loop's step past 112 steps from the pair's start, whose fraction still loses it
        dropped = [False] * PAIRS
        loop_step = [0] * PAIRS
        for p in range(PAIRS):
            if run_bits[p] and (p > 0 or not slave):
                if (step[p] > 0 and self.walk[p] == WALK_LIMIT) or (step[p] < 0 and self.walk[p] == -WALK_LIMIT):
                    step[p] = 0
                    dropped[p] = True
                loop_step[p] = step[p]

        # Walk steps before loop steps; a loop step in a walk clock is dropped
        for p in range(PAIRS):
            if walking[p]:
                step[p] = 1
            else:
                self.walk[p] += loop_step[p]
                self.walking[p] = False
            self.code[p] = (self.code[p] + step[p]) % CODES
        self.sat_event = int(freq_saturated)

        # Count the anchor hold-offs from this clock's starts
        starts = bits_of(port["pair_start"])
        retries = bits_of(port["pair_retry"])
        steered = rx_pair if mode_100tx else 0
        following = [False] * PAIRS
        for p in range(PAIRS):
            self.holdoff[p] = 0 if starts[p] else min(self.holdoff[p] + 1, HOLDOFF_CLOCKS)
            has_offset_loop = not (slave and p == steered)
            following[p] = bool(run_bits[p] and has_offset_loop and self.holdoff[p] < HOLDOFF_CLOCKS) or self.bound[p]
        self.bound = dropped

        # Register the detectors of this clock, against the anchor references from before its starts
        ka = int(port["ka"])
        detector = []
        for p in range(PAIRS):
            dec = [int(v) for v in port["dec"][p]]
            term = self.mm_detector(p, dec, [int(v) for v in port["err"][p]])
            tilt = scalar_sat(int(port["tilt"][p]) - self.tilt_ref[p], TILT_REF_BITS)
            anchor = tilt if ka == 0 else (tilt + (1 << (ka - 1))) >> ka
            # Drop the anchor before the first start, in the hold-off and with two zero decisions
            if not self.started[p] or following[p] or not any(self.legal(dec)):
                anchor = 0
            detector.append(scalar_sat(term + anchor, D_BITS))
        self.detector = detector

        # Starts, retries and the held load
        for p in range(PAIRS):
            if starts[p]:
                self.start_code[p] = out_code(out, p)
                if p == 0 and not slave:
                    self.phase = 0
                else:
                    self.offset[p] = 0
                self.tilt_ref[p] = int(port["tilt"][p])
                self.started[p] = True
                self.walk[p] = 0
                self.walking[p] = False
            elif retries[p]:
                self.start_code[p] = (self.start_code[p] + RETRY_CODES) % CODES
                self.walking[p] = True
                # A retry of the steered pair restarts the common loop from zero frequency
                if slave and p == steered:
                    self.freq = 0
                    self.phase = 0
                    self.average = 0
            if following[p]:
                self.tilt_ref[p] = int(port["tilt"][p])

        # Leak the steered pair's reference in gigabit slave role while its cursor is held, by the anchor term
        # before its rounding over 8, dithered by the clock count
        if slave and not mode_100tx and bits_of(port.get("cursor_hold", 0))[0] and not starts[0] and not following[0]:
            half = (scalar_sat(int(port["tilt"][0]) - self.tilt_ref[0], TILT_REF_BITS) << 1) >> ka
            self.tilt_ref[0] += (half + self.leak_count) >> LEAK_BITS
        self.leak_count = (self.leak_count + 1) % (1 << LEAK_BITS)
        # A cleared attempt's quiet also starts the common loop from zero frequency, in either role
        if port["loop_clear"]:
            self.freq = 0
            self.phase = 0
            self.average = 0
        if port["held_load"]:
            self.start_code = codes_of(port["held_phase"])
            self.freq = int(port["held_freq"]) * 256
            self.average = int(port["held_freq"]) << AVERAGE_SHIFT
            self.phase = 0
            self.offset = [0] * PAIRS
            self.walking = [True] * PAIRS

        self.kp, self.ki, self.ko = int(port["kp"]), int(port["ki"]), int(port["ko"])
        return out


def out_code(out, pair):
    return codes_of(out["phase_code"])[pair]


def ffe_tilt(coef, cursor):
    """Tap cursor - 1 minus tap cursor + 1 of every pair, a tap outside the bank read as zero, negated where
    the cursor tap is negative."""
    taps = coef.shape[1]
    before = coef[:, cursor - 1] if 0 <= cursor - 1 < taps else np.zeros(coef.shape[0], dtype=np.int64)
    after = coef[:, cursor + 1] if 0 <= cursor + 1 < taps else np.zeros(coef.shape[0], dtype=np.int64)
    negative = coef[:, cursor] < 0 if 0 <= cursor < taps else np.zeros(coef.shape[0], dtype=bool)
    return np.where(negative, after - before, before - after)


def acq_error_term(err):
    """Squared one's complement magnitude of an error in 1/16 slicer unit, clamped at 31."""
    err = np.asarray(err, dtype=np.int64)
    magnitude = np.minimum(np.where(err < 0, ~err, err) >> 3, ERROR_CLAMP)
    return magnitude * magnitude


def first_rise(bits, begin, end):
    """Index of the first clock in [begin, end) where a bit array rises, or None."""
    if end <= begin:
        return None
    window = bits[max(begin - 1, 0):end].astype(bool)
    rises = np.nonzero(window[1:] & ~window[:-1])[0] if begin > 0 else np.nonzero(window)[0]
    if len(rises) == 0:
        return None
    return int(rises[0]) + begin


def first_set(bits, begin, end):
    found = np.nonzero(bits[begin:end])[0]
    return int(found[0]) + begin if len(found) else None


class AcquisitionCheck:
    """The acquisition check of *Startup sequencer*, Equalizer acquisition, against the design's decisions.

    A pair's training starts in the clock of its tim_pair_start pulse, which is the first clock of a check
    window, and its check covers the last of cfg_acq_dd_windows windows. The check is computed from the
    model's decisions and slicer errors, and the design's decision is read from ACQ_STATUS (PASSED rises) and
    from tim_pair_retry or FAILED.
    """

    def __init__(self, timing, dec, err):
        self.timing = timing
        self.dec = dec
        self.err = err

    def window_values(self, pair, begin, length):
        """Error power sum, one symbol per clock, even first, and the zero count of both symbols."""
        err = self.err[begin:begin + length, pair].astype(np.int64)
        alternate = err[np.arange(length), np.arange(length) % 2]
        power = int(acq_error_term(alternate).sum())
        other = int(acq_error_term(err[np.arange(length), 1 - np.arange(length) % 2]).sum())
        zeros = int(np.count_nonzero(self.dec[begin:begin + length, pair] == 0))
        return power, other, zeros

    def run(self, valid_from, last):
        """Return (checks, cases): every decided check as a dict, and the disagreements."""
        timing = self.timing
        status = timing["acq_status"]
        checks = []
        cases = []
        for pair in range(PAIRS):
            start_bits = (timing["pair_start"][:last] >> pair) & 1
            retry_bits = (timing["pair_retry"][:last] >> pair) & 1
            passed_bits = (status[:last] >> pair) & 1
            active_bits = (status[:last] >> (4 + pair)) & 1
            failed_bits = (status[:last] >> 13) & 1
            starts = np.nonzero(start_bits)[0]
            for number, start in enumerate(starts):
                start = int(start)
                if start < valid_from:
                    continue
                log2 = max(4, int(timing["acq_log2"][start]))
                length = 1 << log2
                windows = max(1, int(timing["acq_dd_windows"][start]))
                window_end = start + windows * length
                if window_end > last:
                    continue
                following = int(starts[number + 1]) if number + 1 < len(starts) else last

                # The design's decision: the first of PASSED rising, a retry, FAILED rising or the pair going idle
                search_end = min(last, following + 1)
                events = dict(passed=first_rise(passed_bits, start + 1, search_end),
                              retry=first_set(retry_bits, start + 1, search_end),
                              failed=first_rise(failed_bits, start + 1, search_end))
                events = {name: clock for name, clock in events.items() if clock is not None}
                if not events:
                    idle = first_rise(1 - active_bits, start + 1, search_end)
                    checks.append(dict(pair=pair, start=start, decided=False, idle=idle))
                    continue
                seen, clock = min(events.items(), key=lambda item: item[1])
                seen_pass = seen == "passed"

                # The model's decision on the last window
                check = int(timing["acq_check"][start])
                band = int(timing["acq_zero_band"][start])
                power, other, zeros = self.window_values(pair, window_end - length, length)
                power_pass = power < check * length
                zero_pass = abs(zeros - length) <= (2 * length) >> band
                expected_pass = power_pass and zero_pass
                item = dict(pair=pair, start=start, decided=True, window_end=window_end, latency=clock - window_end,
                            power=power, power_other_order=other, limit=check * length, zeros=zeros,
                            symbols=2 * length, band=(2 * length) >> band, expected=expected_pass, seen=seen,
                            clock=clock)
                checks.append(item)
                if expected_pass != seen_pass:
                    cases.append(item)
        return checks, cases


# Gear word fields and the register addresses and defaults of the gear timers
GEAR_FIELD = dict(ec_mu=0, next_mu=4, ffe_mu=8, dfe_mu=12, blw_mu=20, kp=24, ki=28)
GEAR_TIMER_ADDRESS = (0x090, 0x094, 0x098)
GEAR_TIMER_RESET = (0x0200, 0x0400, 0x0400)
TIMER_UNIT = 16


def gear_timers(apb, clock):
    """GEAR_T0 to GEAR_T2 as the APB writes before a clock left them."""
    timers = list(GEAR_TIMER_RESET)
    for when, address, data in apb:
        if when >= clock:
            break
        if address in GEAR_TIMER_ADDRESS:
            timers[GEAR_TIMER_ADDRESS.index(address)] = data & 0xFFFF
    return timers


class GearCheck:
    """Step exponents against the gear words, and the time in each gear against its timer.

    The exponents are read at the ports that the log carries: the adapt steps of the pair slices and the
    gains of alp_timing. An exponent is compared in every clock in which its class adapts, against the
    field of the gear word of the logged gear, from the clock after a gear change on.
    """

    def __init__(self, timing, controls, gear, state, apb):
        self.timing = timing
        self.controls = controls
        self.gear = gear.astype(np.int64)
        self.state = state.astype(np.int64)
        self.apb = sorted(apb)

    def expected_field(self, name, rows):
        words = np.stack([self.timing[f"gear_{g}"] for g in range(4)], 1)[rows]
        gear = self.gear[rows]
        word = words[np.arange(len(rows)), gear] & 0xFFFFFFFF
        return (word >> GEAR_FIELD[name]) & 0xF

    def exponent_cases(self, first, last, clocks):
        """First clock of every class whose exponent differs from its gear word while it adapts."""
        cases = []
        settled = np.zeros(last, dtype=bool)
        settled[first + 1:last] = self.gear[first + 1:last] == self.gear[first:last - 1]
        manual = self.timing["gear_manual"][:last] != 0
        compared = 0
        checks = [("ec_mu", "ec_adapt"), ("next_mu", "next_adapt"), ("ffe_mu", "ffe_adapt"),
                  ("dfe_mu", "dfe_adapt"), ("blw_mu", "blw_run")]
        for name, enable in checks:
            values = self.controls[name][:last]
            on = (self.controls[enable][:last] != 0) & (settled & ~manual)[:, None]
            for pair in range(PAIRS):
                rows = np.nonzero(on[:, pair])[0]
                if len(rows) == 0:
                    continue
                want = self.expected_field(name, rows)
                compared += len(rows)
                bad = np.nonzero(values[rows, pair] != want)[0]
                if len(bad):
                    row = int(rows[bad[0]])
                    cases.append(dict(clock=int(clocks[row]), index=row, pair=pair, unit=f"gear exponent {name}",
                                      expected=int(want[bad[0]]), seen=int(values[row, pair])))
        loop_on = ((self.timing["loop_run"][:last] != 0) & (self.timing["role_master"][:last] == 0)) | \
            (self.timing["offset_run"][:last] != 0)
        rows = np.nonzero(loop_on & settled & ~manual)[0]
        for name in ("kp", "ki"):
            if len(rows) == 0:
                break
            want = self.expected_field(name, rows)
            compared += len(rows)
            bad = np.nonzero(self.timing[name][rows] != want)[0]
            if len(bad):
                row = int(rows[bad[0]])
                cases.append(dict(clock=int(clocks[row]), index=row, pair=0, unit=f"gear exponent tim_{name}",
                                  expected=int(want[bad[0]]), seen=int(self.timing[name][row])))
        if len(rows):
            want = (self.timing["gear_ko"][rows] >> (4 * self.gear[rows])) & 0xF
            compared += len(rows)
            bad = np.nonzero(self.timing["ko"][rows] != want)[0]
            if len(bad):
                row = int(rows[bad[0]])
                cases.append(dict(clock=int(clocks[row]), index=row, pair=0, unit="gear exponent tim_ko",
                                  expected=int(want[bad[0]]), seen=int(self.timing["ko"][row])))
        return cases, compared

    def dwell_cases(self, first, last, clocks):
        """Time in gears 0 to 2 that ends in a step to the next gear, against that gear's timer."""
        gear = self.gear[first:last]
        state = self.state[first:last]
        manual = self.timing["gear_manual"][first:last] != 0
        change = np.nonzero((gear[1:] != gear[:-1]) | (state[1:] != state[:-1]))[0] + 1
        cases = []
        dwells = []
        for begin, end in zip(change[:-1], change[1:]):
            g = int(gear[begin])
            stepped = gear[end] == g + 1 and state[end] == state[begin]
            entered = gear[begin - 1] == g - 1 or state[begin] != state[begin - 1]
            # Gear 0 of the acquisition steps waits for every pair to pass, and a restart of the counter after
            # the AGC steps is not visible in the log, so only gears 1 and 2 are timed
            if g not in (1, 2) or not stepped or not entered or manual[begin:end].any():
                continue
            units = gear_timers(self.apb, int(clocks[first + begin]))[g]
            length = int(end - begin)
            low, high = TIMER_UNIT * (units - 1) + 1, TIMER_UNIT * units
            dwells.append((g, length))
            if not low <= length <= high:
                index = first + int(end)
                cases.append(dict(clock=int(clocks[index]), index=index, pair=0, unit=f"gear {g} time",
                                  expected=f"{low} to {high} clocks ({units} timer units)", seen=f"{length} clocks"))
        return cases, dwells


def model_timing_cases(log, end, first_clock=0):
    """First clock at which the model's TimingLoop and the timing unit of the specification each leave the design.

    Both take the logged inputs of alp_timing (decisions, slicer errors, tilts and controls) from the first core
    reset of the end on. Returns a dict by name of (clock, output, expected, seen) or None.
    """
    from alphard_model.timing import TimingLoop

    clocks = log.clock_numbers(end)
    reset = log.end_field(end, "core_rst_n") == 0
    released = np.nonzero(reset[:-1] & ~reset[1:])[0] + 1
    first = int(released[0])
    fields = {name: log.timing_field(end, name).astype(np.int64) for name in log.timing_fields}
    dec = np.stack([log.pair_values(end, p, "dec_sym") for p in range(PAIRS)], 1).astype(np.int64)
    err = np.stack([log.pair_values(end, p, "eq_err") for p in range(PAIRS)], 1).astype(np.int64)
    tilts = np.stack([fields[f"tilt_{'abcd'[p]}"] for p in range(PAIRS)], 1)
    spec = SpecTiming()
    model = TimingLoop(1)
    found = dict(spec=None, model=None)
    for index in range(first, len(clocks)):
        port = {name: int(values[index]) for name, values in fields.items()}
        port.update(dec=dec[index], err=err[index], tilt=tilts[index])
        seen = dict(phase_code=port["phase_code"], loop_freq=port["loop_freq"])

        # The model's loop takes the energy hold apart from loop_hold, which alone starts a hold at the average
        mask = np.array(bits_of(port["common_mask"]), dtype=bool)
        run_bits = np.array(bits_of(port["offset_run"]), dtype=bool)
        energy = np.array(bits_of(port["energy_det"]), dtype=bool)
        energy_hold = bool((mask & ~run_bits & ~energy).any())
        codes = model.clock(dec[index][None], err[index][None], tilts[index][None], mask[None], run_bits[None],
                            np.array(bits_of(port["pair_start"]), dtype=bool)[None],
                            np.array(bits_of(port["pair_retry"]), dtype=bool)[None], [bool(port["loop_run"])],
                            [bool(port["loop_hold"])], not port["role_master"], port["kp"], port["ki"], port["ko"],
                            port["ka"], energy_hold=[energy_hold], loop_clear=[bool(port["loop_clear"])],
                            cursor_hold=np.array(bits_of(port.get("cursor_hold", 0)), dtype=bool)[None])
        model_out = dict(phase_code=pack_codes(codes[0]), loop_freq=None)
        spec_out = spec.clock(port)
        if reset[index]:
            spec.reset(codes_of(spec_out["phase_code"]))
            model.reset(np.array([True]), codes)
        model_out["loop_freq"] = int(model.loop_freq()[0]) if index + 1 < len(clocks) else None
        for name, out in (("spec", spec_out), ("model", model_out)):
            if found[name] is not None or clocks[index] < first_clock:
                continue
            for output in ("phase_code", "loop_freq"):
                if output == "loop_freq" and name == "model":
                    continue
                if out[output] != seen[output]:
                    found[name] = (int(clocks[index]), output, codes_of(out[output]) if output == "phase_code"
                                   else out[output], codes_of(seen[output]) if output == "phase_code"
                                   else seen[output])
        if all(value is not None for value in found.values()):
            break
    return found


def main():
    import argparse
    import sys

    from replay_probe import ProbeLog

    parser = argparse.ArgumentParser(description="compare the model's timing loop and the specification's "
                                     "timing unit with the design, on the logged inputs of alp_timing")
    parser.add_argument("log")
    parser.add_argument("--end", type=int, action="append", default=None)
    args = parser.parse_args()
    log = ProbeLog(args.log)
    for end in args.end or sorted(log.timing):
        found = model_timing_cases(log, end)
        for name, case in found.items():
            label = "the specification's timing unit" if name == "spec" else "the model's TimingLoop"
            if case is None:
                print(f"replay timing: end {end}: {label} equals the design in every clock")
            else:
                clock, output, expected, seen = case
                print(f"replay timing: end {end}: {label} first differs at clock {clock}: {output} "
                      f"expected {expected}, seen {seen}")
    sys.stdout.flush()
    return 0


if __name__ == "__main__":
    import sys
    sys.path.insert(0, __import__("os").path.dirname(__import__("os").path.abspath(__file__)))
    sys.exit(main())
