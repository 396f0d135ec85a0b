rtl/dacl_pkg.sv
rtl/dacl_secded_enc.sv
rtl/dacl_secded_dec.sv
rtl/dacl_ram_sp.sv
rtl/dacl_ram_1r1w.sv
rtl/dacl_reset_sync.sv
rtl/dacl_ingress.sv
rtl/dacl_key_extract.sv
rtl/dacl_port_bounds.sv
rtl/dacl_port_range.sv
rtl/dacl_chunk_table.sv
rtl/dacl_tile_vectors.sv
rtl/dacl_tile_report.sv
rtl/dacl_tile.sv
rtl/dacl_tcam.sv
rtl/dacl_slot_records.sv
rtl/dacl_prio_slice.sv
rtl/dacl_prio_merge.sv
rtl/dacl_prio_resolve.sv
rtl/dacl_action_format.sv
rtl/dacl_counters.sv
rtl/dacl_regs_errors.sv
rtl/dacl_regs.sv
rtl/dacl_cmd_queue.sv
rtl/dacl_update_pkg.sv
rtl/dacl_update_lane_pkg.sv
rtl/dacl_update_lane_meta.sv
rtl/dacl_update_lane_vector.sv
rtl/dacl_update_lane.sv
rtl/dacl_update_scrub.sv
rtl/dacl_update_rebuild.sv
rtl/dacl_update_table_seq.sv
rtl/dacl_update_tile_port.sv
rtl/dacl_update_profile.sv
rtl/dacl_update_lane_config.sv
rtl/dacl_update_bound_scan.sv
rtl/dacl_update_err_report.sv
rtl/dacl_update_decode.sv
rtl/dacl_update_cmd.sv
rtl/dacl_update_vector_cmd.sv
rtl/dacl_update_tcam_cmd.sv
rtl/dacl_update_bound_cmd.sv
rtl/dacl_update_profile_cmd.sv
rtl/dacl_update_engine.sv
rtl/dacl_epoch_ctrl.sv
rtl/dacl_scrubber.sv
rtl/dacl_top.sv
