# ============================================================================
# lane_vectors.sby : vector allocation and reference count totals
# ============================================================================

[tasks]
counts
vectors
fill

[options]
timeout 900
# A counterexample VCD of this harness takes minutes to write under load, so
# only the Yosys witness file (.yw) is written
vcd off
counts: mode prove
counts: depth 3
vectors: mode prove
vectors: depth 4
fill: mode prove
fill: depth 3

[engines]
counts: smtbmc bitwuzla
vectors: smtbmc bitwuzla
fill: smtbmc bitwuzla

[script]
counts: read_slang --top dacl_update_lane_formal -G Counts=1 -G Vectors=0 -G Fill=0 dacl_pkg.sv dacl_secded_enc.sv dacl_secded_dec.sv dacl_ram_1r1w_free.sv dacl_update_lane_pkg.sv dacl_update_lane_meta.sv dacl_update_lane_vector.sv dacl_update_lane.sv dacl_update_lane_formal.sv
vectors: read_slang --top dacl_update_lane_formal -G Counts=0 -G Vectors=1 -G Fill=0 dacl_pkg.sv dacl_secded_enc.sv dacl_secded_dec.sv dacl_ram_1r1w_free.sv dacl_update_lane_pkg.sv dacl_update_lane_meta.sv dacl_update_lane_vector.sv dacl_update_lane.sv dacl_update_lane_formal.sv
fill: read_slang --top dacl_update_lane_formal -G Counts=0 -G Vectors=1 -G Fill=1 dacl_pkg.sv dacl_secded_enc.sv dacl_secded_dec.sv dacl_ram_1r1w_free.sv dacl_update_lane_pkg.sv dacl_update_lane_meta.sv dacl_update_lane_vector.sv dacl_update_lane.sv dacl_update_lane_formal.sv
prep -top dacl_update_lane_formal

[files]
../../rtl/dacl_pkg.sv
../../rtl/dacl_secded_enc.sv
../../rtl/dacl_secded_dec.sv
../../rtl/dacl_update_lane_pkg.sv
../../rtl/dacl_update_lane_meta.sv
../../rtl/dacl_update_lane_vector.sv
../../rtl/dacl_update_lane.sv
dacl_ram_1r1w_free.sv
dacl_update_lane_formal.sv
