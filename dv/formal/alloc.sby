[tasks]
layout
divide
ops
prefetch
bit
slot_prefetch
slot_mixed
slot_others
slot_bit

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
layout: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_LAYOUT -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
divide: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_DIVIDE -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
ops: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_OPS -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
prefetch: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_PREFETCH -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
bit: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_BIT -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
slot_prefetch: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_SLOT_PART=0 -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
slot_mixed: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_SLOT_PART=1 -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
slot_others: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_SLOT_PART=2 -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
slot_bit: read_slang -D SYNTHESIS -D FORMAL -D FV_ALLOC_SLOT_PART=3 -I common mtc_pkg.sv mtc_fifo.sv mtc_alloc_layout.sv mtc_alloc_divide.sv mtc_alloc_refill.sv mtc_alloc_bitmap.sv mtc_alloc_port.sv mtc_alloc_errors.sv mtc_alloc_prefetch.sv mtc_alloc_command.sv mtc_alloc_answer.sv mtc_alloc_classes.sv mtc_alloc_stage.sv mtc_alloc.sv fv_alloc.sv --top fv_alloc
prep -top fv_alloc

[files]
../../rtl/pkg/mtc_pkg.sv
../../rtl/common/mtc_fifo.sv
../../rtl/alloc/mtc_alloc_layout.sv
../../rtl/alloc/mtc_alloc_divide.sv
../../rtl/alloc/mtc_alloc_refill.sv
../../rtl/alloc/mtc_alloc_bitmap.sv
../../rtl/alloc/mtc_alloc_port.sv
../../rtl/alloc/mtc_alloc_errors.sv
../../rtl/alloc/mtc_alloc_prefetch.sv
../../rtl/alloc/mtc_alloc_command.sv
../../rtl/alloc/mtc_alloc_answer.sv
../../rtl/alloc/mtc_alloc_classes.sv
../../rtl/alloc/mtc_alloc_stage.sv
../../rtl/alloc/mtc_alloc.sv
common/mtc_assert.svh ../../rtl/common/mtc_assert.svh
fv_alloc.sv
