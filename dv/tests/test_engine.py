# ============================================================================
# test_engine.py : update engine testbench entry point
# ============================================================================

from pathlib import Path

import sim

ENGINE_DIR = Path(__file__).resolve().parent.parent / "engine"


def test_engine():
    # Every bound checker of the lookup units guards the engine's handshakes
    sources = sim.file_list()
    for checker in sorted(sim.RTL.glob("dacl_*_checker.sv")):
        if checker not in sources:
            sources.append(checker)
    sources.append(ENGINE_DIR / "engine_harness.sv")
    sim.run(
        toplevel="engine_harness",
        test_module="engine_tb",
        test_dir=ENGINE_DIR,
        sources=sources,
        parameters={"NumTiles": 3, "TcamEntries": 16},
        build_name="engine",
    )
