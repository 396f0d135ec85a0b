# ============================================================================
# action_order.sby : result order through the action unit
# ============================================================================

[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top dacl_action_format_formal dacl_pkg.sv dacl_secded_enc.sv dacl_secded_dec.sv dacl_ram_sp_free.sv dacl_action_format.sv dacl_action_format_formal.sv
prep -top dacl_action_format_formal

[files]
../../rtl/dacl_pkg.sv
../../rtl/dacl_secded_enc.sv
../../rtl/dacl_secded_dec.sv
../../rtl/dacl_action_format.sv
dacl_ram_sp_free.sv
dacl_action_format_formal.sv
