# ============================================================================
# test_scoreboard.py : scoreboard replay on hand-made transcripts
# ============================================================================

import pytest
from cocotbext.axi import AxiResp

from env.commands import (
    DEFAULT_RULE, Completion, Op, Rule, Status, commit_image, counters_image, insert_image)
from env.headers import ipv4
from env.host import CommandRecord
from env.scoreboard import Scoreboard
from env.stream import Accepted, Observed

RULE = Rule(priority=1, action=0x55, protocol=(17, 0xFF))
NAMES = iter(range(1 << 30))


def raw_result(hit, rule_id, action, epoch, error=0):
    return action | (rule_id << 32) | (hit << 44) | (error << 45) | (epoch << 48)


def completion(status, opcode, rule_id, seq, epoch, counts=((0, 0), (0, 0)), gens=(0, 0)):
    words = [0] * 8
    words[0] = status | (opcode << 8) | (rule_id << 16) | (1 << 31)
    words[1] = seq
    words[2] = epoch | (gens[0] << 8) | (gens[1] << 9)
    words[3], words[6] = counts[0][0], counts[1][0]
    words[4], words[7] = counts[0][1] & 0xFFFFFFFF, counts[1][1] & 0xFFFFFFFF
    words[5] = (counts[0][1] >> 32) | ((counts[1][1] >> 32) << 16)
    return Completion.decode(words)


def record(image, cpl, push_accepted=0, pop_accepted=100):
    entry = CommandRecord(image, 0, push_accepted, AxiResp.OKAY)
    entry.completion = cpl
    entry.accepted_at_pop = pop_accepted
    return entry


def transcript(result_override=None, commit_seq=2, count_packets=2, drop_last=False):
    """Insert rule 4, commit after two headers, then four UDP headers hit it."""
    scoreboard = Scoreboard(f"scoreboard{next(NAMES)}", None)
    scoreboard.build_phase()
    scoreboard.num_tiles, scoreboard.tcam_entries = 1, 4
    segment = scoreboard.segments[-1]
    header = ipv4(l4="udp", frame_len=100)
    for seq in range(6):
        segment.headers.append(Accepted(seq, header, seq))
    for seq in range(6):
        if seq < 2:
            raw = raw_result(0, DEFAULT_RULE, 0, 0)
        else:
            raw = raw_result(1, 4, 0x55, 1)
        if result_override and seq in result_override:
            raw = result_override[seq]
        segment.results.append(Observed(seq, raw, seq + 23))
    if drop_last:
        segment.results.pop()
    segment.commands = [
        record(insert_image(4, RULE), completion(Status.DONE, Op.INSERT, 4, 0, 0)),
        record(commit_image(), completion(Status.DONE, Op.COMMIT, 0, commit_seq, 1)),
        record(counters_image(4), completion(Status.DONE, Op.READ_COUNTERS, 4, 6, 1,
                                             counts=((0, 0), (count_packets, 100 * count_packets)),
                                             gens=(1, 1))),
    ]
    return scoreboard


def replay_errors(scoreboard):
    for number, segment in enumerate(scoreboard.segments):
        scoreboard.replay(segment, number)
    return scoreboard.errors


def test_clean_transcript_passes():
    assert replay_errors(transcript(count_packets=4)) == []


@pytest.mark.parametrize("override", [
    {3: raw_result(1, 5, 0x55, 1)},
    {3: raw_result(1, 4, 0x56, 1)},
    {1: raw_result(0, DEFAULT_RULE, 0, 1)},
    {4: raw_result(1, 4, 0x55, 1, error=1)},
    {5: raw_result(1, 4, 0x55, 1) | (1 << 47)},
])
def test_wrong_result_is_caught(override):
    errors = replay_errors(transcript(override, count_packets=4))
    assert len(errors) == 1, errors


def test_commit_sequence_shift_is_caught():
    assert replay_errors(transcript(commit_seq=3, count_packets=3))


def test_wrong_counts_are_caught():
    assert replay_errors(transcript(count_packets=3))


def test_missing_result_is_caught():
    assert replay_errors(transcript(count_packets=4, drop_last=True))
