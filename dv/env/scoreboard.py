# ============================================================================
# scoreboard.py : replay of traffic and commands against the model
# ============================================================================

from cocotbext.axi import AxiResp
from pyuvm import uvm_component, uvm_tlm_analysis_fifo

from env import coverage
from env.commands import Op, Status, describe_image, image_opcode, image_rule_id, status_name
from env.model import ErrorModel, Model

MAX_REPORTED = 25


class Segment:
    """Traffic and commands between two resets."""

    def __init__(self):
        self.headers = []
        self.results = []
        self.commands = []
        self.truncated = False


class Scoreboard(uvm_component):
    """Checks every result and completion against the model, in sequence order."""

    def build_phase(self):
        self.hdr_fifo = uvm_tlm_analysis_fifo("hdr_fifo", self)
        self.res_fifo = uvm_tlm_analysis_fifo("res_fifo", self)
        self.num_tiles = 3
        self.tcam_entries = 16
        self.segments = [Segment()]
        self.errors = []
        self.checked_results = 0
        self.checked_completions = 0
        self.expected_errors = {}
        self.feeds = []

    def _pull(self):
        for feed in self.feeds:
            feed.sync()
        segment = self.segments[-1]
        while True:
            ok, item = self.hdr_fifo.try_get()
            if not ok:
                break
            segment.headers.append(item)
        while True:
            ok, item = self.res_fifo.try_get()
            if not ok:
                break
            segment.results.append(item)

    def cut(self, commands):
        """Close the segment at a reset: work in flight is lost."""
        self._pull()
        segment = self.segments[-1]
        segment.commands = list(commands)
        segment.truncated = True
        self.segments.append(Segment())

    def finish(self, commands):
        self._pull()
        self.segments[-1].commands = list(commands)

    def error(self, text):
        self.errors.append(text)

    # ------------------------------------------------------------------------
    # Replay
    # ------------------------------------------------------------------------

    def replay(self, segment, number):
        model = self.make_model()
        headers = segment.headers
        results = segment.results
        position = 0

        if len(results) > len(headers):
            self.error(f"segment {number}: {len(results)} results for "
                       f"{len(headers)} accepted headers")
        if not segment.truncated and len(results) < len(headers):
            self.error(f"segment {number}: {len(headers) - len(results)} accepted headers "
                       f"never produced a result")

        def classify_until(limit):
            nonlocal position
            while position < min(limit, len(headers)):
                observed = results[position] if position < len(results) else None
                self.check_header(model, headers[position], observed)
                position += 1

        last_seq = 0
        for record in segment.commands:
            if record.response != AxiResp.OKAY:
                continue
            completion = record.completion
            if completion is None:
                if not segment.truncated:
                    self.error(f"no completion for {describe_image(record.words)} "
                               f"pushed at cycle {record.push_cycle}")
                break
            opcode = image_opcode(record.words)
            if opcode in (Op.COMMIT, Op.READ_COUNTERS):
                if completion.seq < last_seq or completion.seq > len(headers):
                    self.error(f"{describe_image(record.words)}: sequence number "
                               f"{completion.seq} outside {last_seq}..{len(headers)}")
                else:
                    classify_until(completion.seq)
                    last_seq = completion.seq
            expected = self.execute_command(model, record)
            record.expected = expected
            self.compare_completion(record, expected)
            if opcode == Op.ASSIGN_PROFILE and expected.status == Status.DONE:
                coverage.sample_profile(record.words[1] & 3, bool(record.words[1] >> 2 & 1))
        classify_until(len(headers))

    def make_model(self):
        return Model(self.num_tiles, self.tcam_entries)

    def check_header(self, model, accepted, observed):
        expected = model.observe(accepted.fields, accepted.header.frame_len)
        if observed is not None:
            self.compare_result(accepted, observed, expected)

    def execute_command(self, model, record):
        return model.execute(record.words)

    def compare_result(self, accepted, observed, expected):
        self.checked_results += 1
        got = observed.result
        coverage.sample_header(coverage.header_kind(accepted.fields),
                               coverage.result_kind(expected))
        wanted = (expected.hit, expected.rule_id, expected.action, expected.epoch, 0, 0)
        seen = (got.hit, got.rule_id, got.action, got.epoch, got.error, got.reserved)
        if wanted != seen:
            self.error(f"header {accepted.seq} ({accepted.header.name}: "
                       f"{accepted.fields.describe()}) expected {expected.describe()}, "
                       f"observed {got.describe()} reserved={got.reserved}")

    def compare_completion(self, record, expected):
        self.checked_completions += 1
        completion = record.completion
        opcode = image_opcode(record.words)
        coverage.sample_command(opcode, completion.status)
        problems = []
        if completion.valid != 1:
            problems.append("valid bit clear")
        if completion.status != expected.status:
            problems.append(f"status {status_name(completion.status)}, expected "
                            f"{status_name(expected.status)}")
        if completion.opcode != opcode:
            problems.append(f"opcode {completion.opcode}")
        if completion.rule_id != image_rule_id(record.words):
            problems.append(f"rule ID {completion.rule_id}")
        if completion.epoch != expected.epoch:
            problems.append(f"epoch {completion.epoch}, expected {expected.epoch}")
        if opcode == Op.COMMIT and record.accepted_at_pop is not None:
            if not record.accepted_at_push <= completion.seq <= record.accepted_at_pop:
                problems.append(f"commit sequence {completion.seq} outside "
                                f"{record.accepted_at_push}..{record.accepted_at_pop}")
            coverage.sample_commit(record.accepted_at_pop > record.accepted_at_push)
        elif record.accepted_at_pop is not None and completion.seq > record.accepted_at_pop:
            problems.append(f"sequence {completion.seq} above the {record.accepted_at_pop} "
                            f"headers accepted when it was read")
        if opcode == Op.READ_COUNTERS and expected.status == Status.DONE:
            gens = (completion.gen_active, completion.gen_shadow)
            if gens != (expected.gen_active, expected.gen_shadow):
                problems.append(f"generations {gens}, expected "
                                f"{(expected.gen_active, expected.gen_shadow)}")
            counts = ((completion.packets[0], completion.bytes[0]),
                      (completion.packets[1], completion.bytes[1]))
            if counts != expected.counts or problems:
                problems.append(f"counts {counts}, expected {expected.counts}")
        if problems:
            self.error(f"{describe_image(record.words)} (pushed at cycle {record.push_cycle}): "
                       + ", ".join(problems))

    def check_phase(self):
        self._pull()
        for number, segment in enumerate(self.segments):
            self.replay(segment, number)
        self.logger.info(f"scoreboard: {self.checked_results} results and "
                         f"{self.checked_completions} completions checked, "
                         f"{len(self.errors)} mismatches")
        for text in self.errors[:MAX_REPORTED]:
            self.logger.error(text)

    def final_phase(self):
        # Raised here rather than in check_phase so that the coverage of a
        # failing test is still written by report_phase.
        if self.errors:
            raise AssertionError(f"{len(self.errors)} scoreboard mismatches, first: "
                                 f"{self.errors[0]}")


# ============================================================================
# Error results and refused commands
# ============================================================================

# Notes a test puts on a command record
NOTE_BAD_IMAGE = "image uncorrectable in the command queue"
NOTE_BAD_ACTION = "writes an uncorrectable action word"
NOTE_BAD_PROFILE = "writes an uncorrectable profile word"
NOTE_BAD_METADATA = "writes uncorrectable lane metadata"
NOTE_METADATA_REBUILT = "runs after the lane metadata was rebuilt"
NOTE_BAD_COMPLETION = "completion uncorrectable in the completion queue"
NOTE_MAY_REFUSE = "may be refused for an uncorrectable read"
NOTE_MAY_STALE = "purge may meet an uncorrectable read"


class ErrorScoreboard(Scoreboard):
    """Scoreboard that accepts the error result where the test's error windows
    allow it, and the statuses of commands that meet an uncorrectable read."""

    def build_phase(self):
        super().build_phase()
        self.windows = []
        self.counter_flips = {}

    def make_model(self):
        return ErrorModel(self.num_tiles, self.tcam_entries, self.windows, self.counter_flips)

    def check_header(self, model, accepted, observed):
        allowed, any_action, silent = model.expect_header(accepted)
        coverage.sample_header(coverage.header_kind(accepted.fields),
                               coverage.result_kind(allowed[0]))
        if observed is None:
            model.count_header(accepted, allowed[0])
            return
        got = observed.result
        self.checked_results += 1
        match = None
        for result in allowed:
            if result.error and got.error and any_action:
                same = (got.hit, got.rule_id, got.epoch) == (0, result.rule_id, result.epoch)
            else:
                same = got == result
            if same:
                match = result
                break
        if match is None and silent and not got.error and got.reserved == 0 and \
                got.epoch == allowed[0].epoch:
            match = got
        if match is None:
            wanted = " or ".join(result.describe() for result in allowed)
            self.error(f"header {accepted.seq} ({accepted.header.name}: "
                       f"{accepted.fields.describe()}) accepted at cycle {accepted.cycle} "
                       f"expected {wanted}, observed {got.describe()} reserved={got.reserved}")
            model.count_header(accepted, allowed[0])
            return
        model.count_header(accepted, got if not got.error else match)

    def execute_command(self, model, record):
        observed = record.completion.status
        if NOTE_BAD_IMAGE in record.notes:
            return model.refuse(record.words)
        if NOTE_METADATA_REBUILT in record.notes:
            model.rebuild_metadata()
        if NOTE_BAD_METADATA in record.notes:
            model.bad_metadata_pending = True
        if NOTE_MAY_REFUSE in record.notes and observed == Status.UNCORRECTABLE:
            return model.refuse(record.words)
        if NOTE_MAY_STALE in record.notes and observed == Status.DONE_STALE:
            return model.leave_stale(record.words)
        if NOTE_BAD_ACTION in record.notes:
            model.bad_action_pending = True
        if NOTE_BAD_PROFILE in record.notes:
            model.bad_profile_pending = True
        return model.execute(record.words)

    def compare_completion(self, record, expected):
        if NOTE_BAD_COMPLETION in record.notes:
            self.checked_completions += 1
            return
        super().compare_completion(record, expected)
