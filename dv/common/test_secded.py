# ============================================================================
# test_secded.py : SECDED encoder and decoder tests
# ============================================================================

import os
import random

import cocotb
from cocotb.triggers import Timer

import secded_model

WORDS = 6
PAIRS_PER_WORD = 120
TRIPLES_PER_WORD = 40


def settings():
    data_w = int(os.environ["DACL_DATA_W"])
    return data_w, secded_model.check_width(data_w)


async def apply(dut, data, flip):
    """Drive the harness of the width under test, which shares the build
    with the harnesses of the other widths"""
    data_w, _ = settings()
    harness = getattr(dut, f"u_{data_w}")
    getattr(dut, f"data_{data_w}").value = data
    getattr(dut, f"flip_{data_w}").value = flip
    await Timer(1, unit="ns")
    return (int(harness.check.value), int(harness.data_corrected.value),
            int(harness.single_error.value), int(harness.double_error.value))


def test_words(data_w, rng):
    mask = (1 << data_w) - 1
    return [0, mask, 1, 1 << (data_w - 1)] + [rng.getrandbits(data_w) for _ in range(WORDS)]


@cocotb.test()
async def clean_words(dut):
    data_w, _ = settings()
    rng = random.Random(f"clean-{data_w}")
    for data in test_words(data_w, rng):
        check, corrected, single, double = await apply(dut, data, 0)
        assert check == secded_model.encode(data, data_w), f"check bits of {data:#x}"
        assert corrected == data
        assert (single, double) == (0, 0), f"clean word {data:#x} flagged"

    # A reset-to-zero record must be a codeword
    check, _, single, double = await apply(dut, 0, 0)
    assert check == 0 and (single, double) == (0, 0)


@cocotb.test()
async def every_single_flip(dut):
    data_w, check_w = settings()
    rng = random.Random(f"single-{data_w}")
    for data in test_words(data_w, rng):
        for bit in range(data_w + check_w):
            _, corrected, single, double = await apply(dut, data, 1 << bit)
            assert corrected == data, f"flip of bit {bit} in {data:#x} not corrected"
            assert (single, double) == (1, 0), f"flip of bit {bit}: flags {single}{double}"


@cocotb.test()
async def random_double_flips(dut):
    data_w, check_w = settings()
    rng = random.Random(f"double-{data_w}")
    code_w = data_w + check_w
    for data in test_words(data_w, rng):
        for _ in range(PAIRS_PER_WORD):
            first, second = rng.sample(range(code_w), 2)
            _, _, single, double = await apply(dut, data, (1 << first) | (1 << second))
            assert (single, double) == (0, 1), f"flips {first},{second}: flags {single}{double}"


@cocotb.test()
async def triple_flips_match_model(dut):
    data_w, check_w = settings()
    rng = random.Random(f"triple-{data_w}")
    code_w = data_w + check_w
    for data in test_words(data_w, rng):
        check = secded_model.encode(data, data_w)
        for _ in range(TRIPLES_PER_WORD):
            flip = 0
            for bit in rng.sample(range(code_w), 3):
                flip |= 1 << bit
            stored_data = data ^ (flip & ((1 << data_w) - 1))
            stored_check = check ^ (flip >> data_w)
            expected = secded_model.decode(stored_data, stored_check, data_w)
            _, corrected, single, double = await apply(dut, data, flip)
            assert (corrected, bool(single), bool(double)) == expected, f"flip {flip:#x}"
