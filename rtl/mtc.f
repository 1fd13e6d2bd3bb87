+incdir+rtl/common
rtl/pkg/mtc_pkg.sv
rtl/common/mtc_secded_pkg.sv
rtl/common/mtc_fifo.sv
rtl/common/mtc_rst_sync.sv
rtl/common/mtc_ram_1r1w.sv
rtl/common/mtc_ram_1r1w_mask.sv
rtl/common/mtc_ram_sp.sv
rtl/common/mtc_crc32.sv
rtl/common/mtc_secded_enc.sv
rtl/common/mtc_secded_dec.sv
rtl/common/mtc_near_arb_pick.sv
rtl/common/mtc_near_arb.sv
rtl/host/mtc_host_burst.sv
rtl/host/mtc_host_decode.sv
rtl/host/mtc_host_step.sv
rtl/host/mtc_host_pick.sv
rtl/host/mtc_host_oldest.sv
rtl/host/mtc_host_slots.sv
rtl/host/mtc_host_lookup.sv
rtl/host/mtc_host_read_data.sv
rtl/host/mtc_host_stage.sv
rtl/host/mtc_host_read.sv
rtl/host/mtc_host_write_data.sv
rtl/host/mtc_host_write.sv
rtl/host/mtc_host.sv
rtl/meta/mtc_meta_pkg.sv
rtl/meta/mtc_meta_store.sv
rtl/meta/mtc_meta_lock.sv
rtl/meta/mtc_meta_ranges.sv
rtl/meta/mtc_meta_check.sv
rtl/meta/mtc_meta_mshr.sv
rtl/meta/mtc_meta_victim.sv
rtl/meta/mtc_meta_walker.sv
rtl/meta/mtc_meta_arbiter.sv
rtl/meta/mtc_meta_release.sv
rtl/meta/mtc_meta_match.sv
rtl/meta/mtc_meta_pipe.sv
rtl/meta/mtc_meta.sv
rtl/decomp/mtc_decomp_pkg.sv
rtl/decomp/mtc_decomp_stream.sv
rtl/decomp/mtc_decomp_parser.sv
rtl/decomp/mtc_decomp_seq_queue.sv
rtl/decomp/mtc_decomp_select.sv
rtl/decomp/mtc_decomp_exec.sv
rtl/decomp/mtc_decomp.sv
rtl/alloc/mtc_alloc_layout.sv
rtl/alloc/mtc_alloc_divide.sv
rtl/alloc/mtc_alloc_bitmap.sv
rtl/alloc/mtc_alloc_refill.sv
rtl/alloc/mtc_alloc_port.sv
rtl/alloc/mtc_alloc_errors.sv
rtl/alloc/mtc_alloc_prefetch.sv
rtl/alloc/mtc_alloc_command.sv
rtl/alloc/mtc_alloc_answer.sv
rtl/alloc/mtc_alloc_classes.sv
rtl/alloc/mtc_alloc_stage.sv
rtl/alloc/mtc_alloc.sv
rtl/migrate/mtc_migrate_pkg.sv
rtl/migrate/mtc_migrate_job.sv
rtl/migrate/mtc_migrate_stream.sv
rtl/migrate/mtc_migrate_frame_writer.sv
rtl/migrate/mtc_migrate_near.sv
rtl/migrate/mtc_migrate_far.sv
rtl/migrate/mtc_migrate_demote.sv
rtl/migrate/mtc_migrate_bucket.sv
rtl/migrate/mtc_migrate_free.sv
rtl/migrate/mtc_migrate_sweep.sv
rtl/migrate/mtc_migrate.sv
rtl/ctrl/mtc_ctrl_stats.sv
rtl/ctrl/mtc_ctrl_log.sv
rtl/ctrl/mtc_ctrl.sv
rtl/comp/mtc_comp_pkg.sv
rtl/comp/mtc_comp_pagebuf.sv
rtl/comp/mtc_comp_scan.sv
rtl/comp/mtc_comp_match.sv
rtl/comp/mtc_comp_encode.sv
rtl/comp/mtc_comp_outbuf.sv
rtl/comp/mtc_comp.sv
rtl/top/mtc_top.sv
