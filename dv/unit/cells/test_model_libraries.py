"""The unit benches' reference model (dv/model/rs_model.py) against the independent
implementations: for every profile of every unit-bench table (both configurations), field
products, generator polynomial, encoding and decoding by reedsolo and galois, and on random
decodable words (2v+e = n-k among them) the syndromes, erasure locator, modified syndromes,
errata locator roots, high-order evaluator, Forney values and profile constants recomputed
with galois. The unit benches themselves run the model with galois off (their codewords come
from reedsolo and the model's own checks), so this is where the model meets galois. It needs
no HDL: it shares the common-cell bench's build."""

import random

import cocotb

from model.rs_model import ModelError, cross_check_libraries, profile_sets


@cocotb.test()
async def test_model_libraries(dut):
    rng = random.Random(f"{cocotb.RANDOM_SEED}:model")
    seen = set()
    for config, t_max, lanes in (("enterprise", 16, 16), ("boot", 4, 4)):
        for rows in profile_sets(config).values():
            for prof in rows:
                if prof is None or (prof, lanes) in seen:
                    continue
                seen.add((prof, lanes))
                prof.check(t_max)
                try:
                    cross_check_libraries(prof, rng, trials=6, p_lanes=(lanes,), t_max=t_max)
                except ModelError as exc:
                    raise AssertionError(f"model: {exc}") from exc
                dut._log.info(f"model agrees with reedsolo and galois: {prof.name}, P {lanes}")
