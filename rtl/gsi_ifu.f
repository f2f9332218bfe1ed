gsi_pkg.sv
gsi_ecc_pkg.sv
gsi_lpred_pkg.sv
gsi_loop_pkg.sv
gsi_sync.sv
gsi_ram_sp.sv
gsi_ram_ecc.sv
gsi_ram_1r1w.sv
gsi_btb.sv
gsi_gshare.sv
gsi_lpred.sv
gsi_ras.sv
gsi_ftg_region.sv
gsi_ftg_park.sv
gsi_ftg.sv
gsi_inflight.sv
gsi_ftq.sv
gsi_predecode.sv
gsi_aligner.sv
gsi_fetch_ecc.sv
gsi_correction_buffer.sv
gsi_fetch.sv
gsi_tcm_loader.sv
gsi_tcm.sv
gsi_scrub.sv
gsi_decomp.sv
gsi_loop_stack.sv
gsi_loop_capture.sv
gsi_loop_replay.sv
gsi_loop_wake.sv
gsi_loop.sv
gsi_keystream.sv
gsi_xfetch.sv
gsi_qchannel.sv
gsi_icache_lookup.sv
gsi_icache_fill.sv
gsi_icache_writer.sv
gsi_icache.sv
gsi_prefetch.sv
gsi_xip.sv
gsi_regs.sv
gsi_ifu.sv
