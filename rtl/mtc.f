+incdir+rtl/common
rtl/pkg/mtc_pkg.sv
rtl/common/mtc_secded_pkg.sv
rtl/common/mtc_fifo.sv
rtl/common/mtc_rst_sync.sv
rtl/common/mtc_ram_1r1w.sv
rtl/common/mtc_ram_sp.sv
rtl/common/mtc_crc32.sv
rtl/common/mtc_secded_enc.sv
rtl/common/mtc_secded_dec.sv
rtl/common/mtc_near_arb_pick.sv
rtl/common/mtc_near_arb.sv
rtl/host/mtc_host.sv
rtl/meta/mtc_meta.sv
rtl/decomp/mtc_decomp.sv
rtl/comp/mtc_comp.sv
rtl/alloc/mtc_alloc.sv
rtl/migrate/mtc_migrate.sv
rtl/ctrl/mtc_ctrl.sv
rtl/top/mtc_top.sv
