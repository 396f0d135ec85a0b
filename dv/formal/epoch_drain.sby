# ============================================================================
# epoch_drain.sby : resync after drain and commit progress
# ============================================================================

[tasks]
drain
progress
cover

[options]
timeout 900
drain: mode prove
progress: mode prove
cover: mode cover
cover: depth 24

[engines]
drain: abc pdr
progress: abc pdr
cover: smtbmc yices

[script]
drain: read_slang --top dacl_epoch_ctrl_formal -G Progress=0 -G ResyncLimit=300 dacl_pkg.sv dacl_epoch_ctrl.sv dacl_epoch_ctrl_formal.sv
progress: read_slang --top dacl_epoch_ctrl_formal -G Progress=1 -G ResyncLimit=300 dacl_pkg.sv dacl_epoch_ctrl.sv dacl_epoch_ctrl_formal.sv
cover: read_slang --top dacl_epoch_ctrl_formal -G Progress=0 -G ResyncLimit=8 dacl_pkg.sv dacl_epoch_ctrl.sv dacl_epoch_ctrl_formal.sv
prep -top dacl_epoch_ctrl_formal

[files]
../../rtl/dacl_pkg.sv
../../rtl/dacl_epoch_ctrl.sv
dacl_epoch_ctrl_formal.sv
