# ============================================================================
# test_error_scoreboard.py : error semantics of the model and scoreboard
# ============================================================================

import pytest
from cocotbext.axi import AxiResp

from env.commands import (
    DEFAULT_RULE, PROFILE_IPV4, Completion, Op, Rule, Status, add_boundary_image, commit_image,
    counters_image, delete_image, insert_image, modify_image, profile_image,
    remove_boundary_image)
from env.headers import ipv4
from env.host import CommandRecord
from env.model import ErrorModel, ErrorWindow
from env.scoreboard import NOTE_BAD_ACTION, NOTE_BAD_PROFILE, NOTE_MAY_REFUSE, ErrorScoreboard
from env.stream import Accepted, Observed

RULE = Rule(priority=1, action=0x55, protocol=(17, 0xFF))
NAMES = iter(range(1 << 30))
HEADERS = 8


def raw_result(hit, rule_id, action, epoch, error=0):
    return action | (rule_id << 32) | (hit << 44) | (error << 45) | (epoch << 48)


HIT = raw_result(1, 4, 0x55, 1)
MISS = raw_result(0, DEFAULT_RULE, 0, 1)
ERROR = raw_result(0, DEFAULT_RULE, 0, 1, error=1)


def completion(status, opcode, rule_id, seq, epoch, counts=((0, 0), (0, 0)), gens=(0, 0)):
    words = [0] * 8
    words[0] = status | (opcode << 8) | (rule_id << 16) | (1 << 31)
    words[1] = seq
    words[2] = epoch | (gens[0] << 8) | (gens[1] << 9)
    words[3], words[6] = counts[0][0], counts[1][0]
    words[4], words[7] = counts[0][1] & 0xFFFFFFFF, counts[1][1] & 0xFFFFFFFF
    words[5] = (counts[0][1] >> 32) | ((counts[1][1] >> 32) << 16)
    return Completion.decode(words)


def record(image, cpl, notes=()):
    entry = CommandRecord(image, 0, 0, AxiResp.OKAY)
    entry.completion = cpl
    entry.accepted_at_pop = 100
    entry.notes.extend(notes)
    return entry


def transcript(results, insert_notes=(), insert_status=Status.DONE, windows=(),
               counter_flips=None, counter_status=Status.DONE, hits=None, gens=(1, 1)):
    """Insert rule 4 and commit before header 0, then UDP headers with the
    given results, then a read and clear of rule 4."""
    scoreboard = ErrorScoreboard(f"error_scoreboard{next(NAMES)}", None)
    scoreboard.build_phase()
    scoreboard.num_tiles, scoreboard.tcam_entries = 1, 4
    scoreboard.windows.extend(windows)
    scoreboard.counter_flips.update(counter_flips or {})
    segment = scoreboard.segments[-1]
    header = ipv4(l4="udp", frame_len=100)
    for seq, raw in enumerate(results):
        segment.headers.append(Accepted(seq, header, 10 * seq))
        segment.results.append(Observed(seq, raw, 10 * seq + 23))
    hits = sum(1 for raw in results if raw == HIT) if hits is None else hits
    segment.commands = [
        record(insert_image(4, RULE), completion(insert_status, Op.INSERT, 4, 0, 0),
               insert_notes),
        record(commit_image(), completion(Status.DONE, Op.COMMIT, 0, 0, 1)),
        record(counters_image(4), completion(counter_status, Op.READ_COUNTERS, 4, len(results),
                                             1, counts=((0, 0), (hits, 100 * hits)),
                                             gens=gens)),
    ]
    return scoreboard


def replay_errors(scoreboard, headers_only=False):
    for number, segment in enumerate(scoreboard.segments):
        scoreboard.replay(segment, number)
    if headers_only:
        return [text for text in scoreboard.errors if text.startswith("header")]
    return scoreboard.errors


def test_clean_transcript_passes():
    assert replay_errors(transcript([HIT] * HEADERS)) == []


def test_error_result_without_window_is_caught():
    results = [HIT] * HEADERS
    results[3] = ERROR
    assert len(replay_errors(transcript(results), headers_only=True)) == 1


def test_bad_action_word_needs_error_results():
    assert replay_errors(transcript([ERROR] * HEADERS, insert_notes=[NOTE_BAD_ACTION])) == []
    errors = replay_errors(transcript([HIT] * HEADERS, insert_notes=[NOTE_BAD_ACTION], hits=0))
    assert len(errors) == HEADERS, errors


def test_bad_action_word_is_gone_after_modify():
    scoreboard = transcript([ERROR] * 2 + [raw_result(1, 4, 0x66, 2)] * 2,
                            insert_notes=[NOTE_BAD_ACTION], hits=2)
    segment = scoreboard.segments[0]
    segment.commands[2:2] = [
        record(modify_image(4, 0x66), completion(Status.DONE, Op.MODIFY_ACTION, 4, 0, 1)),
        record(commit_image(), completion(Status.DONE, Op.COMMIT, 0, 2, 2)),
    ]
    segment.commands[-1].completion = completion(Status.DONE, Op.READ_COUNTERS, 4, 4, 2,
                                                 counts=((0, 0), (2, 200)), gens=(1, 1))
    assert replay_errors(scoreboard) == []


@pytest.mark.parametrize("certain, results, mismatches", [
    (True, [HIT, ERROR, ERROR, ERROR, HIT, HIT, HIT, HIT], 0),
    (True, [HIT, ERROR, HIT, ERROR, HIT, HIT, HIT, HIT], 1),
    (False, [HIT, ERROR, HIT, ERROR, HIT, HIT, HIT, HIT], 0),
    (False, [HIT, ERROR, HIT, ERROR, ERROR, HIT, HIT, HIT], 1),
    (False, [ERROR, HIT, HIT, HIT, HIT, HIT, HIT, HIT], 1),
])
def test_error_window(certain, results, mismatches):
    window = ErrorWindow("test", 1, 3, certain=certain)
    errors = replay_errors(transcript(results, windows=[window]), headers_only=True)
    assert len(errors) == mismatches, errors


def test_window_by_cycle():
    window = ErrorWindow("test", 20, 30, certain=True, by_cycle=True)
    results = [HIT, HIT, ERROR, ERROR, HIT, HIT, HIT, HIT]
    assert replay_errors(transcript(results, windows=[window])) == []
    results[4] = ERROR
    assert len(replay_errors(transcript(results, windows=[window]), headers_only=True)) == 1


def test_silent_window_allows_any_result_of_its_epoch():
    window = ErrorWindow("test", 0, 1, silent=True)
    results = [raw_result(1, 7, 0x99, 1), MISS] + [HIT] * 6
    assert replay_errors(transcript(results, windows=[window], hits=6)) == []
    results[0] = raw_result(1, 7, 0x99, 0)
    errors = replay_errors(transcript(results, windows=[window], hits=6), headers_only=True)
    assert len(errors) == 1, errors


def test_marked_counter_word_refuses_read_and_clear():
    flips = {2: True}
    results = [HIT] * HEADERS
    assert replay_errors(transcript(results, counter_flips=flips,
                                    counter_status=Status.UNCORRECTABLE)) == []
    assert len(replay_errors(transcript(results, counter_flips=flips))) == 1


def test_refused_insert_changes_nothing():
    assert replay_errors(transcript([MISS] * HEADERS, insert_notes=[NOTE_MAY_REFUSE],
                                    insert_status=Status.UNCORRECTABLE, hits=0,
                                    gens=(0, 0))) == []
    errors = replay_errors(transcript([HIT] * HEADERS, insert_notes=[NOTE_MAY_REFUSE],
                                      insert_status=Status.UNCORRECTABLE, gens=(0, 0)),
                           headers_only=True)
    assert len(errors) == HEADERS, errors
    errors = replay_errors(transcript([MISS] * HEADERS, insert_status=Status.UNCORRECTABLE,
                                      hits=0, gens=(0, 0)))
    assert errors, "a refused insert without the note passed"


def test_bad_shadow_profile_refuses_its_commands():
    model = ErrorModel(num_tiles=3, tcam_entries=4)
    model.bad_profile_pending = True
    assert model.execute(profile_image(2, PROFILE_IPV4)).status == Status.DONE
    refused = [insert_image(512 + 5, RULE), delete_image(512 + 5), profile_image(2, PROFILE_IPV4),
               add_boundary_image(80, True), remove_boundary_image(80, True)]
    for image in refused:
        assert model.execute(image).status == Status.UNCORRECTABLE, hex(image[0])
    assert model.execute(insert_image(5, RULE)).status == Status.DONE
    assert model.execute(add_boundary_image(0, True)).status == Status.MALFORMED

    # A whole-gang command writes the word afresh
    assert model.execute(profile_image(0, PROFILE_IPV4, whole_gang=True)).status == Status.DONE
    assert model.execute(insert_image(512 + 5, RULE)).status == Status.DONE
    assert model.execute(add_boundary_image(80, True)).status == Status.DONE


def test_committed_bad_profile_gives_error_results():
    scoreboard = transcript([ERROR] * HEADERS, hits=0, gens=(0, 0))
    segment = scoreboard.segments[0]
    segment.commands[0:1] = [
        record(profile_image(0, PROFILE_IPV4), completion(Status.DONE, Op.ASSIGN_PROFILE, 0, 0, 0),
               [NOTE_BAD_PROFILE]),
        record(insert_image(4, RULE), completion(Status.UNCORRECTABLE, Op.INSERT, 4, 0, 0)),
    ]
    assert replay_errors(scoreboard) == []
    scoreboard = transcript([HIT] * HEADERS, hits=0, gens=(0, 0))
    scoreboard.segments[0].commands[0:0] = [
        record(profile_image(0, PROFILE_IPV4), completion(Status.DONE, Op.ASSIGN_PROFILE, 0, 0, 0),
               [NOTE_BAD_PROFILE]),
    ]
    assert len(replay_errors(scoreboard)) > HEADERS


def test_bad_lane_metadata_refuses_until_rebuilt():
    model = ErrorModel(num_tiles=3, tcam_entries=4)
    model.bad_metadata_pending = True
    assert model.execute(insert_image(4, RULE)).status == Status.DONE
    other = Rule(priority=2, action=0x66, protocol=(6, 0xFF))
    assert model.execute(insert_image(5, other)).status == Status.UNCORRECTABLE
    assert model.execute(insert_image(4, other)).status == Status.SLOT_OCCUPIED
    assert model.execute(delete_image(6)).status == Status.SLOT_EMPTY
    assert model.execute(delete_image(4)).status == Status.DONE_STALE
    assert model.execute(insert_image(256 + 5, other)).status == Status.DONE
    assert model.execute(insert_image(3072, other)).status == Status.DONE
    assert model.shadow.slots[0][5].state == "free"

    model.rebuild_metadata()
    assert model.execute(delete_image(4)).status == Status.DONE
    assert model.execute(insert_image(5, other)).status == Status.DONE
