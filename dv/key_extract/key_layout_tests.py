# ============================================================================
# key_layout_tests.py : Python packing checked against dacl_pkg
# ============================================================================

import random
import zlib

import cocotb
from cocotb.triggers import Timer

from env.headers import (
    BEAT_W,
    FIELDS_W,
    HDR_BYTES,
    TAG_W,
    HdrFields,
    HeaderSlice,
    L3_IPV4,
    L3_IPV6,
    dissect,
    random_header,
    tag_bits,
)

SETTLE_NS = 1
ROUNDS = 400
LOOKUP_KEY_W = 2 + 39 * 8 + 13 * 8


def random_fields(rng):
    return HdrFields(
        l3=rng.randrange(3), src_addr=rng.getrandbits(128), dst_addr=rng.getrandbits(128),
        src_port=rng.getrandbits(16), dst_port=rng.getrandbits(16),
        protocol=rng.getrandbits(8), dscp=rng.getrandbits(6), syn=rng.getrandbits(1),
        ack=rng.getrandbits(1), fin=rng.getrandbits(1), rst=rng.getrandbits(1),
        fragment=rng.getrandbits(1), in_port=rng.getrandbits(5))


@cocotb.test()
async def packed_widths(dut):
    """Struct widths of the package match the Python layouts."""
    dut.fields.value = 0
    dut.beat.value = 0
    dut.tag.value = 0
    dut.src_interval.value = 0
    dut.dst_interval.value = 0
    dut.byte_index.value = 0
    await Timer(SETTLE_NS, unit="ns")
    assert int(dut.fields_width.value) == FIELDS_W
    assert int(dut.beat_width.value) == BEAT_W
    assert int(dut.tag_width.value) == TAG_W
    assert int(dut.lookup_key_width.value) == LOOKUP_KEY_W


@cocotb.test()
async def key_helpers(dut):
    """make_lookup_key, make_tcam_key and meta_t agree with HdrFields."""
    rng = random.Random(zlib.crc32(b"layout_keys"))
    dut.beat.value = 0
    dut.tag.value = 0
    dut.byte_index.value = 0
    samples = [random_fields(rng) for _ in range(ROUNDS)]

    # Fields of real headers as well as random bit patterns
    for _ in range(ROUNDS):
        header = random_header(rng)
        samples.append(dissect(header.data, header.n, header.in_port))
    for fields in samples:
        src_interval, dst_interval = rng.getrandbits(7), rng.getrandbits(7)
        dut.fields.value = fields.pack()
        dut.src_interval.value = src_interval
        dut.dst_interval.value = dst_interval
        await Timer(SETTLE_NS, unit="ns")
        assert int(dut.tcam_key.value) == fields.tcam_key(), fields.describe()
        assert int(dut.lookup_key.value) == fields.lookup_key(src_interval, dst_interval), \
            fields.describe()
        assert int(dut.meta_dscp.value) == fields.dscp
        assert int(dut.meta_syn.value) == fields.syn
        assert int(dut.meta_ack.value) == fields.ack
        assert int(dut.meta_fin.value) == fields.fin
        assert int(dut.meta_rst.value) == fields.rst
        assert int(dut.meta_fragment.value) == fields.fragment
        assert int(dut.meta_in_port.value) == fields.in_port

        # Chunk lists against the chunk fields of the packed key
        key = int(dut.lookup_key.value)
        v4 = [(key >> (8 * i)) & 0xFF for i in range(13)]
        v6 = [(key >> (8 * (13 + i))) & 0xFF for i in range(39)]
        assert key >> (8 * 52) == fields.l3
        assert v4 == fields.v4_chunks(src_interval, dst_interval)
        assert v6[:37] == fields.v6_chunks(src_interval, dst_interval) and v6[37:] == [0, 0]
        if fields.l3 in (L3_IPV4, L3_IPV6):
            chunks = fields.chunks(src_interval, dst_interval)
            assert chunks == (v4 if fields.l3 == L3_IPV4 else v6[:37])


@cocotb.test()
async def beat_and_tag(dut):
    """hdr_beat_t and pipe_tag_t packing agree with the beat helpers."""
    rng = random.Random(zlib.crc32(b"layout_beat"))
    dut.fields.value = 0
    dut.src_interval.value = 0
    dut.dst_interval.value = 0
    for _ in range(50):
        header = HeaderSlice(bytes(rng.getrandbits(8) for _ in range(HDR_BYTES)),
                             rng.randint(0, HDR_BYTES), rng.randrange(32),
                             rng.randrange(65536), "layout")
        dut.beat.value = header.beat_bits()
        for index in rng.sample(range(HDR_BYTES), 8) + [0, HDR_BYTES - 1]:
            dut.byte_index.value = index
            await Timer(SETTLE_NS, unit="ns")
            assert int(dut.beat_byte.value) == header.data[index], f"byte {index}"
        assert int(dut.beat_keep.value) == header.tkeep
        assert int(dut.beat_in_port.value) == header.in_port
        assert int(dut.beat_frame_len.value) == header.frame_len
        assert header.tuser == (header.in_port << 16) | header.frame_len

        values = [rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(8),
                  rng.randrange(3), rng.getrandbits(16)]
        dut.tag.value = tag_bits(*values)
        await Timer(SETTLE_NS, unit="ns")
        observed = [int(dut.tag_hdr_valid.value), int(dut.tag_maint_valid.value),
                    int(dut.tag_epoch.value), int(dut.tag_l3.value),
                    int(dut.tag_frame_len.value)]
        assert observed == values
