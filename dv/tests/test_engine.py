# ============================================================================
# test_engine.py : update engine testbench entry point
# ============================================================================

import re
from pathlib import Path

import pytest

import sim

ENGINE_DIR = Path(__file__).resolve().parent.parent / "engine"
FORMAL_DIR = Path(__file__).resolve().parent.parent / "formal"


# Groups of engine_tb tests, run on one build
GROUPS = {
    "commands": [
        "ipv4_inserts_and_purge",
        "ipv6_gang_insert",
        "purge_landing_many_vectors",
        "budget_refusal_changes_nothing",
        "boundary_split_across_tiles",
        "landing_under_full_load",
        "lookups_follow_commit",
        "tcam_modify_and_counters",
    ],
    "errors": [
        "lane_metadata_double_error",
        "vector_double_error",
        "lane_metadata_injection_selects_tile",
        "signature_collision_compare",
    ],
    "boundary_resync_upset": [
        "boundary_commands_over_resync_injection",
        "insert_over_resync_upsets",
    ],
    "boundary_refused_edit": ["boundary_add_refused_at_edit"],
    "boundary_decode": [
        "boundary_add_over_count_upset",
        "insert_translation_over_count_upset",
        "boundary_edit_moved_list",
        "boundary_remove_moved_list",
        "boundary_add_over_written_upset",
    ],
    "stale_wildcards": ["wildcard_among_exact_rules"],
    "metadata_bytes": ["metadata_bytes_apart"],
    "partial_purge_39": ["partial_purge_wildcard_among_39"],
    "partial_purge_commits": ["partial_purge_over_commits"],
    "stale_slot_insert": ["stale_slot_insert"],
    "collision_landing_committed": ["collision_landing_after_commit"],
    "collision_landing_full_chunk": ["collision_landing_full_chunk"],
    "vector_phase": [
        "compare_chains_on_purge",
        "stale_insert_unchanged_reads",
        "last_free_id_returned",
        "insert_purge_back_to_back",
        "landing_plan_worst_case",
    ],
    "fill_read_upset": ["fill_read_upset_keeps_pair"],
    "fill_compare_upset": ["fill_compare_upset_counts_unequal"],
    "engine_copy_rebuild": ["engine_copy_rebuild"],
    "landing_one_e_rebuild": ["landing_plan_one_e_rebuild"],
    "landing_two_e_rebuilds": ["landing_plan_two_e_rebuilds"],
    "landing_first_last_e_words": ["landing_plan_first_and_last_e_words"],
    "landing_e_words_two_chunks": ["landing_plan_e_words_in_two_chunks"],
    "landing_second_round": ["landing_plan_second_round"],
    "refusal_third_kept_word": ["refusal_by_third_kept_word"],
    "refusal_second_round": ["refusal_after_second_round"],
    "refusal_delete_kept_words": ["delete_refused_over_kept_words"],
    "resync_hold": ["resync_holds_for_rebuild"],
    "lane_metadata_rebuild": ["lane_metadata_rebuild"],
    "rebuild_retry_20": ["lane_metadata_rebuild_retry_20"],
    "rebuild_retry_100": ["lane_metadata_rebuild_retry_100"],
    "rebuild_other_tiles": ["lane_metadata_rebuild_other_tiles"],
    "rebuild_restarted": ["lane_metadata_rebuild_restarted"],
    "walk_single_bit": ["walk_single_bit_lane_metadata"],
    "walk_double_bit": ["walk_double_bit_lane_metadata"],
    "walk_step_times": ["walk_step_times"],
    "walk_waits_for_commands": ["walk_step_waits_for_commands"],
    "walk_meets_command": ["walk_step_meets_command"],
    "walk_profile_steps": ["walk_profile_steps"],
    "walk_meets_commit": ["walk_step_meets_commit"],
    "insert_counter_write": ["insert_completes_after_counter_write"],
    "single_tile_profiles": ["single_tile_profiles"],
    "idle_slots": ["idle_engine_requests_no_slot"],
    "tcam_entry_reuse": ["tcam_entry_reuse_across_commits"],
}

# Failing groups kept in the suite, with the reason
KNOWN_ISSUES = {}

# Groups run only by make test-full. Every line and branch each reaches is
# reached by the groups left in make test, and none measures a target
# (doc/testplan.rst, section 4.1).
FULL_ONLY = {
    "stale_wildcards": "every line and branch also reached by the groups of make test",
}

# Cases checked by the lane twins of the update lane proofs as well
LANE_TWIN_CASES = (GROUPS["commands"] + GROUPS["errors"] + GROUPS["partial_purge_39"] +
                   GROUPS["partial_purge_commits"] + GROUPS["stale_slot_insert"] +
                   ["last_free_id_returned"])


def engine_sources():
    """The design, every bound checker of the lookup units, which guard the
    engine's handshakes, the harness and the lane twins."""
    sources = sim.file_list()
    for checker in sorted(sim.RTL.glob("dacl_*_checker.sv")):
        if checker not in sources:
            sources.append(checker)
    return sources + [ENGINE_DIR / "engine_harness.sv", FORMAL_DIR / "dacl_formal_sva_lane.sv"]


def simulate(test):
    plusargs = [] if test in LANE_TWIN_CASES else ["+lane_twins_off"]
    return sim.run(
        toplevel="engine_harness",
        test_module="engine_tb",
        test_dir=ENGINE_DIR,
        sources=engine_sources(),
        parameters={"NumTiles": 3, "TcamEntries": 16},
        build_name="engine",
        testcase=[test],
        plusargs=plusargs,
    )


# Each test runs in its own simulation, so that pytest-xdist spreads the long
# command tests over the workers
def cases():
    for name, tests in GROUPS.items():
        marks = []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        if name in FULL_ONLY:
            marks.append(pytest.mark.full)
        for test in tests:
            test_id = name if tests == [test] else f"{name}-{test}"
            yield pytest.param([test], id=test_id, marks=marks)


@pytest.mark.parametrize("tests", list(cases()))
def test_engine(tests):
    ran = sum(simulate(test) for test in tests)
    assert ran == len(tests), f"{ran} of {len(tests)} tests ran"


# Cases of handover_tests.py. They must name the same sources as the
# engine cases, because a build of other sources in the same folder is made
# again by the next case of either kind.
HANDOVER_CASES = ["rebuild_handover_gaps"]


def simulate_module(test_module, case):
    ran = sim.run(
        toplevel="engine_harness",
        test_module=test_module,
        test_dir=ENGINE_DIR,
        sources=engine_sources(),
        parameters={"NumTiles": 3, "TcamEntries": 16},
        build_name="engine",
        testcase=[case],
        plusargs=["+lane_twins_off"],
    )
    assert ran == 1, f"{ran} of 1 tests ran"


@pytest.mark.parametrize("case", HANDOVER_CASES)
def test_engine_handover(case):
    simulate_module("handover_tests", case)


# Cases of interlock_tests.py, on the same build
INTERLOCK_CASES = ["command_waits_for_resync", "lane_injection_without_tile"]


@pytest.mark.parametrize("case", INTERLOCK_CASES)
def test_engine_interlock(case):
    simulate_module("interlock_tests", case)


def test_engine_groups_name_every_test():
    text = (ENGINE_DIR / "engine_tb.py").read_text()
    defined = re.findall(r"@cocotb\.test\(\)\nasync def (\w+)", text)
    grouped = [name for tests in GROUPS.values() for name in tests]
    assert sorted(defined) == sorted(grouped), "engine_tb tests and groups differ"


def test_models_agree_on_purges():
    """The engine model and the top-level model, built apart, give the same
    statuses and chunk vectors over a crowded tile with stale slots,
    partial purges, port ranges and boundary changes."""
    import random
    import sys
    sys.path.insert(0, str(ENGINE_DIR))
    import engine_model as unit
    from env import commands as cmd
    from env.model import Model, chunk_entries

    rng = random.Random("models_agree")
    engine = unit.EngineModel(1)
    top = Model(1, 1)
    bounds = (80, 443, 1024, 8080)
    statuses = set()
    decided_by_order = 0
    for value in bounds:
        assert top.execute(cmd.add_boundary_image(value, True)).status == \
            engine.add_boundary(True, value) == unit.DONE
    for step in range(300):
        roll = rng.random() if step > 60 else 0
        slot = rng.randrange(96)
        if roll < 0.45:
            wildcard = rng.random() < 0.15
            second = rng.randrange(256)
            ports = rng.choice([(0, 0xFFFF)] + [(lo, hi - 1) for lo, hi in
                                                zip((0,) + bounds, bounds + (0x10000,))])
            rule = unit.Rule(prio=rng.randrange(64),
                             src_value=0 if wildcard else (10 << 24) | (second << 16),
                             src_mask=0 if wildcard else 0xFFFF0000,
                             dst_ports=ports,
                             proto_value=rng.choice((6, 17)), proto_mask=0 if wildcard else 0xFF)
            image = cmd.insert_image(slot, cmd.Rule(
                priority=rule.prio, action=0, src_addr=(rule.src_value, rule.src_mask),
                dst_port=ports, protocol=(rule.proto_value, rule.proto_mask)))
            expected = engine.insert(0, slot, rule)
        elif roll < 0.8:
            image = cmd.delete_image(slot)
            expected = engine.delete(0, slot)
            # A holder skipped before one cleaned means the order decided
            for _, outcome in engine.purge_log:
                if False in outcome and True in outcome[outcome.index(False):]:
                    decided_by_order += 1
        elif roll < 0.9:
            value = rng.choice(bounds)
            add = rng.random() < 0.6
            image = (cmd.add_boundary_image if add else cmd.remove_boundary_image)(value, True)
            expected = (engine.add_boundary if add else engine.remove_boundary)(True, value)
        else:
            image = cmd.commit_image()
            expected = engine.commit()
        got = top.execute(image).status
        statuses.add(expected)
        assert got == expected, f"step {step}: top model {got}, engine model {expected}"
        for chunk in range(unit.TILE_CHUNKS):
            entries = chunk_entries(top.shadow, 0, chunk)
            vectors = engine.vectors(engine.shadow, 0, chunk)[:len(entries)]
            assert vectors == entries, f"step {step}: chunk {chunk} vectors differ"
    assert {unit.DONE_STALE, unit.NO_VECTOR_SPACE, unit.BOUNDARY_IN_USE} <= statuses, statuses
    assert decided_by_order, "no partial purge skipped a vector and cleaned a later one"


def test_signature_system_finds_nonlinear_signatures():
    """Signatures from a random table of slot constants always agree, and one
    stored signature off by one bit is found once its vector depends on
    earlier ones."""
    import random
    import sys
    sys.path.insert(0, str(ENGINE_DIR))
    from engine_model import SignatureSystem

    rng = random.Random("signature_system")
    constants = [rng.getrandbits(16) for _ in range(256)]

    def signature(vector):
        sig = 0
        for slot in range(256):
            if vector >> slot & 1:
                sig ^= constants[slot]
        return sig

    system = SignatureSystem()
    vectors = [rng.getrandbits(256) & rng.getrandbits(256) for _ in range(300)]
    for vector in vectors:
        assert system.add(vector, signature(vector)) is None
    assert system.add(0, 0) is None
    assert system.add(0, 1) == []
    bad = vectors[5] ^ vectors[9] ^ vectors[200]
    against = system.add(bad, signature(bad) ^ 0x0100)
    assert against, "a signature one bit off was taken"
    combined = 0
    for vector, _ in against:
        combined ^= vector
    assert combined == bad


def test_reread_checks_find_faults():
    """The re-read checks of the landing cases pass traces that follow
    section 6.3 of the specification, with one round and with two, and fail
    each trace with one fault."""
    import sys
    sys.path.insert(0, str(ENGINE_DIR))
    import engine_tb as tb

    start, chunk = 100, tb.SRC_PORT_CHUNK
    bad = [(chunk, 0), (chunk, 127)]
    one_round = [(250, 0, False), (251, 127, False)]
    two_rounds = [(250, 0, False), (251, 127, True), (271, 127, False)]

    def trace(rereads=one_round, extra_reads=(), no_slot=(), busy_at=(), rebuilds=(13, 6)):
        """Walk of every chunk from cycle 100, then re-reads (cycle, word,
        answered bad) of the source-port chunk."""
        port = tb.TilePort.__new__(tb.TilePort)
        port.reads, port.answers, port.reports = [], [], []
        last = max(cycle for cycle, _, _ in rereads)
        port.busy = {cycle: 0 for cycle in range(start - 10, last + 20)}
        port.vector_ops = [last + 10]
        for word in range(tb.TABLE_WORDS):
            for walked in range(tb.TILE_CHUNKS):
                port.reads.append((start + word, walked, word))
                answer_bad = (walked, word) in bad
                port.answers.append((start + word + 1, walked, word, 0x3 * answer_bad,
                                     int(answer_bad)))
        starts = [start + 1, start + 128]
        for cycle, word, answer_bad in rereads:
            port.reads.append((cycle, chunk, word))
            port.answers.append((cycle + 1, chunk, word, 0x3 * answer_bad, int(answer_bad)))
            if answer_bad:
                starts.append(cycle + 1)
                rebuilds += (6,)
        port.reads += list(extra_reads)
        port.reads.sort()
        for answer, rebuild in zip(starts, rebuilds):
            for cycle in range(answer, answer + rebuild + 1):
                port.busy[cycle] |= 1 << chunk
        for cycle in busy_at:
            port.busy[cycle] |= 1 << chunk
        port.slot_requests = set(range(start + 3, last + 5)) - set(no_slot)
        return port

    def check(port, rounds=1):
        tb.check_rereads(port, start, 0, bad, rounds)

    check(trace())
    check(trace(two_rounds), rounds=2)
    faults = {
        "second walk": (dict(extra_reads=[(246, 3, 0)]), 1),
        "kept words out of order": (dict(rereads=[(250, 127, False), (251, 0, False)]), 1),
        "third round": (dict(rereads=two_rounds + [(291, 127, False)]), 2),
        "no slot request": (dict(no_slot=[180]), 1),
        "round while busy": (dict(busy_at=[250]), 1),
        "slow first rebuild": (dict(rebuilds=(17, 6)), 1),
        "slow rebuild with slots requested": (dict(rebuilds=(13, 11)), 1),
        "word still bad": (dict(rereads=[(250, 0, False), (251, 127, True)]), 1),
    }
    for name, (fault, rounds) in faults.items():
        with pytest.raises(AssertionError):
            check(trace(**fault), rounds)
            raise RuntimeError(f"{name} passed the checks")
    with pytest.raises(AssertionError):
        check(trace(), rounds=2)


def test_refusal_checks_find_faults():
    """The read checks of the refusal cases pass a trace that follows
    section 6.3 of the specification, in which a kept word is still
    answered uncorrectable with repair_busy high in the second round, and
    fail each trace with one fault."""
    import sys
    sys.path.insert(0, str(ENGINE_DIR))
    import engine_tb as tb

    start, chunk = 100, tb.SRC_PORT_CHUNK
    good = [(250, 3, True), (251, 5, True), (270, 3, False), (271, 5, True)]

    def trace(rereads=good, bad=(3, 5), extra_reads=(), no_slot=(), busy_at=()):
        """Walk of every chunk from cycle 100 over words bad in E under
        rebuild, then re-reads (cycle, word, answered bad with repair_busy
        high) of the source-port chunk."""
        port = tb.TilePort.__new__(tb.TilePort)
        port.reads, port.answers, port.reports, port.vector_ops = [], [], [], []
        last = max(cycle for cycle, _, _ in rereads)
        port.busy = {cycle: 0 for cycle in range(start - 10, last + 20)}
        for word in range(tb.TABLE_WORDS):
            for walked in range(tb.TILE_CHUNKS):
                port.reads.append((start + word, walked, word))
                answer_bad = walked == chunk and word in bad
                port.answers.append((start + word + 1, walked, word, int(answer_bad),
                                     int(answer_bad)))
        busy = [(start + min(bad) + 1, 20)]
        for cycle, word, answer_bad in rereads:
            port.reads.append((cycle, chunk, word))
            port.answers.append((cycle + 1, chunk, word, int(answer_bad), int(answer_bad)))
            if answer_bad:
                busy.append((cycle + 1, 8))
        port.reads += list(extra_reads)
        port.reads.sort()
        for answer, length in busy:
            for cycle in range(answer, answer + length + 1):
                port.busy[cycle] |= 1 << chunk
        for cycle in busy_at:
            port.busy[cycle] |= 1 << chunk
        port.slot_requests = set(range(start + 3, last + 5)) - set(no_slot)
        return port

    def check(port, met=(3, 5), rounds=2):
        tb.check_refusal_reads(port, start, last_cycle(port), 0, {chunk: list(met)}, rounds)

    def last_cycle(port):
        return max(cycle for cycle, _, _ in port.reads) + 2

    check(trace())
    third = [(250, 1, False), (251, 3, True), (271, 3, False)]
    check(trace(third, bad=(1, 3, 5)), met=(1, 3, 5), rounds=None)
    faults = {
        "third round": (dict(rereads=good + [(291, 5, False)]), {}),
        "word read after a clean answer": (
            dict(rereads=[(250, 3, False), (251, 5, True), (270, 3, False), (271, 5, True)]), {}),
        "kept words out of order": (
            dict(rereads=[(250, 5, True), (251, 3, True), (270, 3, False), (271, 5, True)]), {}),
        "kept word left out of a round": (
            dict(rereads=[(250, 3, True), (251, 5, True), (271, 5, True)]), {}),
        "third word read again": (
            dict(rereads=third + [(252, 5, False)], bad=(1, 3, 5)),
            dict(met=(1, 3, 5), rounds=None)),
        "second walk": (dict(extra_reads=[(246, 3, 0)]), {}),
        "no slot request": (dict(no_slot=[200]), {}),
        "round while busy": (dict(busy_at=[270]), {}),
        "met words": (dict(bad=(3, 5, 7)), {}),
    }
    for name, (fault, expect) in faults.items():
        with pytest.raises(AssertionError):
            check(trace(**fault), **expect)
            raise RuntimeError(f"{name} passed the checks")
