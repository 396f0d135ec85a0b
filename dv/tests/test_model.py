# ============================================================================
# test_model.py : hand-worked cases for the reference model
# ============================================================================

import random

import pytest

from env.commands import (
    DEFAULT_RULE, PROFILE_DISABLED, PROFILE_IPV4, PROFILE_IPV6, Rule, Status,
    add_boundary_image, commit_image, counters_image, delete_image, insert_image,
    ipv4_address, modify_image, prefix, profile_image, remove_boundary_image,
    restore_boundary_image, simple_image, tcam_rule)
from env.five_rule import FIVE_RULE_BOUNDARIES, FIVE_RULE_CASES, five_rules
from env.headers import L3_IPV4, L3_IPV6, HdrFields, dissect, ipv4
from env.model import Model, chunk_vectors
from env.stimulus import BudgetPlanner, aimed_headers


def v4(src, dst, sport=0, dport=0, protocol=17, **extra):
    return HdrFields(l3=L3_IPV4, src_addr=ipv4_address(src), dst_addr=ipv4_address(dst),
                     src_port=sport, dst_port=dport, protocol=protocol, **extra)


def run(model, image, status):
    expected = model.execute(image)
    assert Status(expected.status) == status
    return expected


# ============================================================================
# Five-rule classifier
# ============================================================================

@pytest.fixture
def five_rule_model():
    model = Model(num_tiles=1, tcam_entries=16)
    for value in FIVE_RULE_BOUNDARIES:
        run(model, add_boundary_image(value, field_dst=True), Status.DONE)
    for rule_id, rule in five_rules():
        run(model, insert_image(rule_id, rule), Status.DONE)
    run(model, commit_image(), Status.DONE)
    return model


def test_five_rule_winners(five_rule_model):
    for case in FIVE_RULE_CASES:
        fields = dissect(case.header.data, case.header.n, case.header.in_port)
        result = five_rule_model.classify(fields)
        assert result.rule_id == case.winner, case.name
        assert result.hit == int(case.winner != DEFAULT_RULE), case.name
        assert result.epoch == 1


def test_five_rule_by_hand(five_rule_model):
    # The /22 covers 0.83.4.0 to 0.83.7.255 only
    assert five_rule_model.classify(v4("0.83.4.0", "9.9.9.9", dport=21)).rule_id == 3
    assert five_rule_model.classify(v4("0.83.7.255", "9.9.9.9", dport=21)).rule_id == 3
    assert five_rule_model.classify(v4("0.83.8.0", "9.9.9.9", dport=21)).rule_id == DEFAULT_RULE
    assert five_rule_model.classify(v4("0.83.3.255", "9.9.9.9", dport=21)).rule_id == DEFAULT_RULE

    # Rule 2 takes destination ports 20 to 30 only
    for port, winner in ((19, DEFAULT_RULE), (20, 2), (21, 2), (30, 2), (31, DEFAULT_RULE)):
        assert five_rule_model.classify(v4("0.83.1.9", "0.0.4.6", dport=port)).rule_id == winner

    # Rule 5 is one host pair over UDP
    assert five_rule_model.classify(v4("0.83.0.77", "0.0.4.6", dport=80)).rule_id == 5
    assert five_rule_model.classify(v4("0.83.0.77", "0.0.4.6", dport=80,
                                       protocol=6)).rule_id == DEFAULT_RULE
    assert five_rule_model.classify(v4("0.0.9.200", "1.1.1.1", protocol=0)).rule_id == 4


def test_five_rule_not_visible_before_commit():
    model = Model(num_tiles=1, tcam_entries=16)
    for value in FIVE_RULE_BOUNDARIES:
        run(model, add_boundary_image(value, field_dst=True), Status.DONE)
    for rule_id, rule in five_rules():
        run(model, insert_image(rule_id, rule), Status.DONE)
    result = model.classify(v4("0.83.4.0", "9.9.9.9", dport=21))
    assert (result.hit, result.rule_id, result.epoch) == (0, DEFAULT_RULE, 0)


# ============================================================================
# Priorities and rule IDs
# ============================================================================

def test_priority_then_rule_id():
    model = Model(num_tiles=3, tcam_entries=16)
    anything = Rule(priority=9, action=0x100)
    run(model, insert_image(300, anything), Status.DONE)
    run(model, insert_image(12, Rule(priority=9, action=0x200)), Status.DONE)
    run(model, insert_image(3072, tcam_rule(priority=9, action=0x300)), Status.DONE)
    run(model, commit_image(), Status.DONE)
    result = model.classify(v4("1.2.3.4", "5.6.7.8"))
    assert (result.rule_id, result.action) == (12, 0x200)

    run(model, insert_image(3073, tcam_rule(priority=8, action=0x400)), Status.DONE)
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("1.2.3.4", "5.6.7.8")).rule_id == 3073


def test_family_and_gang_rule_ids():
    model = Model(num_tiles=3, tcam_entries=16)
    run(model, profile_image(0, PROFILE_IPV6, whole_gang=True), Status.DONE)
    v6_rule = Rule(priority=5, action=7, ipv6=True,
                   dst_addr=(0x20010DB8 << 96, ((1 << 32) - 1) << 96))
    run(model, insert_image(256 + 4, v6_rule), Status.PROFILE_MISMATCH)
    run(model, insert_image(4, Rule(priority=5, action=1)), Status.PROFILE_MISMATCH)
    run(model, insert_image(4, v6_rule), Status.DONE)
    run(model, commit_image(), Status.DONE)
    header = HdrFields(l3=L3_IPV6, src_addr=1, dst_addr=(0x20010DB8 << 96) | 5, protocol=6)
    assert model.classify(header).rule_id == 4
    assert model.classify(v4("32.1.13.184", "1.1.1.1")).rule_id == DEFAULT_RULE


def test_profile_statuses():
    model = Model(num_tiles=3, tcam_entries=16)
    run(model, profile_image(0, PROFILE_IPV6), Status.GANG_NOT_ALIGNED)
    run(model, profile_image(1, PROFILE_IPV6, whole_gang=True), Status.GANG_NOT_ALIGNED)
    run(model, profile_image(3, PROFILE_IPV4), Status.MALFORMED)
    run(model, profile_image(0, 3), Status.MALFORMED)
    run(model, profile_image(0, PROFILE_IPV6, whole_gang=True), Status.DONE)
    run(model, profile_image(2, PROFILE_IPV4), Status.GANG_NOT_ALIGNED)
    run(model, profile_image(0, PROFILE_IPV4, whole_gang=True), Status.DONE)
    run(model, profile_image(2, PROFILE_DISABLED), Status.DONE)
    run(model, insert_image(512, Rule(priority=1, action=1)), Status.PROFILE_MISMATCH)
    single = Model(num_tiles=1, tcam_entries=1)
    run(single, profile_image(0, PROFILE_IPV6, whole_gang=True), Status.GANG_NOT_ALIGNED)


def test_profile_clears_rules():
    model = Model(num_tiles=3, tcam_entries=16)
    run(model, insert_image(20, Rule(priority=1, action=1)), Status.DONE)
    run(model, commit_image(), Status.DONE)
    run(model, profile_image(0, PROFILE_IPV4), Status.DONE)
    run(model, delete_image(20), Status.SLOT_EMPTY)
    assert model.classify(v4("1.1.1.1", "2.2.2.2")).rule_id == 20
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("1.1.1.1", "2.2.2.2")).rule_id == DEFAULT_RULE


# ============================================================================
# Insert, delete and modify
# ============================================================================

def test_insert_checks_in_order():
    model = Model(num_tiles=1, tcam_entries=4)
    rule = Rule(priority=3, action=1, dst_port=(20, 30))
    run(model, insert_image(1, rule, priority_word=1 << 14), Status.MALFORMED)
    run(model, insert_image(1, Rule(priority=3, action=1, src_port=(9, 8))), Status.MALFORMED)
    run(model, insert_image(1, Rule(priority=3, action=1, ipv6=True)), Status.PROFILE_MISMATCH)
    run(model, insert_image(1, rule), Status.RANGE_NOT_ON_BOUNDARIES)
    run(model, add_boundary_image(20, field_dst=True), Status.DONE)
    run(model, insert_image(1, rule), Status.RANGE_NOT_ON_BOUNDARIES)
    run(model, add_boundary_image(31, field_dst=True), Status.DONE)
    run(model, insert_image(1, rule), Status.DONE)
    run(model, insert_image(1, rule), Status.SLOT_OCCUPIED)
    run(model, insert_image(300, rule), Status.MALFORMED)
    run(model, insert_image(3076, tcam_rule(1, 1)), Status.MALFORMED)


def test_modify_and_default_action():
    model = Model(num_tiles=1, tcam_entries=4)
    run(model, modify_image(DEFAULT_RULE, 0x81), Status.DONE)
    run(model, modify_image(7, 0x5), Status.SLOT_EMPTY)
    run(model, insert_image(7, Rule(priority=1, action=0x10, protocol=(6, 0xFF))), Status.DONE)
    run(model, commit_image(), Status.DONE)
    run(model, modify_image(7, 0x20), Status.DONE)
    assert model.classify(v4("1.1.1.1", "2.2.2.2", protocol=6)).action == 0x10
    assert model.classify(v4("1.1.1.1", "2.2.2.2")).action == 0x81
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("1.1.1.1", "2.2.2.2", protocol=6)).action == 0x20


def test_tcam_replace_needs_free_entry():
    model = Model(num_tiles=1, tcam_entries=2)
    rule = tcam_rule(4, 0x44, protocol=(17, 0xFF))
    run(model, insert_image(3072, rule), Status.DONE)
    run(model, insert_image(3072, rule), Status.SLOT_OCCUPIED)
    run(model, commit_image(), Status.DONE)
    run(model, delete_image(3072), Status.DONE)
    run(model, delete_image(3072), Status.SLOT_EMPTY)
    run(model, insert_image(3072, rule), Status.TCAM_ENTRY_BUSY)
    run(model, insert_image(3073, rule), Status.DONE)
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("1.1.1.1", "2.2.2.2")).rule_id == 3073
    run(model, insert_image(3072, rule), Status.DONE)


def test_tcam_ports_are_ternary():
    model = Model(num_tiles=1, tcam_entries=2)
    rule = tcam_rule(4, 0x44, dst_port=(0x0400, 0xFC00), src_addr=prefix(ipv4_address("10.0.0.0"), 8))
    run(model, insert_image(3072, rule), Status.DONE)
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("10.9.9.9", "1.1.1.1", dport=0x07FF)).rule_id == 3072
    assert model.classify(v4("10.9.9.9", "1.1.1.1", dport=0x0800)).rule_id == DEFAULT_RULE
    assert model.classify(v4("11.9.9.9", "1.1.1.1", dport=0x0400)).rule_id == DEFAULT_RULE


# ============================================================================
# Boundaries
# ============================================================================

def test_boundaries():
    model = Model(num_tiles=1, tcam_entries=1)
    run(model, add_boundary_image(0, field_dst=False), Status.MALFORMED)
    run(model, add_boundary_image(20, field_dst=True), Status.DONE)
    run(model, add_boundary_image(20, field_dst=True), Status.BOUNDARY_PRESENT)
    run(model, add_boundary_image(31, field_dst=True), Status.DONE)
    run(model, insert_image(0, Rule(priority=1, action=1, dst_port=(20, 30))), Status.DONE)
    run(model, remove_boundary_image(20, field_dst=True), Status.BOUNDARY_IN_USE)
    run(model, remove_boundary_image(31, field_dst=True), Status.BOUNDARY_IN_USE)
    run(model, remove_boundary_image(20, field_dst=False), Status.BOUNDARY_ABSENT)
    run(model, add_boundary_image(25, field_dst=True), Status.DONE)
    run(model, remove_boundary_image(25, field_dst=True), Status.DONE)
    for value in range(1000, 1125):
        run(model, add_boundary_image(value, field_dst=True), Status.DONE)
    run(model, add_boundary_image(2000, field_dst=True), Status.BOUNDARY_LIST_FULL)
    run(model, add_boundary_image(1000, field_dst=True), Status.BOUNDARY_PRESENT)
    run(model, add_boundary_image(2000, field_dst=False), Status.DONE)


def test_split_keeps_coverage():
    model = Model(num_tiles=3, tcam_entries=1)
    for value in (100, 201):
        run(model, add_boundary_image(value, field_dst=False), Status.DONE)
    for rule_id in (1, 257, 513):
        run(model, insert_image(rule_id, Rule(priority=rule_id, action=rule_id,
                                              src_port=(100, 200))), Status.DONE)
    run(model, add_boundary_image(150, field_dst=False), Status.DONE)
    run(model, remove_boundary_image(150, field_dst=False), Status.DONE)
    run(model, add_boundary_image(150, field_dst=False), Status.DONE)
    run(model, commit_image(), Status.DONE)
    for port, winner in ((99, DEFAULT_RULE), (100, 1), (149, 1), (150, 1), (200, 1),
                         (201, DEFAULT_RULE)):
        assert model.classify(v4("1.1.1.1", "2.2.2.2", sport=port)).rule_id == winner
    run(model, delete_image(1), Status.DONE)
    run(model, remove_boundary_image(100, field_dst=False), Status.BOUNDARY_IN_USE)
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("1.1.1.1", "2.2.2.2", sport=150)).rule_id == 257


# ============================================================================
# Vector budget
# ============================================================================

def host_rule(first_byte, priority=10):
    return Rule(priority=priority, action=first_byte, src_addr=(first_byte << 24, 0xFF << 24))


def test_budget_counts_zero_vector():
    model = Model(num_tiles=1, tcam_entries=1)
    for value in range(63):
        run(model, insert_image(value, host_rule(value)), Status.DONE)
    assert model.budget_usage(0) == 64
    run(model, insert_image(63, host_rule(63)), Status.NO_VECTOR_SPACE)
    run(model, insert_image(63, host_rule(1)), Status.DONE)
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("63.1.1.1", "2.2.2.2")).rule_id == DEFAULT_RULE
    assert model.classify(v4("1.1.1.1", "2.2.2.2")).rule_id == 1


def test_budget_counts_active_bank():
    model = Model(num_tiles=1, tcam_entries=1)
    for value in range(40):
        run(model, insert_image(value, host_rule(value)), Status.DONE)
    run(model, commit_image(), Status.DONE)
    assert model.budget_usage(0) == 41
    run(model, delete_image(0), Status.DONE)
    for value in range(40, 63):
        run(model, insert_image(value, host_rule(value)), Status.DONE)
    assert model.budget_usage(0) == 64
    run(model, insert_image(100, host_rule(100)), Status.NO_VECTOR_SPACE)


def test_stale_delete_and_later_purge():
    model = Model(num_tiles=1, tcam_entries=1)
    run(model, insert_image(200, Rule(priority=1, action=0xAA)), Status.DONE)
    for value in range(40):
        run(model, insert_image(value, host_rule(value)), Status.DONE)
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("3.1.1.1", "2.2.2.2")).rule_id == 200

    run(model, delete_image(200), Status.DONE_STALE)
    run(model, modify_image(200, 5), Status.SLOT_EMPTY)
    run(model, delete_image(200), Status.DONE_STALE)
    run(model, commit_image(), Status.DONE)
    assert model.classify(v4("3.1.1.1", "2.2.2.2")).rule_id == 3
    assert model.classify(v4("99.1.1.1", "2.2.2.2")).rule_id == DEFAULT_RULE

    # The partial purge left 18 vectors to clean, which now fit
    run(model, delete_image(200), Status.DONE)
    run(model, delete_image(200), Status.SLOT_EMPTY)
    for value in range(20):
        run(model, delete_image(value), Status.DONE)
    run(model, commit_image(), Status.DONE)
    run(model, insert_image(200, host_rule(77, priority=0)), Status.DONE)


def test_partial_purge_order():
    """Vectors holding the slot bit are cleaned in ascending order of the
    lowest shadow entry that points at each, while the budget holds."""
    model = Model(num_tiles=1, tcam_entries=1)
    run(model, insert_image(200, Rule(priority=1, action=0xAA)), Status.DONE)
    for value in range(40):
        run(model, insert_image(value, host_rule(value)), Status.DONE)
    run(model, insert_image(51, Rule(priority=10, action=0x51, src_addr=(64 << 24, 0xC0 << 24))),
        Status.DONE)
    run(model, commit_image(), Status.DONE)
    run(model, delete_image(200), Status.DONE_STALE)

    # Chunk 0 holds 43 IDs in both banks. Entries 0 to 20 take 21 new
    # vectors and fill the memory, so 21 to 39 are skipped. The {200} vector
    # (lowest entry 40) moves to ID 0 and frees nothing, and {51, 200}
    # (lowest entry 64) would need a new ID.
    residue = model.shadow.slots[0][200].residue
    assert residue[(0, 0)] == frozenset(range(21, 40)) | frozenset(range(64, 128))
    for chunk in range(1, 13):
        assert residue[(0, chunk)] == frozenset()
    assert model.budget_usage(0) == 64

    # The next delete of the stale slot goes on from the same order
    run(model, delete_image(51), Status.DONE)
    run(model, delete_image(200), Status.DONE_STALE)
    residue = model.shadow.slots[0][200].residue
    assert residue[(0, 0)] == frozenset(range(21, 40))


# ============================================================================
# Epochs and counters
# ============================================================================

def test_epoch_wraps():
    model = Model(num_tiles=1, tcam_entries=1)
    for count in range(1, 258):
        expected = run(model, commit_image(), Status.DONE)
        assert expected.epoch == count % 256


def test_counters_two_generations():
    model = Model(num_tiles=1, tcam_entries=1)
    run(model, insert_image(5, Rule(priority=1, action=1, protocol=(6, 0xFF))), Status.DONE)
    run(model, commit_image(), Status.DONE)
    tcp = v4("1.1.1.1", "2.2.2.2", protocol=6)
    udp = v4("1.1.1.1", "2.2.2.2", protocol=17)
    model.observe(tcp, 100)
    model.observe(tcp, 60)
    model.observe(udp, 70)

    # Replacement in one batch counts into the other generation
    run(model, delete_image(5), Status.DONE)
    run(model, insert_image(5, Rule(priority=1, action=2, protocol=(6, 0xFF))), Status.DONE)
    model.observe(tcp, 10)
    run(model, commit_image(), Status.DONE)
    model.observe(tcp, 1000)

    expected = run(model, counters_image(5), Status.DONE)
    assert (expected.gen_active, expected.gen_shadow) == (0, 0)
    assert expected.counts[1] == (3, 170)
    assert expected.counts[0] == (1, 1000)
    expected = run(model, counters_image(DEFAULT_RULE), Status.DONE)
    assert expected.counts == ((1, 70), (0, 0))
    expected = run(model, counters_image(5), Status.DONE)
    assert expected.counts == ((0, 0), (0, 0))
    run(model, counters_image(300), Status.MALFORMED)
    run(model, counters_image(3072), Status.DONE)


def test_unknown_opcode():
    model = Model(num_tiles=1, tcam_entries=1)
    for opcode in (0, 10, 15):
        run(model, simple_image(opcode), Status.MALFORMED)


def test_restore_boundary():
    model = Model(num_tiles=1, tcam_entries=1)
    for value in (1000, 1001, 3000):
        run(model, add_boundary_image(value, field_dst=False), Status.DONE)
    run(model, restore_boundary_image(3000, 2, field_dst=False), Status.BOUNDARY_PRESENT)
    model.boundary_marks.add((0, 2))
    run(model, add_boundary_image(4000, field_dst=False), Status.UNCORRECTABLE)
    run(model, remove_boundary_image(3000, field_dst=False), Status.UNCORRECTABLE)
    run(model, add_boundary_image(4000, field_dst=True), Status.DONE)
    run(model, simple_image(9, word1=3000 | 2 << 16 | 1 << 23), Status.MALFORMED)
    run(model, restore_boundary_image(500, 2, field_dst=False), Status.OUT_OF_ORDER)
    run(model, restore_boundary_image(0, 1, field_dst=False), Status.BOUNDARY_PRESENT)
    run(model, restore_boundary_image(3000, 2, field_dst=False), Status.DONE)
    run(model, remove_boundary_image(3000, field_dst=False), Status.DONE)
    model.boundary_marks.add((0, 127))
    run(model, restore_boundary_image(3, 127, field_dst=False), Status.OUT_OF_ORDER)
    run(model, restore_boundary_image(200, 127, field_dst=False), Status.MALFORMED)
    run(model, restore_boundary_image(2, 127, field_dst=False), Status.DONE)


def test_dissected_header_reaches_rule():
    model = Model(num_tiles=1, tcam_entries=1)
    run(model, insert_image(9, Rule(priority=1, action=3, src_addr=prefix(
        ipv4_address("10.1.0.0"), 16), meta=(0x1F, 0x1F))), Status.DONE)
    run(model, commit_image(), Status.DONE)
    header = ipv4(src="10.1.2.3", in_port=31)
    assert model.classify(dissect(header.data, header.n, header.in_port)).rule_id == 9
    header = ipv4(src="10.1.2.3", in_port=30)
    assert model.classify(dissect(header.data, header.n, header.in_port)).rule_id == DEFAULT_RULE


# ============================================================================
# Budget cross-check
# ============================================================================

def brute_force_vectors(bank, tile, chunk):
    """Distinct vectors of an IPv4 tile chunk, one slot and one value at a time."""
    values = range(bank.interval_count(chunk - 8)) if chunk in (8, 9) else range(256)
    vectors = {0}
    for value in values:
        vector = 0
        for slot, record in enumerate(bank.slots[tile]):
            if record.state == "free":
                continue
            rule = record.rule
            if chunk < 8:
                address = rule.src_addr if chunk < 4 else rule.dst_addr
                shift = 24 - 8 * (chunk % 4)
                field_value, mask = (address[0] >> shift) & 0xFF, (address[1] >> shift) & 0xFF
                covered = (value & mask) == (field_value & mask)
            elif chunk in (8, 9):
                lo, hi = rule.src_port if chunk == 8 else rule.dst_port
                covered = bank.interval(chunk - 8, lo) <= value <= bank.interval(chunk - 8, hi)
            else:
                field_value, mask = rule.protocol if chunk == 10 else (
                    (rule.meta[0] >> (8 if chunk == 11 else 0)) & 0xFF,
                    (rule.meta[1] >> (8 if chunk == 11 else 0)) & 0xFF)
                covered = (value & mask) == (field_value & mask)
            if covered:
                vector |= 1 << slot
        vectors.add(vector)
    return vectors


def test_budget_matches_brute_force_on_dense_stream():
    rng = random.Random("random_budget_dense")
    planner = BudgetPlanner(rng)
    images = []
    for _ in range(8):
        images += planner.batch(rng.randint(10, 20))
        aimed_headers(rng, planner.model, 150, random_share=0.1)
    model = Model(num_tiles=3, tcam_entries=16)
    for image in images[:110]:
        model.execute(image)
    run(model, images[110], Status.DONE)
    for chunk in range(13):
        union = brute_force_vectors(model.active, 0, chunk) | \
            brute_force_vectors(model.shadow, 0, chunk)
        assert union == model.active_vectors(0, chunk) | chunk_vectors(model.shadow, 0, chunk)
    assert model.budget_usage(0) == 46
