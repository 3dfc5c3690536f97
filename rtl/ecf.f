+incdir+rtl
rtl/cfi_ecf_pkg.sv
rtl/cfi_skid.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1p.sv
rtl/cfi_sram_1r1w.sv
rtl/cfi_ecf_ctrl_start.sv
rtl/cfi_ecf_ctrl.sv
rtl/cfi_ecf_ingest.sv
rtl/cfi_ecf_corner_turn.sv
rtl/cfi_ecf_corr_lane.sv
rtl/cfi_ecf_correlator.sv
rtl/cfi_ecf_bs_out_buffer.sv
rtl/cfi_ecf_block_store.sv
rtl/cfi_ecf_rsqrt_table_pkg.sv
rtl/cfi_ecf_rsqrt.sv
rtl/cfi_ecf_jac_angle.sv
rtl/cfi_ecf_jac_rotate.sv
rtl/cfi_ecf_rank.sv
rtl/cfi_ecf_jacobi.sv
rtl/cfi_ecf_sv_pkg.sv
rtl/cfi_ecf_sv_cstore.sv
rtl/cfi_ecf_sv_lane.sv
rtl/cfi_ecf_sv_tree.sv
rtl/cfi_ecf_sv_seq.sv
rtl/cfi_ecf_solver.sv
rtl/cfi_ecf_flt_csa.sv
rtl/cfi_ecf_flt_mult.sv
rtl/cfi_ecf_flt_proj.sv
rtl/cfi_ecf_flt_sub.sv
rtl/cfi_ecf_flt_out.sv
rtl/cfi_ecf_flt_check.sv
rtl/cfi_ecf_filter.sv
rtl/cfi_ecf_output.sv
rtl/cfi_ecf_top.sv
