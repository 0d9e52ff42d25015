"""AWGN BER of the double-precision model against the closed form.

The model's symbol-domain chain (pal, foe, cpe, det, dif) runs on symbols at
the equalizer output scale, with a constant carrier phase, a small carrier
offset and white Gaussian noise, through the C driver in dv/model/tdr_ber.c,
built as a shared library by ``make -f dv/model/model.mk model-lib-double``.
We sweep Es/N0 (per polarization, Es the mean symbol energy), interpolate
log10(BER) to find the Es/N0 at which it crosses 3.8e-3, and compare that with
the crossing of the closed form. The driver sets the frequency estimator's
block to 2^12 beats and the phase window to 32 symbols (PM-QPSK) or 128
(PM-16-QAM, both windows).

Closed form. Each real component of a PM-QPSK symbol is decided wrongly with
p = Q(sqrt(Es/N0)). A component error moves the decided quadrant by one step,
both by two. The bits are Gray coded on the quadrant change between
consecutive symbols, so a quadrant error spoils two changes and the BER is
about 2p at this level. We use the exact expression for independent symbols:

  e in {0, +1, -1, 2} with probabilities (1-p)^2, p(1-p), p(1-p), p^2
  D = e_k - e_(k-1) mod 4
  BER = (P(D = 1) + P(D = 3) + 2 P(D = 2)) / 2

PM-16-QAM uses the same construction. Each component is decided among the
levels -3b, -b, b, 3b with thresholds 0 and +/-2b, so the probability of
every decided point follows from Q() per component. The quadrant error e of a
symbol feeds the differential pair as above, and the two inner bits (w0, w1)
are counted directly:

  BER = (P(D = 1) + P(D = 3) + 2 P(D = 2) + E[inner bit errors]) / 4

The phase estimator is the partitioning estimator in both its stages, as the
model builds it.
"""

import ctypes
import math
import os
import pathlib
import subprocess
import sys

import numpy as np
from scipy.special import erfc

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET_BER = 3.8e-3
TOLERANCE_DB = 0.2
FORMAT_PM_QPSK = 0
FORMAT_PM_16QAM = 1


def q_function(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


def closed_form_pm_qpsk(esn0_db):
    """BER of Gray-coded quadrant-differential PM-QPSK on coherent decisions."""
    esn0 = 10.0 ** (np.asarray(esn0_db, dtype=float) / 10.0)
    p = q_function(np.sqrt(esn0))
    error = np.array([(1 - p) ** 2, p * (1 - p), p**2, p * (1 - p)])
    # Distribution of e_k - e_(k-1) mod 4 for independent e
    change = np.zeros_like(error)
    for first in range(4):
        for second in range(4):
            change[(second - first) % 4] += error[first] * error[second]
    return (change[1] + change[3] + 2.0 * change[2]) / 2.0


def closed_form_pm_16qam(esn0_db):
    """BER of the PM-16-QAM mapping with quadrant-differential bits."""
    results = []
    for value in np.atleast_1d(np.asarray(esn0_db, dtype=float)):
        esn0 = 10.0 ** (value / 10.0)
        b = math.sqrt(1.0 / 10.0)
        sigma = math.sqrt(1.0 / esn0 / 2.0)
        levels = [-3 * b, -b, b, 3 * b]
        edges = [-math.inf, -2 * b, 0.0, 2 * b, math.inf]
        decide = [[q_function((edges[j] - x) / sigma) - q_function((edges[j + 1] - x) / sigma)
                   for j in range(4)] for x in levels]

        def label(i_re, i_im):
            negative_re, negative_im = levels[i_re] < 0, levels[i_im] < 0
            quadrant = {(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}[(int(negative_re),
                                                                   int(negative_im))]
            outer_re, outer_im = int(abs(levels[i_re]) > 2 * b), int(abs(levels[i_im]) > 2 * b)
            inner = (outer_re, outer_im) if quadrant % 2 == 0 else (outer_im, outer_re)
            return quadrant, inner

        error = np.zeros(4)
        inner_errors = 0.0
        for i_re in range(4):
            for i_im in range(4):
                quadrant, inner = label(i_re, i_im)
                for j_re in range(4):
                    for j_im in range(4):
                        p = decide[i_re][j_re] * decide[i_im][j_im] / 16.0
                        decided, decided_inner = label(j_re, j_im)
                        error[(decided - quadrant) % 4] += p
                        inner_errors += p * sum(a != c for a, c in zip(inner, decided_inner))
        change = np.zeros(4)
        for first in range(4):
            for second in range(4):
                change[(second - first) % 4] += error[first] * error[second]
        results.append((change[1] + change[3] + 2.0 * change[2] + inner_errors) / 4.0)
    return np.array(results) if np.ndim(esn0_db) else results[0]


def crossing(esn0_db, ber, target=TARGET_BER):
    """Es/N0 where log10(BER) crosses the target, by linear interpolation."""
    esn0_db = np.asarray(esn0_db, dtype=float)
    log_ber = np.log10(np.maximum(np.asarray(ber, dtype=float), 1e-12))
    log_target = math.log10(target)
    for i in range(len(esn0_db) - 1):
        high, low = log_ber[i], log_ber[i + 1]
        if high >= log_target >= low and high != low:
            fraction = (high - log_target) / (high - low)
            return esn0_db[i] + fraction * (esn0_db[i + 1] - esn0_db[i])
    raise AssertionError(f"BER never crosses {target}: {list(zip(esn0_db, ber))}")


def model_library():
    # The make target names the library it built. Run alone, the test brings
    # the default build up to date first, so a stale library is never loaded.
    given = os.environ.get("TDR_MODEL_LIB")
    if given:
        library = pathlib.Path(given)
    else:
        library = ROOT / "build" / "model" / "libtdr_model_double.so"
        subprocess.run(
            ["make", "-f", str(ROOT / "dv" / "model" / "model.mk"), f"TDR_ROOT={ROOT}",
             "model-lib-double"],
            cwd=ROOT,
            check=True,
        )
    assert library.exists(), f"model library {library} is missing"
    lib = ctypes.CDLL(str(library))
    lib.tdr_ber_run.restype = ctypes.c_int
    lib.tdr_ber_run.argtypes = [
        ctypes.c_int,
        ctypes.c_double,
        ctypes.c_long,
        ctypes.c_uint64,
        ctypes.c_int,
        ctypes.POINTER(ctypes.c_long),
        ctypes.POINTER(ctypes.c_long),
    ]
    return lib


def model_ber(lib, fmt, esn0_db, symbols, seed, sym_per_clk=8):
    errors = ctypes.c_long(0)
    bits = ctypes.c_long(0)
    status = lib.tdr_ber_run(fmt, esn0_db, symbols, seed, sym_per_clk, ctypes.byref(errors),
                             ctypes.byref(bits))
    assert status == 0, f"model run failed with status {status}"
    assert bits.value > 0, "model run compared no bits"
    return errors.value / bits.value


def test_closed_form_reference():
    # About 2p near the threshold, the doubling by the differential code
    esn0_db = 9.0
    p = q_function(math.sqrt(10 ** (esn0_db / 10)))
    ber = float(closed_form_pm_qpsk(esn0_db))
    assert 1.9 * p < ber < 2.0 * p


def test_pm_qpsk_crossing():
    lib = model_library()
    sweep = np.arange(7.0, 11.01, 0.5)
    symbols = 400_000
    measured = [model_ber(lib, FORMAT_PM_QPSK, float(e), symbols, 1000 + i)
                for i, e in enumerate(sweep)]
    fine = np.arange(7.0, 11.001, 0.01)
    model_db = crossing(sweep, measured)
    theory_db = crossing(fine, closed_form_pm_qpsk(fine))
    print(f"PM-QPSK crossing at BER {TARGET_BER}: model {model_db:.3f} dB, "
          f"closed form {theory_db:.3f} dB")
    for e, b in zip(sweep, measured):
        print(f"  Es/N0 {e:5.2f} dB  model {b:.3e}  closed form {closed_form_pm_qpsk(e):.3e}")
    assert abs(model_db - theory_db) <= TOLERANCE_DB


def test_pm_16qam_crossing():
    lib = model_library()
    sweep = np.arange(14.5, 17.51, 0.5)
    symbols = 300_000
    measured = [model_ber(lib, FORMAT_PM_16QAM, float(e), symbols, 2000 + i)
                for i, e in enumerate(sweep)]
    fine = np.arange(14.5, 17.5001, 0.01)
    model_db = crossing(sweep, measured)
    theory_db = crossing(fine, closed_form_pm_16qam(fine))
    print(f"PM-16-QAM crossing at BER {TARGET_BER}: model {model_db:.3f} dB, "
          f"closed form {theory_db:.3f} dB")
    for e, b in zip(sweep, measured):
        print(f"  Es/N0 {e:5.2f} dB  model {b:.3e}  closed form {closed_form_pm_16qam(e):.3e}")
    assert abs(model_db - theory_db) <= TOLERANCE_DB


def main():
    tests = [test_closed_form_reference, test_pm_qpsk_crossing, test_pm_16qam_crossing]
    passed = failed = 0
    for test in tests:
        try:
            test()
        except Exception as error:  # a crash is a failure, never a pass
            failed += 1
            print(f"FAIL {test.__name__}: {error!r}")
        else:
            passed += 1
            print(f"pass {test.__name__}")
    print(f"awgn ber: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
