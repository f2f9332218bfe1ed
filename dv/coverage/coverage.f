coverage.vlt
gsi_ifu_port_cover.sv
gsi_aligner_cover.sv
gsi_ftq_cover.sv
gsi_inflight_cover.sv
gsi_loop_cover.sv
gsi_icache_cover.sv
gsi_keystream_cover.sv
gsi_regs_cover.sv
gsi_scrub_port_cover.sv
gsi_dict_port_cover.sv
gsi_ecc_row_cover.sv
gsi_fetch_ecc_cover.sv
gsi_correction_buffer_cover.sv
gsi_scrub_cover.sv
gsi_cover_bind.sv
