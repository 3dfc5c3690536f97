+incdir+rtl
rtl/cfi_das_pkg.sv
rtl/cfi_skid.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1p.sv
rtl/cfi_sram_1r1w.sv
rtl/cfi_das_ctrl_pages.sv
rtl/cfi_das_ctrl.sv
rtl/cfi_das_ingest.sv
rtl/cfi_das_recip_table_pkg.sv
rtl/cfi_das_lg_recip.sv
rtl/cfi_das_lg_step.sv
rtl/cfi_das_linegen.sv
rtl/cfi_das_lane_sqrt.sv
rtl/cfi_das_lane_delay.sv
rtl/cfi_das_lane_rotate.sv
rtl/cfi_das_lane_apod.sv
rtl/cfi_das_lane.sv
rtl/cfi_das_sum.sv
rtl/cfi_das_output.sv
rtl/cfi_das_top.sv
