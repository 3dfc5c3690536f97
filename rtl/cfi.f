+incdir+rtl
rtl/cfi_pkg.sv
rtl/cfi_skid.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1p.sv
rtl/cfi_sram_1r1w.sv
rtl/cfi_ctrl_coef.sv
rtl/cfi_ctrl.sv
rtl/cfi_ingest.sv
rtl/cfi_corner_turn.sv
rtl/cfi_postproc.sv
rtl/cfi_aw_planner.sv
rtl/cfi_axi_writer.sv
rtl/cfi_wf_mult.sv
rtl/cfi_wf_proj.sv
rtl/cfi_wf_sub.sv
rtl/cfi_wall_filter.sv
rtl/cfi_autocorr.sv
rtl/cfi_sa_pkg.sv
rtl/cfi_sa_runsum.sv
rtl/cfi_sa_axial.sv
rtl/cfi_sa_lateral.sv
rtl/cfi_spatial_avg.sv
rtl/cfi_top.sv
