"""Bit errors and the SNR code of hm_top on hard cases of the air interface, on Verilator."""

import pytest

from hm_model import airif
from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_signal(testcase, name, **env):
    """Build the large build into the shared top-level area and run one test of signal_tests on it."""
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="signal_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0", **{key: str(value) for key, value in env.items()}},
        test_dir=BUILD / "top" / f"run_signal_{name}",
    )


SMOOTHING = [
    ("qam64", dict(HM_MODULATION=airif.QAM64)),
    ("qam256", dict(HM_MODULATION=airif.QAM256)),
    ("edge_pilots_snr", dict(HM_PILOTS="edge")),
]


@pytest.mark.parametrize("case", [c for c, _ in SMOOTHING])
def test_smoothing_band_edges(case):
    run_signal("smoothing_band_edges", f"smoothing_{case}", **dict(SMOOTHING)[case])


EDGE_256 = [
    ("all_no_noise", 0xF, "none", "501,502,503", 4),
    ("all_64db", 0xF, 64, "501,502,503", 4),
    ("one_no_noise", 0x1, "none", "533,534,535", 6),
    ("one_64db", 0x1, 64, "501,502,503", 4),
]


@pytest.mark.parametrize("case,mask,snr,seeds,bursts", EDGE_256, ids=[c[0] for c in EDGE_256])
def test_edge_pilots_256qam(case, mask, snr, seeds, bursts):
    run_signal("edge_pilots_256qam", f"edge_256_{case}", HM_ANT_MASK=mask, HM_SNR=snr, HM_SEEDS=seeds, HM_BURSTS=bursts)


# The sets at H = 32 are the narrowest that the NARROW_BAND rule accepts, so they must be applied
NARROW = [
    ("h4_p2", 4, "3,-4", ""),
    ("h8_p2", 8, "6,-8", ""),
    ("h32_p2", 32, "-32,31", "1"),
    ("h32_p4", 32, "-32,-11,10,31", "1"),
]


@pytest.mark.parametrize("case,half,pilots,accept", NARROW, ids=[c[0] for c in NARROW])
def test_narrow_band_bursts(case, half, pilots, accept):
    run_signal("narrow_band_bursts", f"narrow_{case}", HM_HALF=half, HM_PILOTS=pilots, HM_MUST_ACCEPT=accept)


full = pytest.mark.full

# Input a at N = 512 with 24 of its 40 symbols stays in make test
DRIFT = [
    pytest.param("a", 9, 20, 24, id="a_n512_s24_plus20"),
    pytest.param("a", 9, -20, 24, id="a_n512_s24_minus20"),
    pytest.param("a", 9, 20, 40, id="a_n512_s40_plus20", marks=full),
    pytest.param("a", 9, -20, 40, id="a_n512_s40_minus20", marks=full),
    pytest.param("a", 11, 20, 12, id="a_n2048_s12_plus20", marks=full),
    pytest.param("a", 11, -20, 12, id="a_n2048_s12_minus20", marks=full),
    pytest.param("b", 9, 20, 90, id="b_n512_s90_plus20", marks=full),
    pytest.param("b", 9, -20, 90, id="b_n512_s90_minus20", marks=full),
    pytest.param("b", 11, 20, 24, id="b_n2048_s24_plus20", marks=full),
    pytest.param("b", 11, -20, 24, id="b_n2048_s24_minus20", marks=full),
]


@pytest.mark.parametrize("pilot_map,fft_log2,ppm,symbols", DRIFT)
def test_sample_clock_drift(pilot_map, fft_log2, ppm, symbols):
    name = f"drift_{pilot_map}_{1 << fft_log2}_{symbols}_{'plus' if ppm > 0 else 'minus'}{abs(ppm)}"
    run_signal("sample_clock_drift", name, HM_MAP=pilot_map, HM_FFT_LOG2=fft_log2, HM_PPM=ppm, HM_SYMBOLS=symbols)
