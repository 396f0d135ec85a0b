-f rtl/dacl.f
rtl/dacl_action_format_checker.sv
rtl/dacl_chunk_table_checker.sv
rtl/dacl_cmd_queue_checker.sv
rtl/dacl_counters_checker.sv
rtl/dacl_epoch_ctrl_checker.sv
rtl/dacl_ingress_checker.sv
rtl/dacl_key_extract_checker.sv
rtl/dacl_port_bounds_checker.sv
rtl/dacl_port_range_checker.sv
rtl/dacl_prio_resolve_checker.sv
rtl/dacl_prio_slice_checker.sv
rtl/dacl_regs_checker.sv
rtl/dacl_regs_errors_checker.sv
rtl/dacl_scrubber_checker.sv
rtl/dacl_slot_records_checker.sv
rtl/dacl_tcam_checker.sv
rtl/dacl_tile_checker.sv
rtl/dacl_tile_vectors_checker.sv
rtl/dacl_update_cmd_checker.sv
rtl/dacl_update_engine_checker.sv
rtl/dacl_update_lane_meta_checker.sv
rtl/dacl_update_rebuild_checker.sv
rtl/dacl_update_refusal_checker.sv
