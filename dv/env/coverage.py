# ============================================================================
# coverage.py : functional cover points of the top-level tests
# ============================================================================

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from env.commands import Op, Status

OPCODES = [int(op) for op in Op]
STATUSES = [int(status) for status in Status]
HEADER_KINDS = ["ipv4", "ipv6", "ipv4_fragment", "ipv6_fragment", "truncated", "non_ip"]
RESULT_KINDS = ["miss", "tile", "tcam"]


@CoverPoint("top.command.opcode", xf=lambda opcode, status: opcode, bins=OPCODES)
@CoverPoint("top.command.status", xf=lambda opcode, status: status, bins=STATUSES)
@CoverCross("top.command.opcode_x_status", items=["top.command.opcode", "top.command.status"])
def sample_command(opcode, status):
    pass


@CoverPoint("top.profile.assigned", xf=lambda profile, whole_gang: profile, bins=[0, 1, 2])
@CoverPoint("top.profile.whole_gang", xf=lambda profile, whole_gang: whole_gang,
            bins=[False, True])
@CoverCross("top.profile.profile_x_gang",
            items=["top.profile.assigned", "top.profile.whole_gang"])
def sample_profile(profile, whole_gang):
    pass


@CoverPoint("top.header.kind", xf=lambda kind, result: kind, bins=HEADER_KINDS)
@CoverPoint("top.header.result", xf=lambda kind, result: result, bins=RESULT_KINDS)
@CoverCross("top.header.kind_x_result", items=["top.header.kind", "top.header.result"])
def sample_header(kind, result):
    pass


@CoverPoint("top.commit.under_traffic", bins=[False, True])
def sample_commit(under_traffic):
    pass


def header_kind(fields):
    if fields.non_ip:
        return "non_ip"
    if fields.truncated:
        return "truncated"
    family = "ipv4" if fields.l3 == 1 else "ipv6"
    return family + ("_fragment" if fields.fragment else "")


def result_kind(result):
    if not result.hit:
        return "miss"
    return "tcam" if result.rule_id >= 3072 else "tile"


def report(log, path=None):
    coverage_db.report_coverage(log.info, bins=False)
    if path is not None:
        coverage_db.export_to_xml(filename=str(path))
