"""One receive pair on a channel case, quantized and double-precision."""
import numpy as np

from .afe import AfeRx
from .canceller import CancellerUnit
from .equalizer import Dfe, Ffe
from .fixed import lfsr17_step
from .tx import SymbolLines, shape

PAIRS = 4

# Delay a chosen symbol by 4 symbols to its DAC port and by 6 more through the testbench AFE model to
# the ADC port, so the first echo meets canceller tap 4 at a bulk delay of 0
DAC_PORT_SYMS = 4
AFE_LATENCY_SYMS = 6
SHAPE_TAPS = (72, 24, 0, 0)
GEAR_CLOCKS = (4096, 16384, 65536)
OSR = 128


def pga_gain(code):
    return 2.0 ** ((code - 16) / 8)


def training_symbols(rng, count):
    """Three-level symbols with the PRBS statistics: 0 with probability 1/2, +-1 with 1/4 each."""
    bits = rng.integers(0, 2, size=(2, count))
    return bits[0] - bits[1]


def data_symbols(rng, count):
    return rng.integers(-2, 3, size=count)


class Stimulus:
    """Symbol streams and ADC samples of receive pair 0 for one run."""

    def __init__(self, case, local, far, pga_code, phase, seed, noise=True):
        self.gain = pga_gain(pga_code)
        count = local.shape[1]
        length = count + 64

        # Add every path at the ADC port, local DAC codes leave the port DAC_PORT_SYMS after they are chosen
        lag = DAC_PORT_SYMS + AFE_LATENCY_SYMS
        echo = np.zeros(length)
        response = case.symbol_response("echo_0", phase, 160)
        echo[lag:lag + count] += np.convolve(shape(local[0], SHAPE_TAPS), response)[:count]
        crosstalk = np.zeros(length)
        for aggressor in range(1, PAIRS):
            response = case.symbol_response(f"next_0_{aggressor}", phase, 64)
            crosstalk[lag:lag + count] += np.convolve(shape(local[aggressor], SHAPE_TAPS), response)[:count]
        through = np.zeros(length)
        if far is not None:
            start = case.paths["through_0"][0]
            response = case.symbol_response("through_0", phase, start // OSR + 48)
            through[:count] += np.convolve(shape(far, SHAPE_TAPS), response)[:count]
        rng = np.random.default_rng(seed)
        noise_samples = rng.normal(0.0, case.noise_rms, length) if noise else 0.0

        # Quantize at the PGA gain
        self.echo = self.gain * echo[:count]
        self.crosstalk = self.gain * crosstalk[:count]
        analog = self.gain * (echo + crosstalk + through + noise_samples)[:count]
        self.adc = np.clip(np.rint(analog), -512, 511).astype(np.int64)


class Receiver:
    """alp_tx lines, alp_afe_ctl receive path, alp_ec, alp_next, alp_ffe and alp_dfe of one pair."""

    def __init__(self, batch, exact, ec_state_bits, next_state_bits, canc_frac=3, use_shift=3, head_taps=0,
                 head_shift=0):
        self.batch = batch
        self.afe = AfeRx(batch, exact, canc_frac=canc_frac)
        self.ec = CancellerUnit(batch, 1, 96, ec_state_bits, exact, use_shift, head_taps, head_shift)
        self.next = CancellerUnit(batch, 3, 40, next_state_bits, exact, use_shift)
        self.ffe = Ffe(batch, exact=exact)
        self.dfe = Dfe(batch, exact=exact)
        self.lines = SymbolLines(PAIRS)
        self.dither = 1
        self.clock_count = 0
        self.dfe_out = None

    def clock(self, adc, chosen, err_shift, ec_mu, next_mu, ffe_mu, dfe_mu, canc_adapt, eq_adapt, clear=False,
              equalizers=True, fine_gain=1024):
        group = self.clock_count % 4
        lines = self.lines.clock(chosen)
        own = lines[0:1]
        others = lines[1:4]

        # Take the port values of this clock from the registers that drive them
        canc_err = self.afe.cerr_reg
        ffe_x = self.afe.ffe_x_reg
        y = self.ffe.pipe[0]
        eq_err = self.dfe.out[2]

        # Step every unit on those values
        ec_est = self.ec.clock(own, canc_err, ec_mu, group, self.dither, adapt=canc_adapt, clear=clear)
        next_est = self.next.clock(others, canc_err, next_mu, group, self.dither, adapt=canc_adapt, clear=clear)
        adc_pair = np.broadcast_to(adc, (self.batch, 2))
        self.afe.clock(adc_pair, ec_est, next_est, eq_err, err_shift, fine_gain=fine_gain)
        if equalizers:
            self.ffe.clock(ffe_x, eq_err, ffe_mu, group, adapt=eq_adapt, clear=clear)
            self.dfe_out = self.dfe.clock(y, dfe_mu, group, adapt=eq_adapt, clear=clear)
        self.dither = lfsr17_step(self.dither, 4)
        self.clock_count += 1
        return ec_est, next_est


def gear_of(clock):
    """Gear at a clock counted from the window entry, with the default gear timers."""
    elapsed = 0
    for gear, length in enumerate(GEAR_CLOCKS):
        elapsed += length
        if clock < elapsed:
            return gear
    return len(GEAR_CLOCKS)


def run_echo(case, settings, symbols=1 << 18, measure=1 << 14, seed=1, pga_code=24, phase=None, exact=False,
             progress=None):
    """Train EC and NEXT with the far end silent and return the echo figures per settings row.

    settings: dict of arrays over the batch: ec_bits and next_bits (used widths), err_shift, ec_mu and next_mu
    (one exponent per gear), and optionally canc_frac (estimate LSB 2^-canc_frac ADC LSB) and use_shift (state
    bits below the used LSB).
    """
    batch = len(settings["ec_bits"])
    canc_frac = np.asarray(settings.get("canc_frac", np.full(batch, 3)))
    use_shift = np.asarray(settings.get("use_shift", np.full(batch, 3)))
    head_shift = np.asarray(settings.get("head_shift", np.zeros(batch, dtype=np.int64)))
    rng = np.random.default_rng(seed)
    local = np.stack([training_symbols(rng, symbols) for _ in range(PAIRS)])
    if phase is None:
        phase = int(np.argmax(case.response("through_0"))) % OSR
    stimulus = Stimulus(case, local, None, pga_code, phase, seed + 100)
    receiver = Receiver(batch, exact, np.asarray(settings["ec_bits"]) + use_shift,
                        np.asarray(settings["next_bits"]) + use_shift, canc_frac=canc_frac, use_shift=use_shift,
                        head_taps=settings.get("head_taps", 0), head_shift=head_shift)
    ec_mu = np.asarray(settings["ec_mu"])
    next_mu = np.asarray(settings["next_mu"])
    clocks = symbols // 2

    # Run the window, the estimate for ADC clock c is on the port in clock c + 1
    residual = np.zeros((batch, 2 * measure))
    echo_power = 0.0
    start = clocks - measure
    for clock in range(clocks + 1):
        gear = gear_of(clock)
        adc = stimulus.adc[2 * clock:2 * clock + 2] if clock < clocks else np.zeros(2, dtype=np.int64)
        chosen = local[:, 2 * clock:2 * clock + 2] if clock < clocks else np.zeros((PAIRS, 2), dtype=np.int64)
        ec_est, next_est = receiver.clock(adc, chosen, settings["err_shift"], ec_mu[:, gear], next_mu[:, gear], 15,
                                          15, canc_adapt=True, eq_adapt=False, equalizers=False)
        sample = clock - 1
        if sample >= start:
            index = 2 * (sample - start)
            wanted = (stimulus.echo + stimulus.crosstalk)[2 * sample:2 * sample + 2]
            residual[:, index:index + 2] = wanted[None, :] - (ec_est + next_est) * np.exp2(-canc_frac)[:, None]
            echo_power += np.sum(wanted ** 2)
        if progress and clock % progress == 0:
            print(f"  echo run: clock {clock} of {clocks}, gear {gear}", flush=True)
    echo_power /= 2 * measure
    residual_power = np.mean(residual ** 2, axis=1)
    return 10 * np.log10(echo_power / residual_power)


def run_link(case, settings, exact, echo_symbols=1 << 18, eq_symbols=1 << 18, link_symbols=1 << 16,
             measure=1 << 14, seed=3, pga_code=22, progress=None):
    """Train the cancellers with the far end silent, then the equalizers with both ends sending the training
    pattern, then run PAM-5 data in the tracking gear; return the slicer SNR per row over the last clocks.

    settings as for run_echo, plus ffe_mu and dfe_mu (one exponent per gear, larger is a smaller step).
    """
    batch = len(settings["ec_bits"])
    canc_frac = np.asarray(settings.get("canc_frac", np.full(batch, 3)))
    use_shift = np.asarray(settings.get("use_shift", np.full(batch, 3)))
    head_shift = np.asarray(settings.get("head_shift", np.zeros(batch, dtype=np.int64)))
    rng = np.random.default_rng(seed)
    training = echo_symbols + eq_symbols
    local = np.stack([np.concatenate([training_symbols(rng, training), data_symbols(rng, link_symbols)])
                      for _ in range(PAIRS)])
    far = np.concatenate([np.zeros(echo_symbols, dtype=np.int64), training_symbols(rng, eq_symbols),
                          data_symbols(rng, link_symbols)])
    phase = int(np.argmax(case.response("through_0"))) % OSR
    stimulus = Stimulus(case, local, far, pga_code, phase, seed + 100)

    # Put one level step of the far-end cursor at 64 on ffe_x, which the fine-gain loop would do
    cursor = case.symbol_response("through_0", phase, 400).max() * (SHAPE_TAPS[0] // 2) * pga_gain(pga_code)
    fine_gain = int(round(1024 * 64 / cursor))
    ffe_init = 4096
    receiver = Receiver(batch, exact, np.asarray(settings["ec_bits"]) + use_shift,
                        np.asarray(settings["next_bits"]) + use_shift, canc_frac=canc_frac,
                        use_shift=use_shift, head_taps=settings.get("head_taps", 0), head_shift=head_shift)
    ec_mu, next_mu = np.asarray(settings["ec_mu"]), np.asarray(settings["next_mu"])
    ffe_mu, dfe_mu = np.asarray(settings["ffe_mu"]), np.asarray(settings["dfe_mu"])
    echo_clocks = echo_symbols // 2
    clocks = (training + link_symbols) // 2
    error_power = np.zeros(batch)
    counted = 0
    window_power = np.zeros(batch)
    for clock in range(clocks):
        in_echo = clock < echo_clocks
        canc_gear = gear_of(clock) if in_echo else 3
        eq_gear = 0 if in_echo else gear_of(clock - echo_clocks)
        receiver.clock(stimulus.adc[2 * clock:2 * clock + 2], local[:, 2 * clock:2 * clock + 2], settings["err_shift"],
                       ec_mu[:, canc_gear], next_mu[:, canc_gear], ffe_mu[:, eq_gear], dfe_mu[:, eq_gear],
                       canc_adapt=True, eq_adapt=not in_echo, clear=False, equalizers=not in_echo,
                       fine_gain=fine_gain)

        # Clear the equalizers at the start of their window
        if clock - echo_clocks in range(4):
            receiver.ffe.coef[:] = 0
            receiver.ffe.coef[:, receiver.ffe.cursor] = ffe_init
            receiver.dfe.coef[:] = 0
        power = np.sum(np.asarray(receiver.dfe_out[2], dtype=np.float64) ** 2, axis=1) if not in_echo else 0.0
        window_power += power
        if clock >= clocks - measure:
            error_power += power
            counted += 2
        if progress and clock % progress == progress - 1:
            snr = 10 * np.log10(2 * 128.0 ** 2 * 2 * progress / np.maximum(window_power, 1e-9))
            print(f"  link run: clock {clock + 1} of {clocks}, cancellers in gear {canc_gear}, equalizers in gear "
                  f"{eq_gear}, SNR {np.array2string(snr, precision=1)} dB", flush=True)
            window_power = np.zeros(batch)
    signal = 2 * 128.0 ** 2
    return 10 * np.log10(signal / (error_power / counted))
